// Packet reader of the buffer. It takes granted packets in order, reads
// their words from the store and streams exactly ceil(len/32) beats. An idle
// reader takes a grant straight from the dequeue decision and reads the first
// word in that cycle. A word is read only once it is written, or once the
// packet is complete; beats past the delivered end come out as zeros and the
// last beat carries the poison.
module hu_buf_rd #(
    parameter int unsigned Cells = 128,
    parameter int unsigned WordBeats = 2,
    parameter int unsigned QueueBits = 7,
    parameter int unsigned CellBits = $clog2(Cells),
    parameter int unsigned WordBits = WordBeats * hu_pkg::BeatBits,
    parameter int unsigned WordsPerCell = hu_pkg::MaxIntBeats / WordBeats,
    parameter int unsigned WordIdxBits = $clog2(WordsPerCell)
) (
    input logic clk,
    input logic rst,
    input logic clear,

    // Grant of the dequeue decision, taken in this cycle when idle
    input  logic                              direct_valid,
    output logic                              direct_ready,
    input  logic              [ CellBits-1:0] direct_cell,
    input  logic              [QueueBits-1:0] direct_queue,
    input  hu_pkg::pkt_desc_t                 direct_desc,

    // Granted packets that waited
    input  logic                              grant_valid,
    output logic                              grant_pop,
    input  logic              [ CellBits-1:0] grant_cell,
    input  logic              [QueueBits-1:0] grant_queue,
    input  hu_pkg::pkt_desc_t                 grant_desc,

    // Cell state of the packet being read
    output logic [CellBits-1:0] look_cell,
    input  logic                look_done,
    input  logic [         3:0] look_end,
    input  logic                look_poison,

    // Write progress of the cell being written
    input logic                 wr_active,
    input logic [ CellBits-1:0] wr_cell,
    input logic [WordIdxBits:0] wr_words,

    // Store read port
    input  logic [            1:0] wr_bank_busy,
    output logic                   store_rd_en,
    output logic [   CellBits-1:0] store_rd_cell,
    output logic [WordIdxBits-1:0] store_rd_word,
    input  logic [   WordBits-1:0] store_rd_data,

    // Cell freed once its last word is read
    output logic                 free_valid,
    output logic [ CellBits-1:0] free_cell,
    output logic [QueueBits-1:0] free_queue,

    output logic busy,
    output logic reading,

    hu_pkt_if.src rd
);

  import hu_pkg::*;

  localparam int unsigned WordFifoDepth = 4;
  localparam int unsigned MetaBits = $bits(pkt_desc_t) + 2 * WordBeats + 4;
  localparam int unsigned EntryBits = WordBits + MetaBits;
  localparam int unsigned BeatIdxBits = (WordBeats > 1) ? $clog2(WordBeats) : 1;

  typedef struct packed {
    pkt_desc_t            desc;
    logic [WordBeats-1:0] beat_valid;
    logic [WordBeats-1:0] beat_zero;
    logic                 sop;
    logic                 eop;
    logic                 poison_sop;
    logic                 poison_eop;
  } word_meta_t;

  // Packet being read
  logic                                     pkt_active;
  logic       [               CellBits-1:0] pkt_cell;
  logic       [              QueueBits-1:0] pkt_queue;
  pkt_desc_t                                pkt_desc;
  logic       [              WordIdxBits:0] pkt_word;

  // Packet of this cycle: the one being read, or the one loaded when idle
  logic                                     load;
  logic                                     cur_active;
  logic       [               CellBits-1:0] cur_cell;
  logic       [              QueueBits-1:0] cur_queue;
  pkt_desc_t                                cur_desc;
  beatcnt_t                                 cur_beats;
  logic       [              WordIdxBits:0] cur_words;
  logic       [              WordIdxBits:0] cur_word;

  logic                                     last_word;
  logic                                     bank;
  logic                                     readable;
  logic                                     room;
  logic                                     issue;
  word_meta_t                               issue_meta;

  // Read in flight and word FIFO
  logic                                     inflight;
  word_meta_t                               inflight_meta;
  logic                                     unused_fifo_in_ready;
  logic                                     fifo_out_valid;
  logic                                     fifo_pop;
  logic       [              EntryBits-1:0] fifo_out;
  logic       [$clog2(WordFifoDepth+1)-1:0] fifo_count;
  word_meta_t                               head_meta;
  logic       [               WordBits-1:0] head_data;
  logic       [            BeatIdxBits-1:0] out_beat;
  logic                                     head_last_beat;

  // Direct grants only reach an idle reader with nothing waiting
  assign direct_ready = !pkt_active && !grant_valid;
  assign load = !pkt_active && (direct_valid || grant_valid);

  assign cur_active = pkt_active || load;
  assign cur_cell = pkt_active ? pkt_cell : grant_valid ? grant_cell : direct_cell;
  assign cur_queue = pkt_active ? pkt_queue : grant_valid ? grant_queue : direct_queue;
  assign cur_desc = pkt_active ? pkt_desc : grant_valid ? grant_desc : direct_desc;
  assign cur_word = pkt_active ? pkt_word : '0;
  assign cur_beats = len_beats(cur_desc.len);
  assign cur_words = (WordIdxBits + 1)'((32'(cur_beats) + WordBeats - 1) / WordBeats);

  // Issue one word per cycle at most; the last word waits for the packet end
  assign last_word = (cur_word == cur_words - 1'b1);
  assign bank = cur_word[0] ^ cur_cell[0];
  assign look_cell = cur_cell;
  assign readable = look_done ||
      (!last_word && wr_active && (wr_cell == cur_cell) && (cur_word < wr_words));
  assign room = (32'(fifo_count) + 32'(inflight)) < WordFifoDepth;
  assign issue = cur_active && readable && room && !wr_bank_busy[bank];

  assign store_rd_en = issue;
  assign store_rd_cell = cur_cell;
  assign store_rd_word = cur_word[WordIdxBits-1:0];

  always_comb begin
    issue_meta = '0;
    issue_meta.desc = cur_desc;
    issue_meta.sop = (cur_word == '0);
    issue_meta.eop = last_word;
    issue_meta.poison_sop = look_poison;
    issue_meta.poison_eop = look_poison;
    for (int j = 0; j < WordBeats; j++) begin
      issue_meta.beat_valid[j] = (32'(cur_word) * WordBeats + j) < 32'(cur_beats);
      issue_meta.beat_zero[j]  = look_done && ((32'(cur_word) * WordBeats + j) >= 32'(look_end));
    end
  end

  // A waiting grant follows the last word of the packet before it
  assign grant_pop = grant_valid && (!pkt_active || (issue && last_word));

  always_ff @(posedge clk) begin
    if (rst || clear) begin
      pkt_active <= 1'b0;
      pkt_word   <= '0;
    end else if (pkt_active && issue && last_word) begin
      pkt_active <= grant_valid;
      pkt_word   <= '0;
    end else if (cur_active) begin
      pkt_active <= !(issue && last_word);
      pkt_word   <= cur_word + (WordIdxBits + 1)'(issue);
    end
  end

  always_ff @(posedge clk) begin
    if (grant_pop) begin
      pkt_cell  <= grant_cell;
      pkt_queue <= grant_queue;
      pkt_desc  <= grant_desc;
    end else if (load) begin
      pkt_cell  <= direct_cell;
      pkt_queue <= direct_queue;
      pkt_desc  <= direct_desc;
    end
  end

  assign free_valid = issue && last_word;
  assign free_cell = cur_cell;
  assign free_queue = cur_queue;

  assign busy = pkt_active || inflight || fifo_out_valid;
  assign reading = pkt_active;

  // Store output lands in the word FIFO, which is its register
  always_ff @(posedge clk) begin
    if (rst || clear) inflight <= 1'b0;
    else inflight <= issue;
  end

  always_ff @(posedge clk) begin
    if (issue) inflight_meta <= issue_meta;
  end

  hu_fifo #(
      .Width(EntryBits),
      .Depth(WordFifoDepth)
  ) u_word_fifo (
      .clk      (clk),
      .rst      (rst),
      .flush    (clear),
      .in_valid (inflight),
      .in_ready (unused_fifo_in_ready),
      .in_data  ({inflight_meta, store_rd_data}),
      .out_valid(fifo_out_valid),
      .out_ready(fifo_pop),
      .out_data (fifo_out),
      .count    (fifo_count)
  );

  assign head_meta = word_meta_t'(fifo_out[EntryBits-1:WordBits]);
  assign head_data = fifo_out[WordBits-1:0];

  // Beats go out straight from the FIFO head
  assign head_last_beat = (out_beat == BeatIdxBits'(WordBeats - 1)) ||
      !head_meta.beat_valid[(32'(out_beat)+1)%WordBeats];
  assign fifo_pop = rd.valid && rd.ready && head_last_beat;

  always_ff @(posedge clk) begin
    if (rst || clear) out_beat <= '0;
    else if (rd.valid && rd.ready) out_beat <= head_last_beat ? '0 : out_beat + 1'b1;
  end

  assign rd.valid = fifo_out_valid;
  assign rd.data = head_meta.beat_zero[out_beat] ? '0 : head_data[32'(out_beat)*BeatBits+:BeatBits];
  assign rd.sop = head_meta.sop && (out_beat == '0);
  assign rd.eop = head_meta.eop && head_last_beat;
  assign rd.desc = head_meta.desc;
  assign rd.poison = (rd.sop && head_meta.poison_sop) || (rd.eop && head_meta.poison_eop);

endmodule
