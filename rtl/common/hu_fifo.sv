// Flop FIFO with valid/ready on both sides and a registered count
module hu_fifo #(
    parameter int unsigned Width = 32,
    parameter int unsigned Depth = 4
) (
    input  logic                       clk,
    input  logic                       rst,
    input  logic                       flush,
    input  logic                       in_valid,
    output logic                       in_ready,
    input  logic [          Width-1:0] in_data,
    output logic                       out_valid,
    input  logic                       out_ready,
    output logic [          Width-1:0] out_data,
    output logic [$clog2(Depth+1)-1:0] count
);

  localparam int unsigned PtrBits = (Depth > 1) ? $clog2(Depth) : 1;

  // Packed so that synthesis builds registers rather than a memory
  logic [Depth-1:0][Width-1:0] mem;
  logic [PtrBits-1:0] wr_ptr;
  logic [PtrBits-1:0] rd_ptr;
  logic push;
  logic pop;

  assign in_ready = (count != Depth[$clog2(Depth+1)-1:0]);
  assign out_valid = (count != '0);
  assign out_data = mem[rd_ptr];
  assign push = in_valid && in_ready;
  assign pop = out_valid && out_ready;

  always_ff @(posedge clk) begin
    if (push) mem[wr_ptr] <= in_data;
  end

  always_ff @(posedge clk) begin
    if (rst || flush) begin
      wr_ptr <= '0;
      rd_ptr <= '0;
      count  <= '0;
    end else begin
      if (push) wr_ptr <= (wr_ptr == PtrBits'(Depth - 1)) ? '0 : wr_ptr + 1'b1;
      if (pop) rd_ptr <= (rd_ptr == PtrBits'(Depth - 1)) ? '0 : rd_ptr + 1'b1;
      unique case ({
        push, pop
      })
        2'b10:   count <= count + 1'b1;
        2'b01:   count <= count - 1'b1;
        default: ;
      endcase
    end
  end

endmodule
