// Merges the counter pulses of two sources into one. A pulse that meets
// another on the same counter waits in a backlog of up to seven and goes out
// on a later idle cycle; a pulse that finds the backlog full is lost. The
// merged pulses and set events leave from registers, one cycle after the
// sources, because the configuration unit reads them across the unit
// boundary.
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

    always_ff @(posedge clk) begin
      if (rst) begin
        backlog[e] <= '0;
      end else if (first.err_inc[e] && extra_inc[e]) begin
        if (backlog[e] != '1) backlog[e] <= backlog[e] + 1'b1;
      end else if (send_backlog && !extra_inc[e]) begin
        backlog[e] <= backlog[e] - 1'b1;
      end
    end

    always_ff @(posedge clk) begin
      if (rst) merged.err_inc[e] <= 1'b0;
      else merged.err_inc[e] <= first.err_inc[e] || extra_inc[e] || (backlog[e] != '0);
    end
  end

  // Set events
  always_ff @(posedge clk) begin
    if (rst) merged.set_valid <= 1'b0;
    else merged.set_valid <= first.set_valid;
  end

  always_ff @(posedge clk) begin
    merged.set_id   <= first.set_id;
    merged.set_kind <= first.set_kind;
  end

endmodule
