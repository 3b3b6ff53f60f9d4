// Credit accounting checker on every lane egress
bind hu_lane_tx_credit hu_lane_tx_credit_chk #(
    .CreditBits(CreditBits),
    .PendBits  (PendBits),
    .SharedBits(SharedBits),
    .DeltaBits (DeltaBits)
) u_hu_lane_tx_credit_chk (
    .clk              (clk),
    .rst              (rst),
    .clear            (clear),
    .link_up          (link_up),
    .counters_up      (link_up_q[0]),
    .link_recovery    (link_recovery),
    .crec_q_valid     (crec_q_valid),
    .crec_q           (crec_q),
    .debit_hit        (debit_hit_q),
    .refund_hit       (refund_hit_q),
    .self_refund_valid(self_q),
    .handover_valid   (handover_q),
    .handover_hit     (handover_hit_q),
    .cut_hit          (cut_hit_q),
    .synced           (synced),
    .credit           (credit),
    .pending          (pending),
    .alloc            (alloc),
    .shared_free      (shared_free),
    .ev_delta         (ev_delta),
    .picked_first     (picked_first_q),
    .picked_delta     (delta)
);
