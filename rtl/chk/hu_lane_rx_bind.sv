// Lane ingress checker, bound to every instance
bind hu_lane_rx hu_lane_rx_chk #(
    .Adp(Adp)
) u_lane_rx_chk (
    .clk          (clk),
    .rst          (rst),
    .clear        (clear_q),
    .link_up      (link.up),
    .link_recovery(link.recovery),
    .look_req     (lookup.req),
    .look_valid   (lookup.valid),
    .enq_valid    (enq.valid),
    .enq_ready    (enq.ready),
    .enq_sop      (enq.sop),
    .enq_eop      (enq.eop),
    .enq_poison   (enq.poison),
    .enq_data     (enq.data),
    .enq_desc     (enq.desc),
    .start_accept (accept),
    .sending_more (emit_q),
    .crec_valid   (crec.valid),
    .crec         (crec.rec),
    .buf_rec_valid(cret.rec_valid),
    .buf_rec      (cret.rec),
    .rel_counter  (u_credit.count_q[cret.rec.hopid]),
    .rel_stage    (u_credit.b_valid_q && u_credit.b_rel_q),
    .rel_restart  ((u_credit.restart & u_credit.b_onehot_q) != '0),
    .occ_req      (cret.occ_req),
    .raise_set    (u_credit.b_raise && u_credit.b_room_ok_q),
    .raise_room   (u_credit.b_room_q),
    .lr_req       (lr_req),
    .err_inc      (cnt.err_inc)
);
