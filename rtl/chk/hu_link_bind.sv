// Checker binding of the link unit
bind hu_link hu_link_chk u_hu_link_chk (
    .clk          (clk),
    .rst          (rst),
    .clear        (clear_q),
    .up           (st.up),
    .recovery     (st.recovery),
    .went_down    (st.went_down),
    .came_up      (st.came_up),
    .resync       (st.resync),
    .remove_paths (remove_paths),
    .upstream_loss(upstream_loss),
    .notify_valid (notify.valid),
    .notify_ready (notify.ready),
    .notify_unplug(notify.unplug),
    .count        (count)
);
