// Reference-queue checker on every hu_fifo
bind hu_fifo hu_fifo_chk #(
    .Width(Width),
    .Depth(Depth)
) u_hu_fifo_chk (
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
