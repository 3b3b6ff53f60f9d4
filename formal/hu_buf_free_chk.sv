// Ownership of buffer cells: each one free or taken, never both or twice
module hu_buf_free_chk #(
    parameter int unsigned Cells = 128,
    parameter int unsigned CellBits = $clog2(Cells),
    parameter int unsigned CountBits = $clog2(Cells + 1)
) (
    input logic                 clk,
    input logic                 rst,
    input logic                 clear,
    input logic                 pop,
    input logic [ CellBits-1:0] head,
    input logic [CountBits-1:0] count,
    input logic                 push_a,
    input logic [ CellBits-1:0] cell_a,
    input logic                 push_b,
    input logic [ CellBits-1:0] cell_b
);

  logic [Cells-1:0] taken;
  int taken_count;

  always_ff @(posedge clk) begin
    if (rst || clear) begin
      taken <= '0;
    end else begin
      if (pop) taken[head] <= 1'b1;
      if (push_a) taken[cell_a] <= 1'b0;
      if (push_b) taken[cell_b] <= 1'b0;
    end
  end

  always_comb begin
    taken_count = 0;
    for (int c = 0; c < Cells; c++) taken_count += int'(taken[c]);
  end

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (rst || clear); a_pop_free :
  assert property (pop |-> count != '0 && !taken[head])
  else $error("free list: cell %0d taken twice", head);

  a_return_a :
  assert property (push_a |-> taken[cell_a] && !(pop && head == cell_a))
  else $error("free list: cell %0d returned while free", cell_a);

  a_return_b :
  assert property (push_b |-> taken[cell_b] && !(pop && head == cell_b) && !(push_a && cell_a == cell_b))
  else $error("free list: cell %0d returned while free", cell_b);

  a_count :
  assert property (int'(count) + taken_count == Cells)
  else $error("free list: %0d free and %0d taken of %0d", count, taken_count, Cells);

endmodule
