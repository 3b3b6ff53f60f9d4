// Cell ownership checker on every buffer free list
bind hu_buf_free hu_buf_free_chk #(
    .Cells(Cells)
) u_hu_buf_free_chk (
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
