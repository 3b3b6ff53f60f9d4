// Grant, dequeue handshake and queue bounds of one crossbar ingress
module hu_xbar_ingress_chk #(
    parameter int unsigned NumXp = 6,
    parameter int unsigned StrayGap = 33,
    parameter int unsigned RingDepth = 4,
    localparam int unsigned XpBits = $clog2(NumXp),
    localparam int unsigned RingBits = $clog2(RingDepth)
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
    input logic              out_stale,
    input logic              out_removed,
    input logic              deq_resp_valid,
    input logic              deq_resp_grant,
    input logic [RingBits:0] ring_count,
    input logic              q_in_valid,
    input logic              q_in_ready,
    input logic              head_valid,
    input logic [XpBits-1:0] head_egress,
    input logic              head_pop,
    input logic              rd_valid,
    input logic              rd_ready,
    input logic              next_valid,
    input logic [XpBits-1:0] next_egress
);

  // A disable reads current values, and the registered clear has already
  // fallen at the edge that closes its cycle, so a copy of it masks the
  // cycle whose values that edge samples. A reset is not masked that way,
  // so the properties that look ahead carry the sampled reset in their
  // antecedent.
  logic clear_d;
  logic off;

  always_ff @(posedge clk) clear_d <= !rst && clear;

  assign off = rst || clear || clear_d;

  // cycles since the last stray take, saturating at the gap
  int since;

  // answers owed by the buffer
  int owed;

  always_ff @(posedge clk) begin
    if (rst || clear) owed <= 0;
    else owed <= owed + int'(deq_req_valid && deq_req_ready) - int'(deq_resp_valid);
  end

  always_ff @(posedge clk) begin
    if (rst || clear) since <= StrayGap;
    else if (stray_take) since <= 1;
    else if (since < StrayGap) since <= since + 1;
  end

  // A stray goes ahead of the egresses once the gap has passed
  a_stray_gap :
  assert property (@(posedge clk) disable iff (off)
      drain_valid && q_in_ready && since >= StrayGap |-> stray_take && win == '0);

  a_stray_win :
  assert property (@(posedge clk) disable iff (off) win_stray |-> win != '0);

  a_one_grant :
  assert property (@(posedge clk) disable iff (off) $onehot0(win));

  a_grant_asked :
  assert property (@(posedge clk) disable iff (off) (win & ~asking) == '0);

  // A clear withdraws the request, so the attempt starts only outside one.
  // The removal of its queue withdraws it too.
  a_request_held :
  assert property (@(posedge clk) disable iff (off)
      !rst && deq_req_valid && !deq_req_ready && !clear && !out_removed |=> deq_req_valid && $stable(
      {deq_req_queue, deq_req_egress}
  ));

  a_stale_not_shown :
  assert property (@(posedge clk) disable iff (off) out_stale |-> !deq_req_valid);

  a_answer_owed :
  assert property (@(posedge clk) disable iff (off) deq_resp_valid |-> owed > 0);

  a_ring_room :
  assert property (@(posedge clk) disable iff (off)
      deq_req_valid && deq_req_ready |-> 32'(ring_count) < RingDepth);

  a_answers_in_ring :
  assert property (@(posedge clk) disable iff (off) owed <= 32'(ring_count));

  a_queue_room :
  assert property (@(posedge clk) disable iff (off) q_in_valid |-> q_in_ready);

  a_pop_head :
  assert property (@(posedge clk) disable iff (off) head_pop |-> head_valid);

  a_beat_has_head :
  assert property (@(posedge clk) disable iff (off) rd_valid && rd_ready |-> head_valid);

  // the crossbar registers its read ready from the head after the pop
  a_head_next :
  assert property (@(posedge clk) disable iff (off)
      !rst && head_pop && next_valid |=> (ring_count != '0) && head_egress == $past(
      next_egress
  ));

  a_head_kept :
  assert property (@(posedge clk) disable iff (off)
      !rst && head_valid && !head_pop |=> (ring_count != '0) && head_egress == $past(
      head_egress
  ));

  // The request leaves a register, which the first edge of reset clears
  a_no_request_in_reset :
  assert property (@(posedge clk) rst |=> !deq_req_valid);

endmodule
