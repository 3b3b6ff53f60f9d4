// Assertions of the head DW merge
module hu_head_merge_chk
  import hu_pkg::*;
(
    input logic      clk,
    input logic      rst,
    input logic      flush,
    input logic      in_valid,
    input logic      in_ready,
    input logic      in_sop,
    input logic      in_eop,
    input pkt_desc_t in_desc,
    input logic      out_valid,
    input logic      out_ready,
    input logic      out_sop,
    input logic      out_eop,
    input beat_t     out_data,
    input pkt_desc_t out_desc,
    input logic      out_poison,
    input logic      busy_next
);

  logic in_open;
  logic out_open;
  beatcnt_t in_beats;
  beatcnt_t out_beats;
  beatcnt_t in_expect;
  beatcnt_t out_expect;

  // Packet framing and beat counts on both sides
  always_ff @(posedge clk) begin
    if (rst || flush) begin
      in_open  <= 1'b0;
      in_beats <= '0;
    end else if (in_valid && in_ready) begin
      in_open  <= !in_eop;
      in_beats <= in_eop ? '0 : in_beats + 1'b1;
    end
    if (in_valid && in_ready && in_sop) in_expect <= pkt_beats(in_desc.len, in_desc.head_valid);
  end

  always_ff @(posedge clk) begin
    if (rst || flush) begin
      out_open  <= 1'b0;
      out_beats <= '0;
    end else if (out_valid && out_ready) begin
      out_open  <= !out_eop;
      out_beats <= out_eop ? '0 : out_beats + 1'b1;
    end
    if (out_valid && out_ready && out_sop) out_expect <= len_beats(out_desc.len);
  end

  a_flush_ready :
  assert property (@(posedge clk) flush |-> !in_ready);

  // The sender shares the reset, so nothing is offered while it lasts. The
  // first reset cycle is left out because its registers are not yet set.
  a_no_beat_in_reset :
  assert property (@(posedge clk) rst && $past(rst) |-> !in_valid);

  // The antecedents carry the sampled reset and flush, because disable iff
  // reads the values after the edge
  a_out_stable :
  assert property (@(posedge clk) disable iff (rst || flush)
      out_valid && !out_ready && !rst && !flush |=> out_valid && $stable(
      out_sop
  ) && $stable(
      out_eop
  ) && $stable(
      out_data
  ) && $stable(
      out_poison
  ) && (!out_sop || $stable(
      out_desc
  )));

  // framing
  a_in_sop_first :
  assert property (@(posedge clk) disable iff (rst || flush)
      in_valid && in_ready |-> (in_sop == !in_open));
  a_out_sop_first :
  assert property (@(posedge clk) disable iff (rst || flush) out_valid |-> (out_sop == !out_open));
  a_in_beats :
  assert property (@(posedge clk) disable iff (rst || flush)
      in_valid && in_ready && in_eop |->
      (in_beats + 1'b1) == (in_sop ? pkt_beats(
      in_desc.len, in_desc.head_valid
  ) : in_expect));
  a_out_beats :
  assert property (@(posedge clk) disable iff (rst || flush)
      out_valid && out_eop |->
      (out_beats + 1'b1) == (out_sop ? len_beats(
      out_desc.len
  ) : out_expect));
  a_out_plain :
  assert property (@(posedge clk) disable iff (rst || flush)
      out_valid && out_sop |-> !out_desc.head_valid && (out_desc.head == '0));

  a_busy_next :
  assert property (@(posedge clk) disable iff (rst) !$past(
      rst
  ) |-> (out_valid == $past(
      busy_next
  )));

  // one beat a cycle: a waiting input beat or spill is never held back
  // behind an empty output
  a_no_bubble :
  assert property (@(posedge clk) disable iff (rst || flush)
      in_valid && (!out_valid || out_ready) && !rst && !flush |=> out_valid);

endmodule
