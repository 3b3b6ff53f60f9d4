// Proof wrapper of one crossbar ingress: one grant at a time, round-robin
// fairness, and a bound on the wait of an egress that keeps asking while
// the buffer and the stream behave within their own bounds.
module hu_xbar_ingress_prop
  import hu_pkg::*;
  import hu_build_pkg::*;
#(
    parameter build_e Build = BuildHost,
    parameter bit CheckProgress = 1'b0,
    parameter int unsigned ReadyMax = 2,
    parameter int unsigned AnswerMax = 2,
    parameter int unsigned PopMax = 3,
    parameter int unsigned FullBound = 6,
    localparam int unsigned NumXp = num_xbar_ports(Build),
    localparam int unsigned XpBits = $clog2(NumXp)
) (
    input logic                                       clk,
    input logic                                       rst,
    input logic                                       clear,
    input logic   [    NumXp-1:0]                     req_valid_in,
    input logic   [    NumXp-1:0][$bits(hopid_t)-1:0] req_queue_in,
    input logic   [    NumXp-1:0][               1:0] req_slot_in,
    input logic   [    NumXp-1:0]                     req_discard_in,
    input logic   [NumHopIds-1:0]                     stray_waiting,
    input logic                                       drain_valid,
    input hopid_t                                     drain_queue,
    input logic   [   XpBits-1:0]                     drain_egress,
    input logic                                       removed_valid,
    input hopid_t                                     removed_queue,
    input logic                                       deq_req_ready,
    input logic                                       deq_resp_valid,
    input logic                                       deq_resp_grant,
    input len_t                                       deq_resp_len,
    input logic                                       deq_resp_head,
    input logic                                       head_pop_in
);

  localparam int unsigned CountBits = 8;

  typedef logic [CountBits-1:0] count_t;

  logic   [ NumXp-1:0] req_valid;
  hopid_t              req_queue        [NumXp];
  logic   [       1:0] req_slot         [NumXp];
  logic                req_discard      [NumXp];
  logic   [ NumXp-1:0] win;
  logic                win_stray;
  logic                stray_take;
  hopid_t              stray_take_queue;
  logic                deq_req_valid;
  hopid_t              deq_req_queue;
  adp_t                deq_req_egress;
  logic                res_valid;
  logic   [XpBits-1:0] res_egress;
  logic   [       1:0] res_slot;
  logic                res_grant;
  len_t                res_len;
  logic                res_head;
  logic                head_valid;
  logic   [XpBits-1:0] head_egress;
  logic                head_discard;
  logic                next_valid;
  logic   [XpBits-1:0] next_egress;
  logic                head_pop;
  logic                head_checked;
  logic   [XpBits-1:0] next_egress_q;
  logic                head_pop_q;

  always_comb begin
    for (int e = 0; e < NumXp; e++) begin
      req_valid[e]   = req_valid_in[e];
      req_queue[e]   = req_queue_in[e];
      req_slot[e]    = req_slot_in[e];
      req_discard[e] = req_discard_in[e];
    end
  end

  hu_xbar_ingress #(
      .Build(Build),
      .Xp   (0)
  ) u_dut (
      .clk             (clk),
      .rst             (rst),
      .clear           (clear),
      .req_valid       (req_valid),
      .req_queue       (req_queue),
      .req_slot        (req_slot),
      .req_discard     (req_discard),
      .win             (win),
      .win_stray       (win_stray),
      .stray_waiting   (stray_waiting),
      .drain_valid     (drain_valid),
      .drain_queue     (drain_queue),
      .drain_egress    (drain_egress),
      .stray_take      (stray_take),
      .stray_take_queue(stray_take_queue),
      .removed_valid   (removed_valid),
      .removed_queue   (removed_queue),
      .deq_req_valid   (deq_req_valid),
      .deq_req_ready   (deq_req_ready),
      .deq_req_queue   (deq_req_queue),
      .deq_req_egress  (deq_req_egress),
      .deq_resp_valid  (deq_resp_valid),
      .deq_resp_grant  (deq_resp_grant),
      .deq_resp_len    (deq_resp_len),
      .deq_resp_head   (deq_resp_head),
      .res_valid       (res_valid),
      .res_egress      (res_egress),
      .res_slot        (res_slot),
      .res_grant       (res_grant),
      .res_len         (res_len),
      .res_head        (res_head),
      .head_valid      (head_valid),
      .head_egress     (head_egress),
      .head_discard    (head_discard),
      .next_valid      (next_valid),
      .next_egress     (next_egress),
      .rd_valid        (head_pop_in),
      .rd_ready        (1'b1),
      .rd_eop          (1'b1)
  );

  assign head_pop = head_pop_in;

  // The ingress and the buffer act on their registered copy of the clear
  logic cleared;

  assign cleared = clear || u_dut.clear_q;

  // start in reset
  logic initial_cycle = 1'b1;

  always_ff @(posedge clk) initial_cycle <= 1'b0;

  always_comb begin
    if (initial_cycle) assume (rst);
  end

  // Buffer side: it answers each request once and in order, takes a
  // waiting request within ReadyMax cycles and answers within AnswerMax.
  // The stream pops its head within PopMax cycles.
  count_t owed;
  count_t ready_wait;
  count_t answer_wait;
  count_t pop_wait;

  always_ff @(posedge clk) begin
    if (rst || cleared) begin
      owed <= '0;
      ready_wait <= '0;
      answer_wait <= '0;
      pop_wait <= '0;
    end else begin
      owed <= owed + count_t'(deq_req_valid && deq_req_ready) - count_t'(deq_resp_valid);
      ready_wait <= (deq_req_valid && !deq_req_ready) ? ready_wait + 1'b1 : '0;
      answer_wait <= (owed != '0 && !deq_resp_valid) ? answer_wait + 1'b1 : '0;
      pop_wait <= (head_valid && !head_pop) ? pop_wait + 1'b1 : '0;
    end
  end

  always_comb begin
    if (deq_resp_valid) assume (owed != '0);
    // the buffer streams a packet only after its answer
    if (head_pop) assume (head_valid && u_dut.answered[u_dut.head_ptr]);
    if (CheckProgress) begin
      assume (ready_wait < count_t'(ReadyMax));
      assume (answer_wait < count_t'(AnswerMax));
      assume (pop_wait < count_t'(PopMax));
    end
  end

  // Waits of each egress that keeps asking
  logic   [NumXp-1:0] asking;
  logic   [NumXp-1:0] others_won;
  count_t [NumXp-1:0] lost;

  // The grant is judged in the cycle it is made, against the asks the
  // ingress takes, which leave out a queue it took a stray from just before
  logic   [NumXp-1:0] win_now;

  assign win_now = u_dut.win_next;

  always_comb begin
    for (int e = 0; e < NumXp; e++) begin
      asking[e] = u_dut.asking[e];
      others_won[e] = (win_now & ~(NumXp'(1) << e)) != '0;
    end
  end

  // cycles in a row that the request queue has been full
  count_t full;

  always_ff @(posedge clk) begin
    if (rst || cleared || u_dut.q_in_ready) full <= '0;
    else full <= full + 1'b1;
  end

  always_ff @(posedge clk) begin
    for (int e = 0; e < NumXp; e++) begin
      if (rst || cleared || !asking[e] || win_now[e]) begin
        lost[e] <= '0;
      end else begin
        lost[e] <= lost[e] + count_t'(others_won[e]);
      end
    end
  end

  // After a pop the next entry heads the stream, since the crossbar
  // registers its read ready from it
  always_ff @(posedge clk) begin
    head_checked <= !(rst || clear || u_dut.clear_q);
    head_pop_q <= head_pop && next_valid;
    next_egress_q <= next_egress;
  end

  a_head_next :
  assert property (@(posedge clk) rst || u_dut.clear_q || !head_checked || !head_pop_q ||
      ((u_dut.ring_count != '0) && (head_egress == next_egress_q)));

  // one grant at a time, only to an egress that asks, shown a cycle later
  a_one_grant :
  assert property (@(posedge clk) rst || cleared || (win_now & (win_now - 1'b1)) == '0);

  a_grant_asked :
  assert property (@(posedge clk) rst || cleared || (win_now & ~asking) == '0);

  a_grant_shown :
  assert property (@(posedge clk) rst || u_dut.clear_q || !head_checked || (win == $past(win_now)));

  for (genvar e = 0; e < NumXp; e++) begin : g_egress
    // round robin: every other egress wins at most once ahead of this one
    a_fair :
    assert property (@(posedge clk) rst || lost[e] < count_t'(NumXp));

  end

  // The queue takes a new request within a bound. Each cycle with room and
  // an asking egress is a win, so with a_fair an egress that keeps asking
  // wins within NumXp * FullBound cycles.
  if (CheckProgress) begin : g_progress
    a_queue_room :
    assert property (@(posedge clk) rst || full < count_t'(FullBound));
  end

endmodule
