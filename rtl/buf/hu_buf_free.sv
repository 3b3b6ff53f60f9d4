// Free list of buffer cells
module hu_buf_free #(
    parameter int unsigned Cells = 128,
    parameter int unsigned CellBits = $clog2(Cells),
    parameter int unsigned CountBits = $clog2(Cells + 1)
) (
    input  logic                 clk,
    input  logic                 rst,
    input  logic                 clear,
    input  logic                 pop,
    output logic [ CellBits-1:0] head,
    output logic [CountBits-1:0] count,
    input  logic                 push_a,
    input  logic [ CellBits-1:0] cell_a,
    input  logic                 push_b,
    input  logic [ CellBits-1:0] cell_b
);

  logic [CellBits-1:0] slots[Cells];
  logic [CellBits-1:0] rd_ptr;
  logic [CellBits-1:0] wr_ptr;
  logic [CellBits-1:0] wr_ptr_b;

  assign head = slots[rd_ptr];
  assign wr_ptr_b = push_a ? wr_ptr + 1'b1 : wr_ptr;

  // Reset loads every cell number, so clear refills the list in one cycle
  always_ff @(posedge clk) begin
    if (rst || clear) begin
      for (int i = 0; i < Cells; i++) begin
        slots[i] <= CellBits'(i);
      end
      rd_ptr <= '0;
      wr_ptr <= '0;
      count  <= CountBits'(Cells);
    end else begin
      if (push_a) slots[wr_ptr] <= cell_a;
      if (push_b) slots[wr_ptr_b] <= cell_b;
      wr_ptr <= wr_ptr + CellBits'(push_a) + CellBits'(push_b);
      if (pop) rd_ptr <= rd_ptr + 1'b1;
      count <= count + CountBits'(push_a) + CountBits'(push_b) - CountBits'(pop);
    end
  end

endmodule
