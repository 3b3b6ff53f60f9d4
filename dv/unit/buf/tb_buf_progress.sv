// Write progress monitor, bound into the packet buffer. A cut-through read
// may go up to the word being written, so the progress count offered to the
// reader must equal the words of the current packet stored so far, counted
// here from the store's write port since the packet was admitted.
module tb_buf_progress #(
    parameter int unsigned CountBits = 4
) (
    input logic                 clk,
    input logic                 rst,
    input logic                 clear,
    input logic                 admit,
    input logic                 store_write,
    input logic [CountBits-1:0] wr_words
);

  int unsigned written = 0;
  int unsigned checks = 0;
  int unsigned errors = 0;

  always @(posedge clk) begin
    if (rst || clear || admit) begin
      written <= 0;
    end else if (store_write) begin
      written <= written + 1;
    end
  end

  always @(negedge clk) begin
    if (!rst) begin
      checks++;
      if (int'(wr_words) != written) begin
        errors++;
        if (errors <= 10)
          $error("write progress %0d with %0d words of the packet stored", wr_words, written);
      end
    end
  end

  final $display("write progress monitor: %0d cycles checked, %0d mismatches", checks, errors);

endmodule

bind hu_buf tb_buf_progress #(
    .CountBits(WordIdxBits + 1)
) u_progress (
    .clk        (clk),
    .rst        (rst),
    .clear      (clear_q),
    .admit      (admit),
    .store_write(store_wr_en),
    .wr_words   (wr_words)
);
