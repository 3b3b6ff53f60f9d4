// Free list of buffer cells. Both next heads, the slot after the read
// pointer (or a cell pushed into it in the same cycle) and the head kept, are
// registered, and the registered pop picks between them, so the cell
// decoders behind the head start at a flop and the late pop meets only one
// register. Whether a cell is free is registered for both outcomes the same
// way.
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
    output logic                 nonempty,
    input  logic                 push_a,
    input  logic [ CellBits-1:0] cell_a,
    input  logic                 push_b,
    input  logic [ CellBits-1:0] cell_b
);

  logic [ CellBits-1:0] slots        [Cells];
  logic [ CellBits-1:0] rd_ptr;
  logic [ CellBits-1:0] rd_ptr_next;
  logic [ CellBits-1:0] rd_base;
  logic [ CellBits-1:0] wr_ptr;
  logic [ CellBits-1:0] wr_ptr_b;
  logic [ CellBits-1:0] head_kept;
  logic [ CellBits-1:0] head_popped;
  logic [ CellBits-1:0] head_if_pop;
  logic [ CellBits-1:0] head_if_kept;
  logic [CountBits-1:0] count_base;
  logic [CountBits-1:0] count_next;
  logic                 popped;
  logic                 any_kept;
  logic                 any_popped;

  // The pop is decided late, so it only goes into a register, and the head,
  // read pointer and count of the next cycle pick their values by it there.
  assign head = popped ? head_if_pop : head_if_kept;
  assign rd_ptr = rd_base + CellBits'(popped);
  assign count = count_base - CountBits'(popped);
  assign nonempty = popped ? any_popped : any_kept;

  assign wr_ptr_b = push_a ? wr_ptr + 1'b1 : wr_ptr;
  assign count_next = count + CountBits'(push_a) + CountBits'(push_b);
  assign rd_ptr_next = rd_ptr + 1'b1;

  // Next head for both outcomes of the pop. A slot written in this cycle is
  // only read here when the list holds no other cell.
  always_comb begin
    head_kept = head;
    if (count == '0) begin
      if (push_a) head_kept = cell_a;
      else if (push_b) head_kept = cell_b;
    end

    head_popped = slots[rd_ptr_next];
    if (push_a && (wr_ptr == rd_ptr_next)) head_popped = cell_a;
    else if (push_b && (wr_ptr_b == rd_ptr_next)) head_popped = cell_b;
  end

  // Reset loads every cell number, so clear refills the list in one cycle
  always_ff @(posedge clk) begin
    if (rst || clear) begin
      for (int i = 0; i < Cells; i++) begin
        slots[i] <= CellBits'(i);
      end
      rd_base <= '0;
      wr_ptr <= '0;
      count_base <= CountBits'(Cells);
      any_kept <= 1'b1;
      any_popped <= Cells > 1;
      popped <= 1'b0;
      head_if_pop <= '0;
      head_if_kept <= '0;
    end else begin
      if (push_a) slots[wr_ptr] <= cell_a;
      if (push_b) slots[wr_ptr_b] <= cell_b;
      wr_ptr <= wr_ptr + CellBits'(push_a) + CellBits'(push_b);
      rd_base <= rd_ptr;
      count_base <= count_next;
      any_kept <= count_next != '0;
      any_popped <= count_next > CountBits'(1);
      popped <= pop;
      head_if_pop <= head_popped;
      head_if_kept <= head_kept;
    end
  end

endmodule
