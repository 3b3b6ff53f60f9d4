// Buffer and queue invariants of the transmit ring engine
module hu_hia_tx_chk
  import hu_hia_pkg::*;
(
    input logic       clk,
    input logic       rst,
    input logic [4:0] reserved,
    input logic [4:0] dbuf_count,
    input logic       dbuf_push,
    input logic [2:0] slots_used,
    input logic       dfifo_push,
    input logic [2:0] dfifo_count,
    input logic       arr_push,
    input logic [2:0] arr_count,
    input logic       wq_push,
    input logic       wq_ready,
    input logic       r_desc,
    input logic       ofifo_valid,
    input logic [2:0] ret_bq_count,
    input logic [2:0] ret_cq_count,
    input logic       ret_b_valid,
    input logic       ret_cons_adv,
    input logic       ret_err_valid,
    input logic       ret_stopped,
    input logic       run,
    input logic       enable
);

  // Buffer reads land only in reserved room
  assert property (@(posedge clk) disable iff (rst) reserved <= 5'(TxBufBeats))
  else $error("transmit buffer over-reserved: %0d", reserved);

  assert property (@(posedge clk) disable iff (rst) dbuf_count <= reserved)
  else $error("transmit buffer holds %0d beats, %0d reserved", dbuf_count, reserved);

  assert property (@(posedge clk) disable iff (rst) !(dbuf_push && dbuf_count == 5'(TxBufBeats)))
  else $error("transmit buffer overflow");

  // Descriptors read ahead stay within their slots
  assert property (@(posedge clk) disable iff (rst) slots_used <= 3'(DescAhead))
  else $error("%0d descriptor slots in use", slots_used);

  assert property (@(posedge clk) disable iff (rst) !(dfifo_push && dfifo_count == 3'(DescAhead)))
  else $error("descriptor queue overflow");

  assert property (@(posedge clk) disable iff (rst) !(arr_push && arr_count == 3'(PktQueue)))
  else $error("arrival queue overflow");

  // Completions, two in one packet slot when packets follow back to back
  assert property (@(posedge clk) disable iff (rst) wq_push |-> wq_ready)
  else $error("completion queue overflow");

  // Every descriptor read returns to an open request
  assert property (@(posedge clk) disable iff (rst) r_desc |-> ofifo_valid)
  else $error("descriptor data with no descriptor read open");

  // A ring runs only while enabled
  assert property (@(posedge clk) disable iff (rst) run |-> $past(enable))
  else $error("transmit ring running while disabled");

  // Retirement: a response always belongs to a completion still waiting,
  // one outcome per retirement, and nothing retires behind a failure
  assert property (@(posedge clk) disable iff (rst) ret_bq_count <= ret_cq_count)
  else $error("%0d write-back responses for %0d completions", ret_bq_count, ret_cq_count);

  assert property (@(posedge clk) disable iff (rst) !(ret_b_valid && ret_bq_count == 3'(WbQueue)))
  else $error("write-back response queue overflow");

  assert property (@(posedge clk) disable iff (rst) !(ret_cons_adv && ret_err_valid))
  else $error("completion and error in one cycle");

  assert property (@(posedge clk) disable iff (rst) ret_stopped |=> !ret_cons_adv)
  else $error("completion after the ring stopped");

endmodule
