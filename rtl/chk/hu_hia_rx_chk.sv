// Output buffer and queue invariants of the receive ring engine
module hu_hia_rx_chk
  import hu_hia_pkg::*;
(
    input logic       clk,
    input logic       rst,
    input logic       beat_push,
    input logic [4:0] beat_count,
    input logic [4:0] held_beats,
    input logic       rec_push,
    input logic [4:0] rec_count,
    input logic       r_desc,
    input logic       fetch_queued,
    input logic       post_push,
    input logic [2:0] post_count,
    input logic       ddone_push,
    input logic [2:0] ddone_count,
    input logic       wdone_push,
    input logic [2:0] wdone_count,
    input logic       dbq_pop,
    input logic       dbq_valid,
    input logic       beat_pop,
    input logic       beat_valid,
    input logic [2:0] ret_bq_count,
    input logic [2:0] ret_cq_count,
    input logic       ret_b_valid,
    input logic       ret_cons_adv,
    input logic       ret_err_valid,
    input logic       ret_stopped,
    input logic       run,
    input logic       enable
);

  // The crossbar sends only into counted room
  assert property (@(posedge clk) disable iff (rst) !(beat_push && beat_count == 5'(TxBufBeats)))
  else $error("output buffer overflow");

  // A packet whose last beat went into the head DW merge still has its
  // record, so the merge output register counts as a held beat
  assert property (@(posedge clk) disable iff (rst) rec_count <= held_beats)
  else $error("%0d packets in %0d beats", rec_count, held_beats);

  assert property (@(posedge clk) disable iff (rst) !(rec_push && rec_count == 5'(TxBufBeats + 1)))
  else $error("packet record overflow");

  // A descriptor beat finds its read in the fetch queue, not still on its
  // way in
  assert property (@(posedge clk) disable iff (rst) r_desc |-> fetch_queued)
  else $error("descriptor read data ahead of its fetch queue entry");

  assert property (@(posedge clk) disable iff (rst) !(post_push && post_count == 3'(DescAhead)))
  else $error("posted descriptor queue overflow");

  assert property (@(posedge clk) disable iff (rst) !(ddone_push && ddone_count == 3'(PktQueue)))
  else $error("data response queue overflow");

  assert property (@(posedge clk) disable iff (rst) !(wdone_push && wdone_count == 3'(PktQueue)))
  else $error("data beat queue overflow");

  // Responses and beats match what was issued and buffered
  assert property (@(posedge clk) disable iff (rst) dbq_pop |-> dbq_valid)
  else $error("data write response with no burst open");

  assert property (@(posedge clk) disable iff (rst) beat_pop |-> beat_valid)
  else $error("write beat taken from an empty output buffer");

  assert property (@(posedge clk) disable iff (rst) run |-> $past(enable))
  else $error("receive ring running while disabled");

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
