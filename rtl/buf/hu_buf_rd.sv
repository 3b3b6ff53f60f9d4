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

    // Granted packets that waited. grant_select is an equal copy of
    // grant_valid that drives only the selects of the loaded packet.
    input  logic                              grant_valid,
    input  logic                              grant_select,
    output logic                              grant_pop,
    input  logic              [ CellBits-1:0] grant_cell,
    input  logic              [QueueBits-1:0] grant_queue,
    input  hu_pkg::pkt_desc_t                 grant_desc,
    input  hu_pkg::beatcnt_t                  grant_beats,

    // Cell state of the packet being read, and of the one loaded when idle
    output logic [CellBits-1:0] look_cell,
    input  logic                look_done,
    input  logic [         3:0] look_end,
    input  logic                look_poison,
    output logic [CellBits-1:0] look_new_cell,
    input  logic                look_new_done,
    input  logic [         3:0] look_new_end,
    input  logic                look_new_poison,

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
  logic        [      CellBits-1:0] pkt_cell;
  logic        [     QueueBits-1:0] pkt_queue;
  pkt_desc_t                        pkt_desc;
  beatcnt_t                         pkt_limit;
  word_count_t                      pkt_word;
  word_count_t                      pkt_words;
  logic                             pkt_last;
  logic                             pkt_readable;
  logic                             pkt_issue;

  // Packet loaded when idle, at its first word
  logic                             load;
  logic        [      CellBits-1:0] new_cell;
  logic        [     QueueBits-1:0] new_queue;
  pkt_desc_t                        new_desc;
  beatcnt_t                         new_beats;
  logic                             new_last;
  logic                             new_readable;
  logic                             new_issue;

  // Word of this cycle
  logic        [      CellBits-1:0] cur_cell;
  beatcnt_t                         cur_beats;
  word_count_t                      cur_word;
  logic                             cur_done;
  logic        [               3:0] cur_end;
  logic                             cur_poison;
  logic                             last_word;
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
  logic        [     EntryBits-1:0] queue_out;
  logic        [QueueCountBits-1:0] queue_count;
  word_meta_t                       queue_meta;
  logic        [      WordBits-1:0] queue_data;
  beat_idx_t                        queue_beat;

  // Output register and the beat that loads it
  logic                             out_valid;
  logic                             out_take;
  logic                             out_load;
  logic                             bypass;
  word_meta_t                       next_meta;
  logic        [      WordBits-1:0] next_data;
  beat_idx_t                        next_beat;
  logic                             next_last;
  logic                             next_zero;
  beat_t                            next_beat_data;
  logic                             next_sop;
  logic                             next_eop;

  //--------------------------------------------------------------------------
  // Read issue. The packet being read and the packet loaded when idle decide
  // their issue apart, each from its own cell state, so the load of the next
  // grant does not wait on the idle path through the grant queue.

  function automatic word_count_t words_of(input beatcnt_t beats);
    return word_count_t'((5'(beats) + 5'(WordBeats - 1)) >> WordShift);
  endfunction

  assign room = (32'(queue_count) + 32'(inflight)) < QueueDepth;

  // The last word waits for the packet end
  assign pkt_words = words_of(pkt_limit);
  assign pkt_last = (pkt_word == pkt_words - 1'b1);
  assign look_cell = pkt_cell;
  assign pkt_readable = look_done ||
      (!pkt_last && wr_active && (wr_cell == pkt_cell) && (pkt_word < wr_words));
  assign pkt_issue = pkt_active && pkt_readable && room && !wr_bank_busy[pkt_word[0]^pkt_cell[0]];

  // Direct grants only reach an idle reader with nothing waiting
  assign direct_ready = !pkt_active && !grant_valid;
  assign load = !pkt_active && (direct_valid || grant_valid);
  assign new_cell = grant_select ? grant_cell : direct_cell;
  assign new_queue = grant_select ? grant_queue : direct_queue;
  assign new_desc = grant_select ? grant_desc : direct_desc;
  assign new_beats = grant_select ? grant_beats : direct_beats;
  assign new_last = (words_of(new_beats) == word_count_t'(1));
  assign look_new_cell = new_cell;
  assign new_readable = look_new_done ||
      (!new_last && wr_active && (wr_cell == new_cell) && (wr_words != '0));
  assign new_issue = load && new_readable && room && !wr_bank_busy[new_cell[0]];

  assign issue = pkt_active ? pkt_issue : new_issue;
  assign last_word = pkt_active ? pkt_last : new_last;
  assign cur_cell = pkt_active ? pkt_cell : new_cell;
  assign cur_beats = pkt_active ? pkt_limit : new_beats;
  assign cur_word = pkt_active ? pkt_word : '0;
  assign cur_done = pkt_active ? look_done : look_new_done;
  assign cur_end = pkt_active ? look_end : look_new_end;
  assign cur_poison = pkt_active ? look_poison : look_new_poison;

  assign store_rd_en = issue;
  assign store_rd_cell = cur_cell;
  assign store_rd_word = cur_word[WordIdxBits-1:0];

  always_comb begin
    issue_meta = '0;
    issue_meta.desc = pkt_active ? pkt_desc : new_desc;
    issue_meta.sop = (cur_word == '0);
    issue_meta.eop = last_word;
    issue_meta.poison_sop = cur_poison;
    issue_meta.poison_eop = cur_poison;
    for (int j = 0; j < WordBeats; j++) begin
      logic [4:0] beat;
      beat = 5'((32'(cur_word) << WordShift) + j);
      issue_meta.beat_valid[j] = beat < 5'(cur_beats);
      issue_meta.beat_zero[j] = cur_done && (beat >= 5'(cur_end));
    end
  end

  // A waiting grant follows the last word of the packet before it
  assign grant_pop = grant_valid && (!pkt_active || (pkt_issue && pkt_last));

  always_ff @(posedge clk) begin
    if (rst || clear) begin
      pkt_active <= 1'b0;
      pkt_word   <= '0;
    end else if (pkt_active) begin
      if (pkt_issue && pkt_last) begin
        pkt_active <= grant_valid;
        pkt_word   <= '0;
      end else begin
        pkt_word <= pkt_word + word_count_t'(pkt_issue);
      end
    end else if (load) begin
      pkt_active <= !(new_issue && new_last);
      pkt_word   <= word_count_t'(new_issue);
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
  assign free_queue = pkt_active ? pkt_queue : new_queue;

  assign busy = pkt_active || inflight || queue_valid || out_valid;
  assign reading = pkt_active;

  always_ff @(posedge clk) begin
    if (rst || clear) inflight <= 1'b0;
    else inflight <= issue;
  end

  // Loaded every cycle and read only with inflight set. An enable here put
  // the issue decision's fan-out in front of every metadata bit.
  always_ff @(posedge clk) begin
    inflight_meta <= issue_meta;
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

  if (WordBeats > 1) begin : g_beat_select
    assign next_last = (next_beat == beat_idx_t'(WordBeats - 1)) ||
        !next_meta.beat_valid[next_beat+1'b1];
    assign next_zero = next_meta.beat_zero[next_beat];
    assign next_beat_data = next_data[32'(next_beat)*BeatBits+:BeatBits];
  end else begin : g_word_beat
    logic unused_beat_valid;

    assign unused_beat_valid = next_meta.beat_valid[0];
    assign next_last = 1'b1;
    assign next_zero = next_meta.beat_zero[0];
    assign next_beat_data = next_data;
  end

  assign next_sop   = next_meta.sop && (next_beat == '0);
  assign next_eop   = next_meta.eop && next_last;

  assign queue_pop  = out_take && queue_valid && next_last;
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
      rd.data <= next_zero ? '0 : next_beat_data;
      rd.sop <= next_sop;
      rd.eop <= next_eop;
      rd.desc <= next_meta.desc;
      rd.poison <= (next_sop && next_meta.poison_sop) || (next_eop && next_meta.poison_eop);
    end
  end

  assign rd.valid = out_valid;

endmodule
