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
    .link_recovery    (link_recovery),
    .crec_q_valid     (crec_q_valid),
    .crec_q           (crec_q),
    .debit_valid      (debit_valid),
    .debit_hopid      (debit_hopid),
    .refund_valid     (refund_valid),
    .refund_hopid     (refund_hopid),
    .self_refund_valid(self_refund_valid),
    .handover_valid   (handover_valid),
    .handover_hopid   (handover_hopid),
    .synced           (synced),
    .credit           (credit),
    .pending          (pending),
    .alloc            (alloc),
    .shared_free      (shared_free),
    .ev_delta_q       (ev_delta_q)
);
