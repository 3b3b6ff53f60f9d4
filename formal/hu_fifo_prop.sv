// Proof wrapper of hu_fifo against a shift-register reference queue
module hu_fifo_prop #(
    parameter int unsigned Width = 4,
    parameter int unsigned Depth = 3
) (
    input logic             clk,
    input logic             rst,
    input logic             flush,
    input logic             in_valid,
    input logic [Width-1:0] in_data,
    input logic             out_ready
);

  localparam int unsigned CountBits = $clog2(Depth + 1);

  logic                 in_ready;
  logic                 out_valid;
  logic [    Width-1:0] out_data;
  logic [CountBits-1:0] count;

  hu_fifo #(
      .Width(Width),
      .Depth(Depth)
  ) u_dut (
      .clk      (clk),
      .rst      (rst),
      .flush    (flush),
      .in_valid (in_valid),
      .in_ready (in_ready),
      .in_data  (in_data),
      .out_valid(out_valid),
      .out_ready(out_ready),
      .out_data (out_data),
      .count    (count)
  );

  // start in reset
  logic initial_cycle = 1'b1;

  always_ff @(posedge clk) initial_cycle <= 1'b0;

  always_comb begin
    if (initial_cycle) assume (rst);
  end

  // Reference queue. Entry 0 is the oldest, and a pop shifts every entry
  // down by one, so the order is explicit and independent of the pointers.
  logic [Depth-1:0][Width-1:0] ref_data;
  logic [CountBits-1:0] ref_count;
  logic ref_push;
  logic ref_pop;
  logic [CountBits-1:0] ref_slot;

  assign ref_push = in_valid && (ref_count != CountBits'(Depth));
  assign ref_pop  = out_ready && (ref_count != '0);
  assign ref_slot = ref_pop ? ref_count - 1'b1 : ref_count;

  always_ff @(posedge clk) begin
    if (rst || flush) begin
      ref_count <= '0;
    end else begin
      ref_count <= ref_count + CountBits'(ref_push) - CountBits'(ref_pop);
    end
  end

  always_ff @(posedge clk) begin
    for (int i = 0; i < Depth; i++) begin
      if (ref_pop && i < Depth - 1) ref_data[i] <= ref_data[(i<Depth-1)?i+1 : i];
      if (ref_push && ref_slot == CountBits'(i)) ref_data[i] <= in_data;
    end
  end

  // Nothing lost or duplicated, order kept, count consistent
  a_count :
  assert property (@(posedge clk) rst || count == ref_count);

  a_in_ready :
  assert property (@(posedge clk) rst || in_ready == (ref_count != CountBits'(Depth)));

  a_out_valid :
  assert property (@(posedge clk) rst || out_valid == (ref_count != '0));

  a_order :
  assert property (@(posedge clk) rst || !out_valid || out_data == ref_data[0]);

endmodule
