// Merges the counter pulses of two sources into one
module hu_cnt_merge
  import hu_own_pkg::*;
(
    input logic clk,
    input logic rst,
    input logic clear,
    hu_cnt_if.dst first,
    input logic [NumErrCnt-1:0] extra_inc,
    hu_cnt_if.src merged
);

  // A pulse that meets another waits here for an idle cycle. The backlog only
  // grows in a cycle where both sources pulse, and at the lane egress the
  // first source pulses at most once for each packet it held when its link
  // went down (32 buffer beats, the packer and the output stage), so six bits
  // leave margin. A pulse that still finds the backlog full is lost.
  localparam int unsigned BacklogBits = 6;

  logic clear_q;
  logic [NumErrCnt-1:0][BacklogBits-1:0] backlog;
  logic [NumErrCnt-1:0] err_inc_q;
  logic set_valid_q;

  always_ff @(posedge clk) begin
    if (rst) clear_q <= 1'b0;
    else clear_q <= clear;
  end

  for (genvar e = 0; e < NumErrCnt; e++) begin : g_cnt
    logic send_backlog;

    assign send_backlog = (backlog[e] != '0) && !first.err_inc[e];

    always_ff @(posedge clk) begin
      if (rst || clear_q) begin
        backlog[e] <= '0;
      end else if (first.err_inc[e] && extra_inc[e]) begin
        if (backlog[e] != '1) backlog[e] <= backlog[e] + 1'b1;
      end else if (send_backlog && !extra_inc[e]) begin
        backlog[e] <= backlog[e] - 1'b1;
      end
    end

    always_ff @(posedge clk) begin
      if (rst || clear_q) err_inc_q[e] <= 1'b0;
      else err_inc_q[e] <= first.err_inc[e] || extra_inc[e] || (backlog[e] != '0);
    end
  end

  // Set events
  always_ff @(posedge clk) begin
    if (rst || clear_q) set_valid_q <= 1'b0;
    else set_valid_q <= first.set_valid;
  end

  always_ff @(posedge clk) begin
    merged.set_id   <= first.set_id;
    merged.set_kind <= first.set_kind;
  end

  // The registers still hold pre-clear pulses in the clear cycle, and the
  // counters space may take that cycle's pulses after its own clear, so we
  // mask them here.
  assign merged.err_inc   = err_inc_q & {NumErrCnt{!clear_q}};
  assign merged.set_valid = set_valid_q && !clear_q;

endmodule
