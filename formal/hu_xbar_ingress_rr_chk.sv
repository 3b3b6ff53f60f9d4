// Round-robin fairness and bounded wait of one crossbar ingress
module hu_xbar_ingress_rr_chk #(
    parameter int unsigned NumXp = 6,
    parameter int unsigned ReadyMax = 2,
    parameter int unsigned AnswerMax = 2,
    parameter int unsigned PopMax = 3,
    parameter int unsigned FullBound = 6
) (
    input logic             clk,
    input logic             rst,
    input logic             clear,
    input logic [NumXp-1:0] asking,
    input logic [NumXp-1:0] win,
    input logic             deq_req_valid,
    input logic             deq_req_ready,
    input logic             deq_resp_valid,
    input logic             pend_valid,
    input logic             q_in_ready,
    input logic             head_valid,
    input logic             head_pop
);

  int ready_wait;
  int answer_wait;
  int pop_wait;
  logic slow;
  int full;
  logic slow_full;
  int lost[NumXp];
  int waited[NumXp];
  logic slow_seen[NumXp];
  logic [NumXp-1:0] lost_bad;
  logic [NumXp-1:0] wait_bad;

  // how long the buffer and the stream keep this ingress waiting
  always_ff @(posedge clk) begin
    if (rst || clear) begin
      ready_wait  <= 0;
      answer_wait <= 0;
      pop_wait    <= 0;
    end else begin
      ready_wait  <= (deq_req_valid && !deq_req_ready) ? ready_wait + 1 : 0;
      answer_wait <= (pend_valid && !deq_resp_valid) ? answer_wait + 1 : 0;
      pop_wait    <= (head_valid && !head_pop) ? pop_wait + 1 : 0;
    end
  end

  assign slow = ready_wait >= ReadyMax || answer_wait >= AnswerMax || pop_wait >= PopMax;

  // cycles in a row with the request queue full
  always_ff @(posedge clk) begin
    if (rst || clear || q_in_ready) begin
      full <= 0;
      slow_full <= 1'b0;
    end else begin
      full <= full + 1;
      slow_full <= slow_full || slow;
    end
  end

  // wins of other egresses while one keeps asking
  always_ff @(posedge clk) begin
    for (int e = 0; e < NumXp; e++) begin
      if (rst || clear || !asking[e] || win[e]) begin
        lost[e] <= 0;
        waited[e] <= 0;
        slow_seen[e] <= 1'b0;
      end else begin
        lost[e] <= lost[e] + int'(win != '0);
        waited[e] <= waited[e] + 1;
        slow_seen[e] <= slow_seen[e] || slow;
      end
    end
  end

  always_comb begin
    for (int e = 0; e < NumXp; e++) begin
      lost_bad[e] = lost[e] >= NumXp;
      wait_bad[e] = waited[e] >= NumXp * FullBound && !slow_seen[e] && !slow;
    end
  end

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (rst || clear); a_fair :
  assert property (lost_bad == '0)
  else $error("crossbar ingress: egresses %b lost %0d times in a row", lost_bad, NumXp);

  // only while the buffer and the stream stay within their bounds
  a_queue_room :
  assert property (full >= FullBound |-> slow_full || slow)
  else $error("crossbar ingress: request queue full for %0d cycles", full);

  a_progress :
  assert property (wait_bad == '0)
  else $error("crossbar ingress: egresses %b waited %0d cycles", wait_bad, NumXp * FullBound);

endmodule
