// Single-port RAM, one-cycle read. Arrays over 4,096 bits map to the
// 256-bit-wide single-port macros; smaller ones are flops.
module hu_ram_sp #(
    parameter int unsigned Depth = 256,
    parameter int unsigned Width = 256
) (
    input  logic                     clk,
    input  logic                     en,
    input  logic                     we,
    input  logic [$clog2(Depth)-1:0] addr,
    input  logic [        Width-1:0] wdata,
    output logic [        Width-1:0] rdata
);

  localparam int unsigned MacroBits = 256;
  localparam bit UseMacro = (Depth * Width > 4096);

  if (UseMacro) begin : g_macro
    if (Width % MacroBits != 0 || !(Depth inside {64, 256})) begin : g_bad
      $fatal(1, "hu_ram_sp: no macro for %0dx%0d", Depth, Width);
    end
    for (genvar col = 0; col < Width / MacroBits; col++) begin : g_col
      if (Depth == 256) begin : g_256
        fakeram7_256x256 u_macro (
            .clk    (clk),
            .ce_in  (en),
            .we_in  (we),
            .addr_in(addr),
            .wd_in  (wdata[col*MacroBits+:MacroBits]),
            .rd_out (rdata[col*MacroBits+:MacroBits])
        );
      end else begin : g_64
        fakeram7_64x256 u_macro (
            .clk    (clk),
            .ce_in  (en),
            .we_in  (we),
            .addr_in(addr),
            .wd_in  (wdata[col*MacroBits+:MacroBits]),
            .rd_out (rdata[col*MacroBits+:MacroBits])
        );
      end
    end
  end else begin : g_flops
    logic [Width-1:0] mem[Depth];

    always_ff @(posedge clk) begin
      if (en) begin
        if (we) mem[addr] <= wdata;
        else rdata <= mem[addr];
      end
    end
  end

endmodule
