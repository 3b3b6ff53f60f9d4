// Merges the counter pulses of two sources into one. A pulse that meets
// another on the same counter waits in a backlog of up to seven and goes out
// on a later idle cycle; a pulse that finds the backlog full is lost.
module hu_cnt_merge
  import hu_own_pkg::*;
(
    input logic clk,
    input logic rst,
    hu_cnt_if.dst first,
    input logic [NumErrCnt-1:0] extra_inc,
    hu_cnt_if.src merged
);

  localparam int unsigned BacklogBits = 3;

  logic [NumErrCnt-1:0][BacklogBits-1:0] backlog;

  for (genvar e = 0; e < NumErrCnt; e++) begin : g_cnt
    logic send_backlog;

    assign send_backlog = (backlog[e] != '0) && !first.err_inc[e];
    assign merged.err_inc[e] = first.err_inc[e] || extra_inc[e] || (backlog[e] != '0);

    always_ff @(posedge clk) begin
      if (rst) begin
        backlog[e] <= '0;
      end else if (first.err_inc[e] && extra_inc[e]) begin
        if (backlog[e] != '1) backlog[e] <= backlog[e] + 1'b1;
      end else if (send_backlog && !extra_inc[e]) begin
        backlog[e] <= backlog[e] - 1'b1;
      end
    end
  end

  assign merged.set_valid = first.set_valid;
  assign merged.set_id = first.set_id;
  assign merged.set_kind = first.set_kind;

endmodule
