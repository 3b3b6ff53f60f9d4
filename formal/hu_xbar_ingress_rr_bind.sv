// Fairness checker on every crossbar ingress
bind hu_xbar_ingress hu_xbar_ingress_rr_chk #(
    .NumXp(NumXp)
) u_hu_xbar_ingress_rr_chk (
    .clk           (clk),
    .rst           (rst),
    .clear         (clear_q),
    .asking        (asking),
    .win           (win_next),
    .deq_req_valid (deq_req_valid),
    .deq_req_ready (deq_req_ready),
    .deq_resp_valid(deq_resp_valid),
    .pend_valid    (ring_count != '0 && !answered[answer_ptr]),
    .q_in_ready    (q_in_ready),
    .head_valid    (head_valid),
    .head_pop      (head_pop)
);
