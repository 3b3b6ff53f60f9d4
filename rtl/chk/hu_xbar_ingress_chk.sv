// Grant, dequeue handshake and queue bounds of one crossbar ingress
module hu_xbar_ingress_chk #(
    parameter int unsigned NumXp = 6,
    parameter int unsigned StrayGap = 33,
    localparam int unsigned XpBits = $clog2(NumXp)
) (
    input logic clk,
    input logic rst,
    input logic clear,

    input logic [NumXp-1:0] asking,
    input logic [NumXp-1:0] win,
    input logic             win_stray,
    input logic             drain_valid,
    input logic             stray_take,

    input logic              deq_req_valid,
    input logic              deq_req_ready,
    input logic [       6:0] deq_req_queue,
    input logic [       2:0] deq_req_egress,
    input logic              deq_resp_valid,
    input logic              deq_resp_grant,
    input logic              pend_valid,
    input logic              stream_ready,
    input logic              q_in_valid,
    input logic              q_in_ready,
    input logic              head_valid,
    input logic [XpBits-1:0] head_egress,
    input logic              head_pop,
    input logic              head_next_valid,
    input logic [XpBits-1:0] head_next_egress
);

  // cycles since the last stray take, saturating at the gap
  int since;

  always_ff @(posedge clk) begin
    if (rst || clear) since <= StrayGap;
    else if (stray_take) since <= 1;
    else if (since < StrayGap) since <= since + 1;
  end

  // A stray goes ahead of the egresses once the gap has passed
  a_stray_gap :
  assert property (@(posedge clk) disable iff (rst || clear)
      drain_valid && q_in_ready && since >= StrayGap |-> stray_take && win == '0);

  a_stray_win :
  assert property (@(posedge clk) disable iff (rst || clear) win_stray |-> win != '0);

  a_one_grant :
  assert property (@(posedge clk) disable iff (rst || clear) $onehot0(win));

  a_grant_asked :
  assert property (@(posedge clk) disable iff (rst || clear) (win & ~asking) == '0);

  // A clear withdraws the request, so the attempt starts only outside one
  a_request_held :
  assert property (@(posedge clk) disable iff (rst || clear)
      deq_req_valid && !deq_req_ready && !clear |=> deq_req_valid && $stable(
      {deq_req_queue, deq_req_egress}
  ));

  a_answer_owed :
  assert property (@(posedge clk) disable iff (rst || clear) deq_resp_valid |-> pend_valid);

  a_stream_room :
  assert property (@(posedge clk) disable iff (rst || clear)
      deq_resp_valid && deq_resp_grant |-> stream_ready);

  a_queue_room :
  assert property (@(posedge clk) disable iff (rst || clear) q_in_valid |-> q_in_ready);

  a_pop_head :
  assert property (@(posedge clk) disable iff (rst || clear) head_pop |-> head_valid);

  // the crossbar registers its read ready from the next head
  a_head_next :
  assert property (@(posedge clk) disable iff (rst || clear) !clear |=> head_valid == $past(
      head_next_valid
  ) && (!head_valid || head_egress == $past(
      head_next_egress
  )));

  // The request leaves a register, which the first edge of reset clears
  a_no_request_in_reset :
  assert property (@(posedge clk) rst |=> !deq_req_valid);

endmodule
