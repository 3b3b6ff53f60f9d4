// Crossbar checkers
bind hu_xbar hu_xbar_chk #(
    .Build(Build)
) u_xbar_chk (
    .clk             (clk),
    .rst             (rst),
    .clear           (clear),
    .egr_valid       (out_valid),
    .egr_sop         (out_sop),
    .egr_eop         (out_eop),
    .egr_room_ret    (room_ret),
    .egr_desc        (out_desc),
    .take            (take),
    .rd_ready        (rd_ready),
    .head_valid      (head_valid),
    .head_egress     (head_egress),
    .busy            (busy),
    .owned           (owned),
    .owner           (owner),
    .stray_waiting   (stray_waiting),
    .stray_take      (stray_take),
    .win_stray       (win_stray),
    .stray_take_queue(stray_take_queue),
    .drain_valid     (drain_valid),
    .removal         (removal)
);

bind hu_xbar_ingress hu_xbar_ingress_chk #(
    .NumXp(NumXp)
) u_ingress_chk (
    .clk             (clk),
    .rst             (rst),
    .clear           (clear),
    .asking          (asking),
    .win             (win),
    .win_stray       (win_stray),
    .drain_valid     (drain_valid),
    .stray_take      (stray_take),
    .deq_req_valid   (deq_req_valid),
    .deq_req_ready   (deq_req_ready),
    .deq_req_queue   (deq_req_queue),
    .deq_req_egress  (deq_req_egress),
    .deq_resp_valid  (deq_resp_valid),
    .deq_resp_grant  (deq_resp_grant),
    .pend_valid      (pend_valid),
    .stream_ready    (stream_ready),
    .q_in_valid      (q_in_valid),
    .q_in_ready      (q_in_ready),
    .head_valid      (head_valid),
    .head_egress     (head_egress),
    .head_pop        (head_pop),
    .head_next_valid (head_next_valid),
    .head_next_egress(head_next_egress)
);

bind hu_xbar_sched hu_xbar_sched_chk #(
    .Flows    (Flows),
    .FlowBits (FlowBits),
    .CountBits(CountBits),
    .RoomBits (RoomBits),
    .RoomInit (RoomInit),
    .NumSlots (NumSlots)
) u_sched_chk (
    .clk         (clk),
    .rst         (rst),
    .clear       (clear),
    .p_commit    (p_commit),
    .p_flow      (p_flow),
    .cnt_nz      (cnt_nz),
    .ev_hit      (ev_hit),
    .count       (count),
    .room        (room),
    .discard     (discard),
    .hold        (hold),
    .sl_busy     (sl_busy),
    .sl_done     (sl_done),
    .res_valid   (res_valid),
    .debit_valid (debit_valid),
    .debit_flow  (FlowBits'(debit_hopid)),
    .refund_valid(refund_valid),
    .refund_flow (FlowBits'(refund_hopid)),
    .settle_valid(drain && sl_grant[drain_slot] && sl_debit[drain_slot]),
    .settle_flow (drain_flow),
    .req_valid   (req_valid),
    .k_valid     (k_valid),
    .k_onehot    (k_onehot),
    .p_spent     (p_spent),
    .s_valid     (s_valid),
    .s_picked    (Flows'(s_slice) << (s_group * GroupW))
);
