// Assertions of the packet buffer
module hu_buf_chk #(
    parameter int unsigned Cells = 128,
    parameter int unsigned NumQueues = 128,
    parameter int unsigned NfcCells = 4,
    parameter int unsigned PoolCells = 32,
    parameter bit IsLane = 1'b1,
    parameter bit IsCtl = 1'b0,
    parameter int unsigned WordIdxBits = 2,
    parameter int unsigned CellBits = $clog2(Cells),
    parameter int unsigned CountBits = $clog2(Cells + 1),
    parameter int unsigned QueueBits = $clog2(NumQueues),
    parameter int unsigned WordBeats = IsLane ? 2 : 1,
    parameter int unsigned WordBits = WordBeats * hu_pkg::BeatBits
) (
    input logic clk,
    input logic rst,
    input logic clear,

    input logic enq_valid,
    input logic enq_ready,
    input logic head_valid,
    input logic head_sop,
    input logic pkt_open,

    input logic                                     req_valid,
    input logic                                     req_ready,
    input logic                                     resp_valid,
    input logic                                     rd_valid,
    input logic                                     rd_ready,
    input logic                                     rd_sop,
    input logic                                     rd_eop,
    input logic                                     rd_poison,
    input logic              [hu_pkg::BeatBits-1:0] rd_data,
    input hu_pkg::pkt_desc_t                        rd_desc,
    input logic                                     resp_grant,
    input logic                                     resp_head,
    input hu_pkg::pkt_desc_t                        head_desc,
    input logic                                     decide_ok,
    input logic                                     decide_grant,
    input logic              [        CellBits-1:0] decide_cell,
    input logic              [           Cells-1:0] decide_cell_select,
    input logic                                     decide_dead,
    input logic              [           Cells-1:0] cell_dead,

    input logic                 word_arrive,
    input logic [ WordBits-1:0] word_data,
    input logic [WordBeats-1:0] word_beat_valid,
    input logic [WordBeats-1:0] word_beat_zero,
    input logic                 word_sop,
    input logic                 word_eop,
    input logic                 read_last,

    input logic                   store_rd_en,
    input logic [   CellBits-1:0] store_rd_cell,
    input logic [WordIdxBits-1:0] store_rd_word,
    input logic [      Cells-1:0] cell_done,
    input logic                   wr_active,
    input logic [   CellBits-1:0] wr_cell,
    input logic [  WordIdxBits:0] wr_words,

    input logic [CountBits-1:0] free_count,
    input logic                 free_any,
    input logic [CountBits-1:0] reserve_sum,
    input logic                 reserve_ok,
    input logic [          7:0] occ        [NumQueues],
    input logic [          6:0] pca        [NumQueues],
    input logic [          7:0] shared_used,

    input logic                 admit,
    input logic                 drop_overflow,
    input logic [ CellBits-1:0] free_head,
    input logic [QueueBits-1:0] sop_queue,

    input logic                 path_event,
    input hu_pkg::hopid_t       path_event_hopid,
    input logic           [6:0] path_event_credits,

    input logic                 dfree_valid,
    input logic [ CellBits-1:0] dfree_cell,
    input logic                 wfree_valid,
    input logic [ CellBits-1:0] wfree_cell,
    input logic                 pop,
    input logic [ CellBits-1:0] pop_cell,
    input logic [QueueBits-1:0] pop_queue,
    input logic                 detach,
    input logic [QueueBits-1:0] pev_queue,

    input logic                store_wr_en,
    input logic [CellBits-1:0] store_wr_cell,
    input logic                walk_step,
    input logic [CellBits-1:0] walk_head,

    input logic word_push,
    input logic word_ready,
    input logic grant_push,
    input logic grant_ready,

    input logic                 empty,
    input logic [CountBits-1:0] walk_count,
    input logic                 dq_valid,
    input logic                 dq_kept,
    input logic                 grant_valid,
    input logic                 grant_select,
    input logic                 rd_busy,
    input logic                 read_fresh,
    input logic                 decide_fresh,

    input logic                              rec_valid,
    input hu_own_pkg::crec_t                 rec,
    input logic              [          6:0] grant        [NumQueues],
    input logic              [          6:0] bound        [NumQueues],
    input logic              [NumQueues-1:0] bound_hold,
    input logic              [NumQueues-1:0] path_valid,
    input logic              [         13:0] commit,
    input logic              [          6:0] room,
    input logic                              event_applied
);

  // Sums over the queues
  int unsigned occ_sum;
  int unsigned shared_sum;
  logic        alloc_over;

  always_comb begin
    occ_sum = 0;
    shared_sum = 0;
    alloc_over = 1'b0;
    for (int q = 0; q < NumQueues; q++) begin
      occ_sum += 32'(occ[q]);
      if ((q != 0) && (occ[q] > 8'(pca[q]))) begin
        shared_sum += 32'(occ[q]) - 32'(pca[q]);
        alloc_over = 1'b1;
      end
    end
  end

  logic [hu_pkg::BeatBits+2:0] rd_bundle;

  assign rd_bundle = {rd_data, rd_sop, rd_eop, rd_poison};

  // Outstanding dequeue requests
  int outstanding;

  // Granted packets whose answer is out and whose first beat is not taken
  int answered_unsent;

  always_ff @(posedge clk) begin
    if (rst || clear) answered_unsent <= 0;
    else
      answered_unsent <= answered_unsent + int'(resp_valid && resp_grant) -
          int'(rd_valid && rd_ready && rd_sop);
  end

  always_ff @(posedge clk) begin
    if (rst || clear) outstanding <= 0;
    else outstanding <= outstanding + ((req_valid && req_ready) ? 1 : 0) - (resp_valid ? 1 : 0);
  end

  // A disable condition reads current values, and clear has already fallen
  // at the edge that closes its cycle, so a registered copy masks the clear
  // cycle itself, whose beats are dropped. A reset is not masked that way,
  // so the properties that look ahead carry the sampled reset in their
  // antecedent.
  logic clear_q;

  always_ff @(posedge clk) begin
    if (rst) clear_q <= 1'b0;
    else clear_q <= clear;
  end

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (rst || clear || clear_q);

  // Handshakes
  // The readies are not gated by the reset, so the senders must hold off.
  // Their valids leave registers, which the first edge of reset clears.
  a_valid_in_reset :
  assert property (@(posedge clk) disable iff (1'b0) rst && $past(
      rst
  ) |-> !enq_valid && !req_valid);
  a_rd_hold :
  assert property (!rst && rd_valid && !rd_ready |=> rd_valid && $stable(rd_bundle));
  a_one_response :
  assert property (resp_valid |-> outstanding > 0);
  a_one_request :
  assert property (outstanding <= 1);
  // the crossbar readies its stream from the answer, so no beat leads it
  a_answer_before_beat :
  assert property (rd_valid && rd_sop |-> answered_unsent > 0);
  a_sop_after_eop :
  assert property (head_valid && head_sop |-> !pkt_open);

  // Path Credits Allocated as last written, taking effect in the cycle after
  // the buffer registers the event
  logic                 written_event;
  logic [QueueBits-1:0] written_queue;
  logic [          6:0] written_credits;
  logic [          6:0] written         [NumQueues];

  always_ff @(posedge clk) begin
    if (rst || clear) begin
      written_event <= 1'b0;
      for (int q = 0; q < NumQueues; q++) written[q] <= '0;
    end else begin
      written_event <= IsLane && path_event && (path_event_hopid != '0);
      if (written_event) written[written_queue] <= written_credits;
    end
    written_queue   <= QueueBits'(path_event_hopid);
    written_credits <= path_event_credits;
  end

  if (IsLane) begin : g_lane
    // A packet within the written allocation is never dropped for room while
    // cells beyond the HopID 0 reserve are free, also before an old queue's
    // last cell is freed
    a_written_alloc_kept :
    assert property (!(drop_overflow && (sop_queue != '0) &&
        (occ[sop_queue] < 8'(written[sop_queue])) &&
        ((32'(free_count) + 32'(occ[0])) > NfcCells)));
    a_lane_never_waits :
    assert property (enq_valid |-> enq_ready);
    a_shared_sum :
    assert property (32'(shared_used) == shared_sum);
    a_over_is_shared :
    assert property (alloc_over |-> shared_used != '0);
    a_nfc_cap :
    assert property (32'(occ[0]) <= NfcCells);
    // The reserve is kept as a count of its own
    a_reserve_sum :
    assert property (32'(reserve_sum) == 32'(free_count) + 32'(occ[0]) &&
        reserve_ok == (32'(reserve_sum) > NfcCells));

    // Committed cells: the larger of grant and bound summed over HopIDs 1 to
    // 127, a cycle after the registers hold them, never above the dedicated
    // cells, with the room beside it
    localparam int unsigned DedCells = Cells - NfcCells - PoolCells;
    int unsigned kept_sum;
    int unsigned kept_sum_q;

    always_comb begin
      kept_sum = 0;
      for (int q = 1; q < NumQueues; q++) begin
        kept_sum += (grant[q] > bound[q]) ? 32'(grant[q]) : 32'(bound[q]);
      end
    end

    always_ff @(posedge clk) begin
      if (rst || clear) kept_sum_q <= 0;
      else kept_sum_q <= kept_sum;
    end

    a_commit_sum :
    assert property (32'(commit) == kept_sum_q);
    a_commit_within :
    assert property (32'(commit) <= DedCells);
    a_room_follows :
    assert property (32'(room) == ((32'(commit) >= DedCells) ? 0 : DedCells - 32'(commit)));
    // A path event lifts the bound only up to the grant, so the larger of the
    // two stays as it was unless a record of the same HopID is applied with it
    logic                 record_applied;
    logic [QueueBits-1:0] record_queue;
    logic                 event_alone_q;
    logic [QueueBits-1:0] event_queue_q;
    logic [          6:0] event_kept_q;

    always_ff @(posedge clk) begin
      if (rst || clear) record_applied <= 1'b0;
      else record_applied <= rec_valid && (rec.hopid != '0);
      record_queue <= QueueBits'(rec.hopid);
    end

    always_ff @(posedge clk) begin
      if (rst || clear) event_alone_q <= 1'b0;
      else event_alone_q <= event_applied && !(record_applied && (record_queue == pev_queue));
      event_queue_q <= pev_queue;
      event_kept_q  <= (grant[pev_queue] > bound[pev_queue]) ? grant[pev_queue] : bound[pev_queue];
    end

    a_event_keeps_commit :
    assert property (event_alone_q |-> event_kept_q ==
        ((grant[event_queue_q] > bound[event_queue_q]) ? grant[event_queue_q] :
                                                         bound[event_queue_q]));

    // A RELEASE never raises the bound or the larger of grant and bound, and
    // leaves the grant as it is. On a valid path it also keeps the hold, and
    // a held bound does not move. An event of the same HopID applied with it
    // is left out, because it may raise the bound to the grant.
    logic                 release_applied;
    logic                 release_alone_q;
    logic [QueueBits-1:0] release_queue_q;
    logic [          6:0] release_bound_q;
    logic [          6:0] release_grant_q;
    logic                 release_hold_q;
    logic                 release_valid_q;
    logic [          6:0] release_kept_q;
    logic [          6:0] release_kept;

    function automatic logic [6:0] larger(input logic [6:0] a, input logic [6:0] b);
      return (a > b) ? a : b;
    endfunction

    always_ff @(posedge clk) begin
      if (rst || clear) release_applied <= 1'b0;
      else release_applied <= rec_valid && (rec.hopid != '0) && (rec.op == hu_own_pkg::CrecRelease);
    end

    always_ff @(posedge clk) begin
      if (rst || clear) release_alone_q <= 1'b0;
      else release_alone_q <= release_applied && !(event_applied && (pev_queue == record_queue));
      release_queue_q <= record_queue;
      release_bound_q <= bound[record_queue];
      release_grant_q <= grant[record_queue];
      release_hold_q  <= bound_hold[record_queue];
      release_valid_q <= path_valid[record_queue];
      release_kept_q  <= larger(grant[record_queue], bound[record_queue]);
    end

    assign release_kept = larger(grant[release_queue_q], bound[release_queue_q]);

    a_release_lowers :
    assert property (release_alone_q |->
        (bound[release_queue_q] <= release_bound_q) && (release_kept <= release_kept_q));
    a_release_keeps_grant :
    assert property (release_alone_q |-> grant[release_queue_q] == release_grant_q);
    a_release_keeps_hold :
    assert property (release_alone_q && release_valid_q |->
        bound_hold[release_queue_q] == release_hold_q);
    a_release_held :
    assert property (release_alone_q && release_valid_q && release_hold_q |->
        bound[release_queue_q] == release_bound_q);
    a_grant_fits :
    assert property (rec_valid && (rec.hopid != '0) &&
        (rec.op inside {hu_own_pkg::CrecSet, hu_own_pkg::CrecSync}) |-> rec.count[7] == 1'b0);
  end else begin : g_wait
    a_enq_hold :
    assert property (!rst && enq_valid && !enq_ready |=> enq_valid);
    a_within_alloc :
    assert property (IsCtl || !alloc_over);
  end

  // FIFOs
  a_word_fifo_room :
  assert property (word_push |-> word_ready);
  a_grant_fifo_room :
  assert property (grant_push |-> grant_ready);
  a_grant_select_copy :
  assert property (grant_select == grant_valid);
  a_free_not_empty :
  assert property (admit |-> free_count != '0);
  a_free_any :
  assert property (free_any == (free_count != '0));

  // Reads stay behind the writer and the delivered end
  a_read_written :
  assert property (store_rd_en |-> cell_done[store_rd_cell] ||
      (wr_active && (wr_cell == store_rd_cell) && ({1'b0, store_rd_word} < wr_words)));

  // The reader and the dequeue decision read cell state without the
  // admission's write that is still pending, which is safe only because they
  // never meet a cell admitted in the cycle before
  a_read_not_fresh :
  assert property (!read_fresh);
  a_decide_not_fresh :
  assert property (!decide_fresh);

  // The walker leaves a cell alone while it is written
  a_walk_behind_writer :
  assert property (walk_step |-> !(wr_active && (wr_cell == walk_head)));

  // Empty flag
  a_empty_after_reset :
  assert property (@(posedge clk) disable iff (1'b0) rst |=> empty);
  a_empty_state :
  assert property (empty |-> (32'(free_count) == Cells) && (walk_count == '0) && !wr_active &&
      !pkt_open && !dq_valid && !grant_valid && !rd_busy && !rd_valid);

  // A request that saw its head finds it again at the decision
  a_request_head_kept :
  assert property (dq_kept);

  // Cells and credits
  a_cells_conserved :
  assert property (32'(free_count) + occ_sum == Cells);
  a_shared_cap :
  assert property (32'(shared_used) <= PoolCells);

  // Free map and per-queue order, against shadow copies
  logic [Cells-1:0] free_map;
  logic [Cells-1:0] walk_map;
  int               queue_cells[NumQueues][$];

  always_ff @(posedge clk) begin
    if (rst || clear) begin
      free_map <= '1;
      walk_map <= '0;
      for (int q = 0; q < NumQueues; q++) queue_cells[q].delete();
    end else begin
      if (store_wr_en) begin
        a_write_held_cell :
        assert (!free_map[store_wr_cell])
        else $error("write to free cell %0d", store_wr_cell);
      end
      if (admit) begin
        a_alloc_free :
        assert (free_map[free_head])
        else $error("cell %0d allocated while in use", free_head);
        free_map[free_head] <= 1'b0;
        queue_cells[sop_queue].push_back(int'(free_head));
      end
      if (dfree_valid) begin
        a_deq_free_once :
        assert (!free_map[dfree_cell])
        else $error("cell %0d freed twice", dfree_cell);
        free_map[dfree_cell] <= 1'b1;
      end
      if (wfree_valid) begin
        a_walk_free_once :
        assert (!free_map[wfree_cell] && walk_map[wfree_cell])
        else $error("walker freed cell %0d that was not detached", wfree_cell);
        free_map[wfree_cell] <= 1'b1;
        walk_map[wfree_cell] <= 1'b0;
      end
      if (pop) begin
        a_queue_order :
        assert (queue_cells[pop_queue].size() != 0 && queue_cells[pop_queue][0] == int'(pop_cell))
        else $error("queue %0d dequeued cell %0d out of order", pop_queue, pop_cell);
        if (queue_cells[pop_queue].size() != 0) void'(queue_cells[pop_queue].pop_front());
      end
      if (detach) begin
        for (int i = 0; i < queue_cells[pev_queue].size(); i++) begin
          walk_map[queue_cells[pev_queue][i]] <= 1'b1;
        end
        queue_cells[pev_queue].delete();
      end
    end
  end

  // The head cell's one-hot copy and the dead flag read through it, wherever
  // the request found a head
  a_cell_select :
  assert property (decide_ok |-> (decide_cell_select == (Cells'(1) << decide_cell)) &&
      (decide_dead == cell_dead[decide_cell]));

  // Store reads run word by word through a packet, and a packet starts only
  // after the last word of the one before
  logic                   issue_open;
  logic [   CellBits-1:0] issue_cell;
  logic [WordIdxBits-1:0] issue_word;

  always_ff @(posedge clk) begin
    if (rst || clear) begin
      issue_open <= 1'b0;
    end else if (store_rd_en) begin
      issue_open <= !read_last;
      issue_cell <= store_rd_cell;
      issue_word <= store_rd_word;
    end
  end

  a_issue_order :
  assert property (store_rd_en |-> (issue_open ?
      ((store_rd_cell == issue_cell) && (store_rd_word == issue_word + 1'b1)) :
      (store_rd_word == '0)));

  // Every word read from the store leaves on rd once, beat by beat and in
  // order, whether it waited in the read queue or went straight to the
  // output register. Each packet leaves with the descriptor and head DW it
  // was admitted with, and its grant carries the form of that descriptor.
  // The descriptor is taken when the first word is read, because the cell
  // is freed at its last word and can be admitted again before the packet's
  // first beat leaves. A grant reads its cell one cycle after the decision,
  // while the cell still waits for its read.
  typedef struct {
    logic [hu_pkg::BeatBits-1:0] data;
    logic                        sop;
    logic                        eop;
  } beat_entry_t;

  beat_entry_t                      beats_due      [    $];
  hu_pkg::pkt_desc_t                descs_due      [    $];
  hu_pkg::pkt_desc_t                admitted       [Cells];
  logic                             decided_q;
  logic              [CellBits-1:0] decided_cell_q;

  always_ff @(posedge clk) begin
    if (rst || clear) begin
      beats_due.delete();
      descs_due.delete();
      decided_q <= 1'b0;
    end else begin
      if (admit) admitted[free_head] <= head_desc;
      if (store_rd_en && store_rd_word == '0) descs_due.push_back(admitted[store_rd_cell]);
      decided_q <= decide_grant;
      decided_cell_q <= decide_cell;
      if (resp_valid && resp_grant) begin
        a_grant_form :
        assert (decided_q && resp_head == admitted[decided_cell_q].head_valid)
        else $error("grant of cell %0d carries form %0b", decided_cell_q, resp_head);
      end
      if (rd_valid && rd_ready) begin
        a_beat_due :
        assert (beats_due.size() != 0 && rd_data == beats_due[0].data &&
                rd_sop == beats_due[0].sop && rd_eop == beats_due[0].eop)
        else $error("read beat lost, duplicated or out of order");
        if (beats_due.size() != 0) void'(beats_due.pop_front());
        if (rd_sop) begin
          a_head_kept :
          assert (descs_due.size() != 0 && rd_desc == descs_due[0])
          else $error("descriptor or head DW of the packet read differs from its admission");
          if (descs_due.size() != 0) void'(descs_due.pop_front());
        end
      end
      if (word_arrive) begin
        for (int j = 0; j < WordBeats; j++) begin
          if (word_beat_valid[j]) begin
            beat_entry_t entry;
            entry.data = word_beat_zero[j] ? '0 : word_data[j*hu_pkg::BeatBits+:hu_pkg::BeatBits];
            entry.sop  = word_sop && (j == 0);
            entry.eop  = word_eop && ((j == WordBeats - 1) || !word_beat_valid[(j+1)%WordBeats]);
            beats_due.push_back(entry);
          end
        end
      end
    end
  end

endmodule
