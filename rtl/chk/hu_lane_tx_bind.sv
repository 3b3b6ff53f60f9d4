// Checker binding of the lane egress
bind hu_lane_tx hu_lane_tx_chk #(
    .BufBeats(BufBeats)
) u_hu_lane_tx_chk (
    .clk             (clk),
    .rst             (rst),
    .clear           (clear),
    .link_up         (link.up),
    .link_recovery   (link.recovery),
    .egr_valid       (egr.valid),
    .egr_sop         (egr.sop),
    .egr_eop         (egr.eop),
    .egr_len         (egr.desc.len),
    .room_ret        (egr.room_ret),
    .hold            (egr.hold),
    .discard         (egr.discard),
    .lane_valid      (lane.valid),
    .lane_ready      (lane.ready),
    .lane_sop        (lane.sop),
    .lane_eop        (lane.eop),
    .lane_data       (lane.data),
    .lane_dws        (lane.dws),
    .lane_poison     (lane.poison),
    .count           (count),
    .handover_valid  (handover_valid),
    .handover_pending(u_credit.pending[handover_hopid] != '0),
    .out_valid       (o_valid),
    .complete        (complete),
    .synced          (synced),
    .all_hops_synced (u_credit.all_synced)
);
