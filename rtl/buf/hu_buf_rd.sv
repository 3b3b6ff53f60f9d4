// Packet reader of the buffer. It takes granted packets in order and reads
// their store words up to a few words ahead of the egress into a small word
// queue, so a read that loses its bank to a write is retried while the queue
// still feeds the output. Beats leave through an output register, which a
// word arriving at an empty queue reaches directly. A word is read only once
// it is written, or once the packet is complete; beats past the delivered end
// come out as zeros and the last beat carries the poison.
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
    input  hu_pkg::beatcnt_t                  direct_beats,

    // Granted packets that waited
    input  logic                              grant_valid,
    output logic                              grant_pop,
    input  logic              [ CellBits-1:0] grant_cell,
    input  logic              [QueueBits-1:0] grant_queue,
    input  hu_pkg::pkt_desc_t                 grant_desc,
    input  hu_pkg::beatcnt_t                  grant_beats,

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

  // Three words keep the egress fed through a lost read at one beat per
  // cycle, also when a packet ends in a one-beat word. Two are not enough at
  // 69-byte payloads.
  localparam int unsigned QueueDepth = 3;
  localparam int unsigned QueueCountBits = $clog2(QueueDepth + 1);
  localparam int unsigned BeatIdxBits = (WordBeats > 1) ? $clog2(WordBeats) : 1;
  localparam int unsigned WordShift = $clog2(WordBeats);

  typedef struct packed {
    pkt_desc_t            desc;
    logic [WordBeats-1:0] beat_valid;
    logic [WordBeats-1:0] beat_zero;
    logic                 sop;
    logic                 eop;
    logic                 poison_sop;
    logic                 poison_eop;
  } word_meta_t;

  localparam int unsigned MetaBits = $bits(word_meta_t);
  localparam int unsigned EntryBits = WordBits + MetaBits;

  typedef logic [BeatIdxBits-1:0] beat_idx_t;
  typedef logic [WordIdxBits:0] word_count_t;

  // Packet being read
  logic                             pkt_active;
  logic       [       CellBits-1:0] pkt_cell;
  logic       [      QueueBits-1:0] pkt_queue;
  pkt_desc_t                        pkt_desc;
  beatcnt_t                         pkt_limit;
  word_count_t                      pkt_word;

  // Packet of this cycle: the one being read, or the one loaded when idle
  logic                             load;
  logic                             cur_active;
  logic       [       CellBits-1:0] cur_cell;
  logic       [      QueueBits-1:0] cur_queue;
  pkt_desc_t                        cur_desc;
  beatcnt_t                         cur_beats;
  word_count_t                      cur_words;
  word_count_t                      cur_word;

  logic                             last_word;
  logic                             bank;
  logic                             readable;
  logic                             room;
  logic                             issue;
  word_meta_t                       issue_meta;

  // Read in flight
  logic                             inflight;
  word_meta_t                       inflight_meta;

  // Word queue
  logic                             queue_push;
  logic                             unused_queue_ready;
  logic                             queue_valid;
  logic                             queue_pop;
  logic       [      EntryBits-1:0] queue_out;
  logic       [QueueCountBits-1:0] queue_count;
  word_meta_t                       queue_meta;
  logic       [       WordBits-1:0] queue_data;
  beat_idx_t                        queue_beat;

  // Output register and the beat that loads it
  logic                             out_valid;
  logic                             out_take;
  logic                             out_load;
  logic                             bypass;
  word_meta_t                       next_meta;
  logic       [       WordBits-1:0] next_data;
  beat_idx_t                        next_beat;
  logic                             next_last;
  logic                             next_sop;
  logic                             next_eop;

  //--------------------------------------------------------------------------
  // Read issue

  // Direct grants only reach an idle reader with nothing waiting
  assign direct_ready = !pkt_active && !grant_valid;
  assign load = !pkt_active && (direct_valid || grant_valid);

  assign cur_active = pkt_active || load;
  assign cur_cell = pkt_active ? pkt_cell : grant_valid ? grant_cell : direct_cell;
  assign cur_queue = pkt_active ? pkt_queue : grant_valid ? grant_queue : direct_queue;
  assign cur_desc = pkt_active ? pkt_desc : grant_valid ? grant_desc : direct_desc;
  assign cur_beats = pkt_active ? pkt_limit : grant_valid ? grant_beats : direct_beats;
  assign cur_word = pkt_active ? pkt_word : '0;
  assign cur_words = word_count_t'((5'(cur_beats) + 5'(WordBeats - 1)) >> WordShift);

  // The last word waits for the packet end
  assign last_word = (cur_word == cur_words - 1'b1);
  assign bank = cur_word[0] ^ cur_cell[0];
  assign look_cell = cur_cell;
  assign readable = look_done ||
      (!last_word && wr_active && (wr_cell == cur_cell) && (cur_word < wr_words));
  assign room = (32'(queue_count) + 32'(inflight)) < QueueDepth;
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
      logic [4:0] beat;
      beat = 5'((32'(cur_word) << WordShift) + j);
      issue_meta.beat_valid[j] = beat < 5'(cur_beats);
      issue_meta.beat_zero[j]  = look_done && (beat >= 5'(look_end));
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
      pkt_word   <= cur_word + word_count_t'(issue);
    end
  end

  always_ff @(posedge clk) begin
    if (grant_pop) begin
      pkt_cell  <= grant_cell;
      pkt_queue <= grant_queue;
      pkt_desc  <= grant_desc;
      pkt_limit <= grant_beats;
    end else if (load) begin
      pkt_cell  <= direct_cell;
      pkt_queue <= direct_queue;
      pkt_desc  <= direct_desc;
      pkt_limit <= direct_beats;
    end
  end

  assign free_valid = issue && last_word;
  assign free_cell = cur_cell;
  assign free_queue = cur_queue;

  assign busy = pkt_active || inflight || queue_valid || out_valid;
  assign reading = pkt_active;

  always_ff @(posedge clk) begin
    if (rst || clear) inflight <= 1'b0;
    else inflight <= issue;
  end

  always_ff @(posedge clk) begin
    if (issue) inflight_meta <= issue_meta;
  end

  //--------------------------------------------------------------------------
  // Word queue. Issue leaves room for every word in flight, so a push always
  // finds room.

  hu_fifo #(
      .Width(EntryBits),
      .Depth(QueueDepth)
  ) u_word_queue (
      .clk      (clk),
      .rst      (rst),
      .flush    (clear),
      .in_valid (queue_push),
      .in_ready (unused_queue_ready),
      .in_data  ({inflight_meta, store_rd_data}),
      .out_valid(queue_valid),
      .out_ready(queue_pop),
      .out_data (queue_out),
      .count    (queue_count)
  );

  assign queue_meta = word_meta_t'(queue_out[EntryBits-1:WordBits]);
  assign queue_data = queue_out[WordBits-1:0];

  //--------------------------------------------------------------------------
  // Output register. The queue head goes first; with the queue empty a word
  // that arrives from the store loads its first beat here and waits in the
  // queue for the rest.

  assign out_take = !out_valid || rd.ready;
  assign bypass = !queue_valid && inflight;
  assign out_load = out_take && (queue_valid || inflight);

  assign next_meta = bypass ? inflight_meta : queue_meta;
  assign next_data = bypass ? store_rd_data : queue_data;
  assign next_beat = bypass ? '0 : queue_beat;

  if (WordBeats > 1) begin : g_beat_last
    assign next_last = (next_beat == beat_idx_t'(WordBeats - 1)) ||
        !next_meta.beat_valid[next_beat+1'b1];
  end else begin : g_word_last
    logic unused_beat_valid;

    assign unused_beat_valid = next_meta.beat_valid[0];
    assign next_last = 1'b1;
  end

  assign next_sop = next_meta.sop && (next_beat == '0);
  assign next_eop = next_meta.eop && next_last;

  assign queue_pop = out_take && queue_valid && next_last;
  assign queue_push = inflight && !(out_take && bypass && next_last);

  always_ff @(posedge clk) begin
    if (rst || clear) begin
      queue_beat <= '0;
    end else if (out_take && (queue_valid || inflight)) begin
      queue_beat <= next_last ? '0 : next_beat + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (rst || clear) out_valid <= 1'b0;
    else if (out_take) out_valid <= queue_valid || inflight;
  end

  always_ff @(posedge clk) begin
    if (out_load) begin
      rd.data <= next_meta.beat_zero[next_beat] ? '0 :
          next_data[32'(next_beat)*BeatBits+:BeatBits];
      rd.sop <= next_sop;
      rd.eop <= next_eop;
      rd.desc <= next_meta.desc;
      rd.poison <= (next_sop && next_meta.poison_sop) || (next_eop && next_meta.poison_eop);
    end
  end

  assign rd.valid = out_valid;

endmodule
