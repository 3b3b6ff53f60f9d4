// Bound only where a real buffer sits behind the lane ingress
bind hu_lane_rx hu_lane_rx_flush_chk u_lane_rx_flush_chk (
    .clk                 (clk),
    .rst                 (rst),
    .clear               (clear_q),
    .path_event          (pathev_valid_q),
    .path_event_hopid    (pathev_hopid_q),
    .path_event_old_valid(pathev_old_q.dw1.valid),
    .flush_busy          (cret.flush_busy),
    .flush_valid         (cret.flush_valid)
);
