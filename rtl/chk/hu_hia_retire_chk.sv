// Ordering invariants of a ring's retirement
module hu_hia_retire_chk
  import hu_hia_pkg::*;
(
    input logic       clk,
    input logic       rst,
    input logic       b_valid,
    input logic [2:0] bq_count,
    input logic [2:0] cq_count,
    input logic       cons_adv,
    input logic       err_valid,
    input logic       stopped
);

  // A response always belongs to a completion still waiting
  assert property (@(posedge clk) disable iff (rst) bq_count <= cq_count)
  else $error("%0d write-back responses for %0d completions", bq_count, cq_count);

  assert property (@(posedge clk) disable iff (rst) !(b_valid && bq_count == 3'(WbQueue)))
  else $error("write-back response queue overflow");

  // One outcome per retirement, and nothing retires behind a failure
  assert property (@(posedge clk) disable iff (rst) !(cons_adv && err_valid))
  else $error("completion and error in one cycle");

  assert property (@(posedge clk) disable iff (rst) stopped |=> !cons_adv)
  else $error("completion after the ring stopped");

endmodule
