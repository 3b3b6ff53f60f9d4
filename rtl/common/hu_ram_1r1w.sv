// One read and one write port, one-cycle read. A read of the address being
// written in the same cycle returns the old word. Arrays over 4,096 bits
// map to the 64-bit-wide register-file macros; smaller ones are flops.
module hu_ram_1r1w #(
    parameter int unsigned Depth = 128,
    parameter int unsigned Width = 64
) (
    input  logic                     clk,
    input  logic                     we,
    input  logic [$clog2(Depth)-1:0] waddr,
    input  logic [        Width-1:0] wdata,
    input  logic                     re,
    input  logic [$clog2(Depth)-1:0] raddr,
    output logic [        Width-1:0] rdata
);

  localparam int unsigned MacroBits = 64;
  localparam bit UseMacro = (Depth * Width > 4096);

  if (UseMacro) begin : g_macro
    if (Width % MacroBits != 0 || Depth != 128) begin : g_bad
      $fatal(1, "hu_ram_1r1w: no macro for %0dx%0d", Depth, Width);
    end
    for (genvar col = 0; col < Width / MacroBits; col++) begin : g_col
      fakeregfile_128x64 u_macro (
          .rclk     (clk),
          .wclk     (clk),
          .ren_in   (re),
          .raddr_in (raddr),
          .rdata_out(rdata[col*MacroBits+:MacroBits]),
          .wen_in   (we),
          .waddr_in (waddr),
          .wdata_in (wdata[col*MacroBits+:MacroBits]),
          .wmask_in ({MacroBits{1'b1}})
      );
    end
  end else begin : g_flops
    logic [Width-1:0] mem[Depth];

    always_ff @(posedge clk) begin
      if (we) mem[waddr] <= wdata;
      if (re) rdata <= mem[raddr];
    end
  end

endmodule
