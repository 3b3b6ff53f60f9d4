// Path table checker, bound to every instance
bind hu_path_tab hu_path_tab_chk u_path_tab_chk (
    .clk          (clk),
    .rst          (rst),
    .clear        (clear_q),
    .look_req     (lookup.req),
    .look_hopid   (lookup.hopid),
    .look_valid   (lookup.valid),
    .look_entry   (lookup.entry),
    .wr_valid     (cfg.wr_valid),
    .rd_valid     (cfg.rd_valid),
    .rd_resp_valid(cfg.rd_resp_valid),
    .ev_valid     (ev.valid),
    .ev_hopid     (ev.hopid),
    .ev_old       (ev.old_entry),
    .ev_new       (ev.new_entry),
    .none_valid   (none_valid),
    .valid_bits   (valid_q[hu_pkg::NumHopIds-1:1]),
    .commit       (commit),
    .ready_next   (cfg.ready_next),
    .remove_all   (remove_all),
    .commit_event (commit && changed),
    .walk_event   (walk_event)
);
