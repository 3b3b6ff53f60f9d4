// Write side of the packet buffer. A first beat is classified against its
// queue's path copy and allocation and, when admitted, takes the free-list
// head as its cell. Beats then pass a write stage that pairs lane beats into
// store words, and the stage reports the packet end and the write progress
// that a cut-through read and the walker follow.
module hu_buf_wr #(
    parameter bit IsLane = 1'b1,
    parameter bit IsCtl = 1'b0,
    parameter int unsigned Cells = 128,
    parameter int unsigned NfcCells = 4,
    parameter int unsigned PoolCells = 32,
    parameter int unsigned NumQueues = 128,
    parameter int unsigned WordBeats = 2,
    parameter int unsigned NumXp = 7,
    parameter int unsigned CtlXp = 0,
    parameter int unsigned CellBits = $clog2(Cells),
    parameter int unsigned QueueBits = $clog2(NumQueues),
    parameter int unsigned WordBits = WordBeats * hu_pkg::BeatBits,
    parameter int unsigned WordsPerCell = hu_pkg::MaxIntBeats / WordBeats,
    parameter int unsigned WordIdxBits = $clog2(WordsPerCell)
) (
    input logic clk,
    input logic rst,
    input logic clear,

    hu_enq_if.dst   enq,
    hu_enqev_if.src enqev,

    // Queue state for the admission
    input logic [ CellBits-1:0] free_head,
    input logic                 free_any,
    input logic                 reserve_ok,
    input logic [          7:0] occ         [NumQueues],
    input logic [          6:0] pca         [NumQueues],
    input logic [NumQueues-1:0] path_valid,
    input logic [NumQueues-1:0] path_ise,
    input logic [NumQueues-1:0] path_counted,
    input logic [          7:0] shared_used,
    input logic                 detach,
    input logic [QueueBits-1:0] pev_queue,

    // First beat and its outcome
    output logic                              head_valid,
    output logic                              head_poison,
    output hu_pkg::pkt_desc_t                 head_desc,
    output hu_pkg::beatcnt_t                  head_beats,
    output logic              [QueueBits-1:0] sop_queue,
    output logic                              admit,
    output logic              [NumQueues-1:0] admit_select,
    output logic                              admit_shared,
    output logic                              drop_overflow,
    output logic                              drop_counted,
    output logic                              drop_nopath,
    output logic                              pkt_open,

    // Store write port
    output logic                   store_wr_en,
    output logic [   CellBits-1:0] store_wr_cell,
    output logic [WordIdxBits-1:0] store_wr_word,
    output logic [   WordBits-1:0] store_wr_data,

    // Packet end, for the cell state
    output logic                end_valid,
    output logic [CellBits-1:0] end_cell,
    output logic [         3:0] end_beats,
    output logic                end_poison,
    output logic                end_poison_in,

    // Cell being written
    output logic                 wr_active,
    output logic [ CellBits-1:0] wr_cell,
    output logic [WordIdxBits:0] wr_words
);

  import hu_pkg::*;

  localparam int unsigned DescBits = $bits(pkt_desc_t);
  localparam int unsigned InBits = 3 + DescBits + BeatBits;

  typedef logic [CellBits-1:0] cell_t;
  typedef logic [QueueBits-1:0] queue_t;
  typedef logic [7:0] occ_t;

  // Input
  logic                     in_ready;
  logic                     head_pop;
  logic     [   InBits-1:0] head_word;
  logic                     head_sop;
  logic                     head_eop;
  beat_t                    head_data;

  // Classification and the packet being written
  logic     [NumQueues-1:0] path_ok;
  logic     [NumQueues-1:0] sop_select;
  logic                     stall;
  logic                     pkt_keep;
  cell_t                    pkt_cell;
  logic     [          3:0] pkt_beat;
  beatcnt_t                 pkt_limit;
  logic                     beat_keep;
  logic     [          3:0] beat_index;
  beatcnt_t                 beat_limit;
  logic                     beat_over;

  // Write stage
  logic                     wst_valid;
  logic                     wst_write;
  logic                     wst_flush;
  logic                     wst_eop;
  logic                     wst_poison;
  logic                     wst_poison_in;
  cell_t                    wst_cell;
  logic     [          2:0] wst_beat;
  logic     [          3:0] wst_end;
  beat_t                    wst_data;
  adp_t                     wst_ev_adp;
  hopid_t                   wst_ev_out_hopid;
  hopid_t                   wst_ev_in_hopid;
  queue_t                   wr_queue;
  logic                     wr_detached;

  // Removal of the cycle before, and input FIFO entries looked up before it
  logic                     detach_late;
  queue_t                   detach_late_queue;
  logic                     head_removed;

  //--------------------------------------------------------------------------
  // Input. A lane beat is classified in the cycle it arrives, because the
  // lane ingress cannot wait; protocol and control beats pass a two-entry
  // FIFO so that ready comes from registers.

  if (IsLane) begin : g_lane_in
    assign in_ready = 1'b1;
    // Reset and clear restore every register a beat could change, so the
    // beat needs no gating by them, which would only make it later.
    assign head_valid = enq.valid;
    assign head_word = {enq.sop, enq.eop, enq.poison, enq.desc, enq.data};
    assign head_removed = 1'b0;
  end else begin : g_fifo_in
    logic   [1:0] in_count;
    logic         in_push;
    queue_t       in_queue;
    logic         in_stale;
    logic         place;
    logic   [1:0] slot_stale;
    logic   [1:0] stale_next;
    queue_t       slot_queue [2];
    queue_t       queue_next [2];

    hu_fifo #(
        .Width(InBits),
        .Depth(2)
    ) u_in_fifo (
        .clk      (clk),
        .rst      (rst),
        .flush    (clear),
        .in_valid (enq.valid && enq.ready),
        .in_ready (in_ready),
        .in_data  ({enq.sop, enq.eop, enq.poison, enq.desc, enq.data}),
        .out_valid(head_valid),
        .out_ready(head_pop),
        .out_data (head_word),
        .count    (in_count)
    );

    // A first beat carries the lookup made two cycles before it is offered,
    // so one taken up to the cycle after its queue's detach belongs to the
    // removed path. The FIFO can hold it past the detach, so each entry
    // keeps a mark, and a marked first beat is dropped as NoPath at the head.
    assign in_push = enq.valid && in_ready;
    assign in_queue = IsCtl ? queue_t'(enq.desc.out_adp) : queue_t'(enq.desc.in_hopid);
    assign in_stale = enq.sop && ((detach && (pev_queue == in_queue)) ||
        (detach_late && (detach_late_queue == in_queue)));
    // a push never meets a full FIFO, so it lands behind what stays
    assign place = (in_count != '0) && !head_pop;

    always_comb begin
      stale_next = slot_stale;
      queue_next = slot_queue;
      for (int k = 0; k < 2; k++) begin
        if (detach && (slot_queue[k] == pev_queue)) stale_next[k] = 1'b1;
      end
      if (head_pop) begin
        stale_next[0] = stale_next[1];
        queue_next[0] = queue_next[1];
      end
      if (in_push) begin
        stale_next[place] = in_stale;
        queue_next[place] = in_queue;
      end
    end

    always_ff @(posedge clk) begin
      if (rst || clear) slot_stale <= '0;
      else slot_stale <= stale_next;
    end

    always_ff @(posedge clk) begin
      slot_queue <= queue_next;
    end

    assign head_removed = slot_stale[0];
  end

  // A beat taken while clear is high is dropped with everything else
  assign enq.ready = in_ready;
  assign {head_sop, head_eop, head_poison, head_desc, head_data} = head_word;

  //--------------------------------------------------------------------------
  // Classification of a first beat

  assign sop_queue = IsCtl ? queue_t'(head_desc.out_adp) : queue_t'(head_desc.in_hopid);
  assign sop_select = NumQueues'(1) << sop_queue;

  // A lane first beat is classified two cycles after its lookup, so beats of
  // a removed queue are dropped in the detach cycle and the one after it.
  // The flush has taken every packet admitted before.
  always_ff @(posedge clk) begin
    if (rst || clear) detach_late <= 1'b0;
    else detach_late <= detach;
  end

  always_ff @(posedge clk) begin
    detach_late_queue <= pev_queue;
  end

  // A protocol store reads path_ok of the head's queue only, so the head's
  // mark applies to every queue.
  always_comb begin
    for (int q = 0; q < NumQueues; q++) begin
      path_ok[q] = path_valid[q] && !(detach && (pev_queue == queue_t'(q))) &&
          !(IsLane && detach_late && (detach_late_queue == queue_t'(q))) &&
          !(!IsLane && head_removed);
    end
  end

  if (IsLane) begin : g_lane_class
    logic nfc_room;
    logic pool_room;
    logic [NumQueues-1:0] take;
    logic [NumQueues-1:0] take_shared;
    logic [NumQueues-1:0] refused;

    // Every queue's outcome is formed from registers before the HopID of the
    // beat arrives, which is late in the cycle, so only a bit select and the
    // one-hot AND follow it. The free cells above the reserve come from
    // flags that the buffer registers.
    assign nfc_room  = (32'(occ[0]) < NfcCells) && free_any;
    assign pool_room = (32'(shared_used) < PoolCells) && reserve_ok;

    always_comb begin
      for (int q = 0; q < NumQueues; q++) begin
        logic ded_room;
        ded_room = (occ[q] < occ_t'(pca[q])) && reserve_ok;
        if (q == 0) begin
          take[q] = path_ok[q] && nfc_room;
          take_shared[q] = 1'b0;
        end else begin
          take[q] = path_ok[q] && (ded_room || (path_ise[q] && pool_room));
          take_shared[q] = path_ok[q] && !ded_room && path_ise[q] && pool_room;
        end
        refused[q] = path_ok[q] && !take[q];
      end
    end

    always_comb begin
      admit = 1'b0;
      admit_shared = 1'b0;
      drop_nopath = 1'b0;
      // take and take_shared hold only where the path is valid, so the
      // admission does not wait for the path check
      if (head_valid && head_sop) begin
        drop_nopath = !path_ok[sop_queue];
        {admit, admit_shared} = {take[sop_queue], take_shared[sop_queue]};
      end
    end

    assign admit_select = (head_valid && head_sop) ? (take & sop_select) : '0;
    assign drop_overflow = head_valid && head_sop && refused[sop_queue];
    // The counted overflow is picked whole by the HopID, so the counter sets
    // see it no later than the drop itself
    assign drop_counted = head_valid && head_sop && |(sop_select & refused & path_counted);
    assign stall = 1'b0;
  end else if (IsCtl) begin : g_ctl_class
    logic unused_path;

    assign unused_path = (^path_ok) ^ (^path_ise) ^ (^shared_used) ^ (^occ[0]) ^ (^pca[0]) ^
        reserve_ok ^ (^path_counted);
    assign admit = head_valid && head_sop && free_any;
    assign admit_select = admit ? sop_select : '0;
    assign admit_shared = 1'b0;
    assign drop_nopath = 1'b0;
    assign drop_overflow = 1'b0;
    assign drop_counted = 1'b0;
    assign stall = head_valid && head_sop && !admit;
  end else begin : g_proto_class
    logic room;
    logic unused_ise;

    assign unused_ise = (^path_ise) ^ (^shared_used) ^ reserve_ok ^ (^path_counted);

    assign room = free_any && ((sop_queue == '0) || (occ[sop_queue] < occ_t'(pca[sop_queue])));
    assign admit = head_valid && head_sop && path_ok[sop_queue] && room;
    assign admit_select = admit ? sop_select : '0;
    assign admit_shared = 1'b0;
    assign drop_nopath = head_valid && head_sop && !path_ok[sop_queue];
    assign drop_overflow = 1'b0;
    assign drop_counted = 1'b0;
    assign stall = head_valid && head_sop && path_ok[sop_queue] && !room;
  end

  assign head_pop = head_valid && !stall;

  // Beat bookkeeping in internal beats of either form; beats past the
  // Length are dropped and poison the packet
  assign head_beats = pkt_beats(head_desc.len, head_desc.head_valid);
  assign beat_index = head_sop ? 4'd0 : pkt_beat;
  assign beat_limit = head_sop ? head_beats : pkt_limit;
  assign beat_keep = head_valid && !stall && (head_sop ? admit : (pkt_open && pkt_keep)) &&
      (beat_index < 4'(beat_limit));
  assign beat_over = head_eop && (beat_index >= 4'(beat_limit));

  always_ff @(posedge clk) begin
    if (rst || clear) begin
      pkt_open <= 1'b0;
      pkt_keep <= 1'b0;
      pkt_beat <= '0;
    end else if (head_pop) begin
      if (head_sop) begin
        pkt_open <= !head_eop;
        pkt_keep <= admit;
        pkt_beat <= 4'd1;
      end else begin
        if (head_eop) pkt_open <= 1'b0;
        if (pkt_beat != 4'd15) pkt_beat <= pkt_beat + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (head_pop && head_sop) begin
      pkt_cell  <= free_head;
      pkt_limit <= head_beats;
    end
  end

  //--------------------------------------------------------------------------
  // Write stage: lane words pair two beats, the first held in wst_low

  always_ff @(posedge clk) begin
    if (rst || clear) begin
      wst_valid <= 1'b0;
      wst_write <= 1'b0;
      wst_eop   <= 1'b0;
    end else begin
      wst_valid <= head_pop && (head_sop ? admit : (pkt_open && pkt_keep));
      wst_write <= beat_keep;
      wst_eop   <= head_pop && head_eop && (head_sop ? admit : (pkt_open && pkt_keep));
    end
  end

  always_ff @(posedge clk) begin
    if (head_pop) begin
      wst_cell <= head_sop ? free_head : pkt_cell;
      wst_beat <= beat_index[2:0];
      wst_flush <= (WordBeats == 1) || beat_index[0] || head_eop ||
          (beat_index == 4'(beat_limit) - 4'd1);
      wst_data <= head_data;
      wst_poison <= (head_eop && head_poison) || beat_over ||
          (head_eop && (beat_index + 4'd1 < 4'(beat_limit)));
      wst_poison_in <= head_eop && head_poison;
      wst_end <= (beat_index >= 4'(beat_limit)) ? 4'(beat_limit) : beat_index + 4'd1;
      wst_ev_adp <= head_sop ? head_desc.out_adp : wst_ev_adp;
      wst_ev_out_hopid <= head_sop ? head_desc.out_hopid : wst_ev_out_hopid;
      wst_ev_in_hopid <= head_sop ? head_desc.in_hopid : wst_ev_in_hopid;
    end
  end

  if (WordBeats == 2) begin : g_pair
    beat_t wst_low;

    always_ff @(posedge clk) begin
      if (wst_write && !wst_beat[0]) wst_low <= wst_data;
    end

    assign store_wr_data = wst_beat[0] ? {wst_data, wst_low} : {{BeatBits{1'b0}}, wst_data};
    assign store_wr_word = wst_beat[2:1];
  end else begin : g_single
    assign store_wr_data = wst_data;
    assign store_wr_word = wst_beat;
  end

  assign store_wr_en = wst_write && wst_flush;
  assign store_wr_cell = wst_cell;

  assign end_valid = wst_valid && wst_eop;
  assign end_cell = wst_cell;
  assign end_beats = wst_end;
  assign end_poison = wst_poison;
  assign end_poison_in = wst_poison_in;

  // Write progress; a new admission takes over from a finishing packet
  always_ff @(posedge clk) begin
    if (rst || clear) begin
      wr_active <= 1'b0;
      wr_detached <= 1'b0;
      wr_words <= '0;
    end else if (admit) begin
      wr_active <= 1'b1;
      wr_detached <= 1'b0;
      wr_words <= '0;
    end else begin
      if (wst_write && wst_flush) wr_words <= (WordIdxBits + 1)'(store_wr_word) + 1'b1;
      if (wst_valid && wst_eop) wr_active <= 1'b0;
      if (detach && (pev_queue == wr_queue)) wr_detached <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (admit) begin
      wr_cell  <= free_head;
      wr_queue <= sop_queue;
    end
  end

  //--------------------------------------------------------------------------
  // Enqueue events: a lane packet at its admission, others once complete

  always_ff @(posedge clk) begin
    if (rst || clear) begin
      enqev.valid <= 1'b0;
    end else if (IsLane) begin
      enqev.valid <= admit;
    end else begin
      enqev.valid <= wst_valid && wst_eop && !wr_detached && !(detach && (pev_queue == wr_queue));
    end
  end

  hopid_t ev_in_hopid_next;

  assign ev_in_hopid_next = IsLane ? head_desc.in_hopid : wst_ev_in_hopid;

  always_ff @(posedge clk) begin
    if (IsLane) begin
      enqev.out_adp   <= head_desc.out_adp;
      enqev.out_hopid <= head_desc.out_hopid;
    end else begin
      enqev.out_adp   <= wst_ev_adp;
      enqev.out_hopid <= wst_ev_out_hopid;
    end
    enqev.in_hopid <= ev_in_hopid_next;
  end

  // Each scheduler compares the input HopID with all 128 of its flows, too
  // many loads for one register before layout, so every scheduler reads
  // copies of its own, one per group of 16 flows. The keep attribute stops
  // synthesis from merging these equal registers. The control egress and
  // the control unit's events need none.
  for (genvar e = 0; e < hu_build_pkg::MaxXbarPorts; e++) begin : g_ev_copy
    for (genvar c = 0; c < HopIdCopies; c++) begin : g_part
      if (IsCtl || (e == CtlXp) || (e >= NumXp)) begin : g_none
        assign enqev.in_hopid_copy[e][c] = '0;
      end else begin : g_reg
        (* keep *) hopid_t copy;

        always_ff @(posedge clk) copy <= ev_in_hopid_next;

        assign enqev.in_hopid_copy[e][c] = copy;
      end
    end
  end

endmodule
