// Simulation model of the 256x256 single-port macro: one-cycle read, the
// output holds during a write
module fakeram7_256x256 (
    input  logic                   clk,
    input  logic                   ce_in,
    input  logic                   we_in,
    input  logic [$clog2(256)-1:0] addr_in,
    input  logic [        256-1:0] wd_in,
    output logic [        256-1:0] rd_out
);

  logic [256-1:0] mem[256];

  always_ff @(posedge clk) begin
    if (ce_in) begin
      if (we_in) mem[addr_in] <= wd_in;
      else rd_out <= mem[addr_in];
    end
  end

endmodule
