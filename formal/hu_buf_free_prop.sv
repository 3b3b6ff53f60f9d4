// Proof wrapper of the buffer free list: every cell is either free or
// taken, never both and never twice
module hu_buf_free_prop #(
    parameter int unsigned Cells = 4,
    localparam int unsigned CellBits = $clog2(Cells),
    localparam int unsigned CountBits = $clog2(Cells + 1)
) (
    input logic                clk,
    input logic                rst,
    input logic                clear,
    input logic                pop,
    input logic                push_a,
    input logic [CellBits-1:0] cell_a,
    input logic                push_b,
    input logic [CellBits-1:0] cell_b
);

  logic [ CellBits-1:0] head;
  logic [CountBits-1:0] count;

  hu_buf_free #(
      .Cells(Cells)
  ) u_dut (
      .clk   (clk),
      .rst   (rst),
      .clear (clear),
      .pop   (pop),
      .head  (head),
      .count (count),
      .push_a(push_a),
      .cell_a(cell_a),
      .push_b(push_b),
      .cell_b(cell_b)
  );

  // start in reset
  logic initial_cycle = 1'b1;

  always_ff @(posedge clk) initial_cycle <= 1'b0;

  always_comb begin
    if (initial_cycle) assume (rst);
  end

  // Cells handed out and not yet returned
  logic [Cells-1:0] taken;
  logic [CountBits-1:0] taken_count;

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
    taken_count = '0;
    for (int c = 0; c < Cells; c++) taken_count = taken_count + CountBits'(taken[c]);
  end

  // The buffer takes a cell only when one is free and returns only cells
  // it holds, each once, and never the one it takes in the same cycle.
  always_comb begin
    if (pop) assume (count != '0);
    if (push_a) assume (taken[cell_a] && !(pop && head == cell_a));
    if (push_b) assume (taken[cell_b] && !(pop && head == cell_b));
    if (push_a && push_b) assume (cell_a != cell_b);
  end

  // the head of a nonempty list is a free cell
  a_head_free :
  assert property (@(posedge clk) rst || count == '0 || !taken[head]);

  // free and taken cells add up to the store
  a_count :
  assert property (@(posedge clk) rst || count + taken_count == CountBits'(Cells));

endmodule
