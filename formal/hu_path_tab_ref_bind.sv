// Reference-table checker on every path table
bind hu_path_tab hu_path_tab_ref_chk #(
    .Build(Build),
    .Adp  (Adp)
) u_hu_path_tab_ref_chk (
    .clk          (clk),
    .rst          (rst),
    .clear        (clear_q),
    .look_req     (lookup.req),
    .look_hopid   (lookup.hopid),
    .look_valid   (lookup.valid),
    .look_entry   (lookup.entry),
    .wr_valid     (cfg.wr_valid),
    .wr_hopid     (cfg.wr_hopid),
    .wr_mask      (cfg.wr_mask),
    .wr_entry     (cfg.wr_entry),
    .rd_valid     (cfg.rd_valid),
    .rd_hopid     (cfg.rd_hopid),
    .rd_resp_valid(cfg.rd_resp_valid),
    .rd_entry     (cfg.rd_entry),
    .ev_valid     (ev.valid),
    .ev_hopid     (ev.hopid),
    .ev_old       (ev.old_entry),
    .ev_new       (ev.new_entry),
    .walk_clear   (walk_active_q),
    .walk_hopid   (walk_hopid_q)
);
