// Packet store in two banks of single-port RAM. Word w of cell c sits in
// bank w[0] xor c[0], so streaming writes and reads both alternate banks.
// The write port always wins; the reader must not issue a read to the bank
// that wr_bank_busy shows, and retries the next cycle.
module hu_buf_store #(
    parameter int unsigned Cells = 128,
    parameter int unsigned WordBeats = 2,
    parameter int unsigned CellBits = $clog2(Cells),
    parameter int unsigned WordBits = WordBeats * hu_pkg::BeatBits,
    parameter int unsigned WordsPerCell = hu_pkg::MaxIntBeats / WordBeats,
    parameter int unsigned WordIdxBits = $clog2(WordsPerCell)
) (
    input  logic                   clk,
    input  logic                   wr_en,
    input  logic [   CellBits-1:0] wr_cell,
    input  logic [WordIdxBits-1:0] wr_word,
    input  logic [   WordBits-1:0] wr_data,
    output logic [            1:0] wr_bank_busy,
    input  logic                   rd_en,
    input  logic [   CellBits-1:0] rd_cell,
    input  logic [WordIdxBits-1:0] rd_word,
    output logic [   WordBits-1:0] rd_data
);

  localparam int unsigned BankDepth = Cells * WordsPerCell / 2;
  localparam int unsigned AddrBits = $clog2(BankDepth);

  logic                wr_bank;
  logic                rd_bank;
  logic                rd_bank_q;
  logic [AddrBits-1:0] wr_addr;
  logic [AddrBits-1:0] rd_addr;
  logic [WordBits-1:0] bank_rdata[2];

  assign wr_bank = wr_word[0] ^ wr_cell[0];
  assign rd_bank = rd_word[0] ^ rd_cell[0];

  if (WordIdxBits > 1) begin : g_addr_wide
    assign wr_addr = {wr_cell, wr_word[WordIdxBits-1:1]};
    assign rd_addr = {rd_cell, rd_word[WordIdxBits-1:1]};
  end else begin : g_addr_cell
    assign wr_addr = wr_cell;
    assign rd_addr = rd_cell;
  end

  assign wr_bank_busy[0] = wr_en && !wr_bank;
  assign wr_bank_busy[1] = wr_en && wr_bank;

  for (genvar b = 0; b < 2; b++) begin : g_bank
    logic                bank_wr;
    logic                bank_rd;
    logic [AddrBits-1:0] bank_addr;

    assign bank_wr   = wr_bank_busy[b];
    assign bank_rd   = rd_en && (rd_bank == b[0]) && !bank_wr;
    assign bank_addr = bank_wr ? wr_addr : rd_addr;

    hu_ram_sp #(
        .Depth(BankDepth),
        .Width(WordBits)
    ) u_ram (
        .clk  (clk),
        .en   (bank_wr || bank_rd),
        .we   (bank_wr),
        .addr (bank_addr),
        .wdata(wr_data),
        .rdata(bank_rdata[b])
    );
  end

  always_ff @(posedge clk) begin
    if (rd_en) rd_bank_q <= rd_bank;
  end

  assign rd_data = bank_rdata[rd_bank_q];

endmodule
