// Order, count and flow of hu_fifo against a reference queue
module hu_fifo_chk #(
    parameter int unsigned Width = 32,
    parameter int unsigned Depth = 4
) (
    input logic                       clk,
    input logic                       rst,
    input logic                       flush,
    input logic                       in_valid,
    input logic                       in_ready,
    input logic [          Width-1:0] in_data,
    input logic                       out_valid,
    input logic                       out_ready,
    input logic [          Width-1:0] out_data,
    input logic [$clog2(Depth+1)-1:0] count
);

  localparam int unsigned CountBits = $clog2(Depth + 1);

  logic [Width-1:0] ref_data[Depth];
  logic [CountBits-1:0] ref_count;
  logic ref_push;
  logic ref_pop;

  assign ref_push = in_valid && (ref_count != CountBits'(Depth));
  assign ref_pop  = out_ready && (ref_count != '0);

  // reference queue, oldest entry first
  always_ff @(posedge clk) begin
    if (rst || flush) begin
      ref_count <= '0;
    end else begin
      for (int i = 0; i < Depth; i++) begin
        if (ref_pop && i < Depth - 1) ref_data[i] <= ref_data[i+1];
        if (ref_push && int'(ref_count) - int'(ref_pop) == i) ref_data[i] <= in_data;
      end
      ref_count <= ref_count + CountBits'(ref_push) - CountBits'(ref_pop);
    end
  end

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (rst); a_count :
  assert property (count == ref_count)
  else $error("fifo: count %0d, expected %0d", count, ref_count);

  a_in_ready :
  assert property (in_ready == (ref_count != CountBits'(Depth)))
  else $error("fifo: in_ready wrong at count %0d", ref_count);

  a_out_valid :
  assert property (out_valid == (ref_count != '0))
  else $error("fifo: out_valid wrong at count %0d", ref_count);

  a_order :
  assert property (out_valid |-> out_data === ref_data[0])
  else $error("fifo: head %0h, expected %0h", out_data, ref_data[0]);

  a_flush_empties :
  assert property (flush |=> !out_valid && count == '0)
  else $error("fifo: not empty after flush");

endmodule
