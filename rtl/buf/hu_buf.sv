// Packet buffer of one adapter. Arriving packets are classified, take a cell
// from the free list and are linked into the queue of their input HopID (the
// control store queues by destination adapter). Lane packets are visible as
// soon as their cell is allocated; other packets once they are complete. The
// crossbar dequeues by request, and a removed path's queue is detached at once
// and freed in the background by the walker.
module hu_buf #(
    parameter hu_build_pkg::build_e Build = hu_build_pkg::BuildHost,
    parameter int unsigned Adp = 1
) (
    input  logic             clk,
    input  logic             rst,
    input  logic             clear,
           hu_enq_if.dst     enq,
           hu_enqev_if.src   enqev,
           hu_deq_if.buffer  deq,
           hu_pkt_if.src     rd,
           hu_pathev_if.dst  pathev,
           hu_cret_if.buffer cret,
           hu_cnt_if.src     cnt,
    output logic             empty
);

  import hu_pkg::*;
  import hu_own_pkg::*;
  import hu_build_pkg::*;

  localparam adp_role_e Role = adp_role(Build, Adp);
  localparam bit IsLane = (Role == RoleLane0);
  localparam bit IsCtl = (Role == RoleControl);
  localparam int unsigned Cells = buf_cells(Build, Adp);
  localparam int unsigned NfcCells = nfc_cells(Build, Adp);
  localparam int unsigned PoolCells = shared_cells(Build, Adp);
  localparam int unsigned CellBits = $clog2(Cells);
  localparam int unsigned CountBits = $clog2(Cells + 1);
  localparam int unsigned NumQueues = IsCtl ? NumAdp : NumHopIds;
  localparam int unsigned QueueBits = $clog2(NumQueues);
  localparam int unsigned WordBeats = IsLane ? 2 : 1;
  localparam int unsigned WordBits = WordBeats * BeatBits;
  localparam int unsigned WordsPerCell = MaxIntBeats / WordBeats;
  localparam int unsigned WordIdxBits = $clog2(WordsPerCell);

  typedef logic [CellBits-1:0] cell_t;
  typedef logic [QueueBits-1:0] queue_t;
  typedef logic [7:0] occ_t;

  // Descriptor as a cell keeps it, with the internal beats that the reader
  // needs so it does not work them out on its direct path
  typedef struct packed {
    beatcnt_t  beats;
    pkt_desc_t desc;
  } cell_desc_t;

  localparam int unsigned CellDescBits = $bits(cell_desc_t);
  localparam int unsigned DescMacroBits = 64;
  localparam int unsigned DescRamBits = IsLane ?
      (CellDescBits + DescMacroBits - 1) / DescMacroBits * DescMacroBits : CellDescBits;
  localparam int unsigned GrantBits = CellBits + QueueBits + CellDescBits;

  if (Cells == 0) begin : g_no_buffer
    $fatal(1, "hu_buf: adapter %0d has no packet buffer", Adp);
  end

  logic                          clear_q;

  // Write side
  logic                          head_valid;
  logic                          head_poison;
  pkt_desc_t                     head_desc;
  beatcnt_t                      head_beats;
  queue_t                        sop_queue;
  logic                          admit;
  logic        [  NumQueues-1:0] admit_select;
  logic                          admit_shared;
  logic                          drop_overflow;
  logic                          drop_counted;
  logic                          drop_nopath;
  logic                          pkt_open;
  logic                          store_wr_en;
  cell_t                         store_wr_cell;
  logic        [WordIdxBits-1:0] store_wr_word;
  logic        [   WordBits-1:0] store_wr_data;
  logic        [            1:0] wr_bank_busy;
  logic                          end_valid;
  cell_t                         end_cell;
  logic        [            3:0] end_beats;
  logic                          end_poison;
  logic                          end_poison_in;
  logic                          wr_active;
  cell_t                         wr_cell;
  logic        [  WordIdxBits:0] wr_words;

  // Free list
  cell_t                         free_head;
  logic        [  CountBits-1:0] free_count;
  logic                          free_any;
  logic                          reserve_ok;

  // Per cell
  logic        [      Cells-1:0] cell_done;
  logic        [      Cells-1:0] cell_poison;
  logic        [      Cells-1:0] cell_poison_in;
  logic        [            3:0] cell_end       [    Cells];

  // Per queue
  logic        [  CountBits-1:0] queue_count    [NumQueues];
  cell_t                         queue_head     [NumQueues];
  occ_t                          occ            [NumQueues];
  logic        [  NumQueues-1:0] path_valid;
  logic        [  NumQueues-1:0] path_ise;
  logic        [  NumQueues-1:0] path_set_on;
  logic        [            2:0] path_set       [NumQueues];
  logic        [            6:0] pca_cfg        [NumQueues];
  logic        [            6:0] pca_limit      [NumQueues];
  logic        [            6:0] pca            [NumQueues];
  logic        [            6:0] pca_class      [NumQueues];
  logic        [  NumQueues-1:0] pca_step;
  logic        [            6:0] bound          [NumQueues];
  logic        [  NumQueues-1:0] bound_hold;
  logic        [            6:0] grant          [NumQueues];
  logic        [           13:0] commit;
  logic        [            6:0] room;
  occ_t                          shared_used;

  // Path events
  logic                          pev_valid;
  queue_t                        pev_queue;
  path_entry_t                   pev_new;
  logic                          pev_removal;
  logic                          detach;
  logic                          flush_busy;

  // Walker
  logic        [  CountBits-1:0] walk_count;
  logic                          walk_step;
  logic                          wfree_valid;
  cell_t                         wfree_cell;
  queue_t                        wfree_queue;

  // Counter backlogs
  logic                          nopath_full;
  logic        [    CntSets-1:0] owed_full;
  logic                          discard_hold;
  logic                          rd_can_free;

  // Dequeue requests
  logic                          req_take;
  queue_t                        req_queue;
  cell_t                         req_head;
  logic                          dq_valid;
  queue_t                        dq_queue;
  logic        [  NumQueues-1:0] dq_select;
  logic                          dq_bad;
  logic                          dq_seen;
  logic                          dq_stale;
  logic                          dq_dead;
  logic                          dq_poison_in;
  cell_t                         dq_cell;
  logic                          dq_ok;
  logic                          dq_grant;
  logic                          dq_discard;
  logic                          dq_direct;
  logic                          dq_done;
  cell_desc_t                    dq_entry;
  pkt_desc_t                     dq_desc;
  logic                          pop;
  logic                          direct_ready;

  // Granted packets to the reader
  logic                          gq_in_ready;
  logic                          gq_valid;
  logic                          gq_pop;
  logic        [  GrantBits-1:0] gq_out;
  cell_desc_t                    gq_entry;
  logic                          gq_push;
  logic        [  GrantBits-1:0] gq_in;
  logic                          gq_tail_valid;
  (* keep *)
  logic                          gq_select;
  logic        [  GrantBits-1:0] gq_tail;
  cell_t                         look_cell;
  cell_t                         look_new_cell;
  logic                          rd_busy;
  logic                          rd_reading;
  logic                          rd_free_valid;
  cell_t                         rd_free_cell;
  queue_t                        rd_free_queue;
  logic                          store_rd_en;
  cell_t                         store_rd_cell;
  logic        [WordIdxBits-1:0] store_rd_word;
  logic        [   WordBits-1:0] store_rd_data;

  // Dequeue frees, applied the cycle after
  logic                          dfree_valid;
  cell_t                         dfree_cell;
  queue_t                        dfree_queue;

  // The router clear fans out to every unit, so each takes its own copy
  always_ff @(posedge clk) begin
    if (rst) clear_q <= 1'b0;
    else clear_q <= clear;
  end

  //--------------------------------------------------------------------------
  // Write side

  hu_buf_wr #(
      .IsLane   (IsLane),
      .IsCtl    (IsCtl),
      .Cells    (Cells),
      .NfcCells (NfcCells),
      .PoolCells(PoolCells),
      .NumQueues(NumQueues),
      .WordBeats(WordBeats),
      .NumXp    (num_xbar_ports(Build)),
      .CtlXp    (xbar_port(Build, 0))
  ) u_wr (
      .clk          (clk),
      .rst          (rst),
      .clear        (clear_q),
      .enq          (enq),
      .enqev        (enqev),
      .free_head    (free_head),
      .free_any     (free_any),
      .reserve_ok   (reserve_ok),
      .occ          (occ),
      .pca          (pca_class),
      .path_valid   (path_valid),
      .path_ise     (path_ise),
      .path_counted (path_set_on),
      .shared_used  (shared_used),
      .detach       (detach),
      .pev_queue    (pev_queue),
      .head_valid   (head_valid),
      .head_poison  (head_poison),
      .head_desc    (head_desc),
      .head_beats   (head_beats),
      .sop_queue    (sop_queue),
      .admit        (admit),
      .admit_select (admit_select),
      .admit_shared (admit_shared),
      .drop_overflow(drop_overflow),
      .drop_counted (drop_counted),
      .drop_nopath  (drop_nopath),
      .pkt_open     (pkt_open),
      .store_wr_en  (store_wr_en),
      .store_wr_cell(store_wr_cell),
      .store_wr_word(store_wr_word),
      .store_wr_data(store_wr_data),
      .end_valid    (end_valid),
      .end_cell     (end_cell),
      .end_beats    (end_beats),
      .end_poison   (end_poison),
      .end_poison_in(end_poison_in),
      .wr_active    (wr_active),
      .wr_cell      (wr_cell),
      .wr_words     (wr_words)
  );

  hu_buf_store #(
      .Cells    (Cells),
      .WordBeats(WordBeats)
  ) u_store (
      .clk         (clk),
      .wr_en       (store_wr_en),
      .wr_cell     (store_wr_cell),
      .wr_word     (store_wr_word),
      .wr_data     (store_wr_data),
      .wr_bank_busy(wr_bank_busy),
      .rd_en       (store_rd_en),
      .rd_cell     (store_rd_cell),
      .rd_word     (store_rd_word),
      .rd_data     (store_rd_data)
  );

  //--------------------------------------------------------------------------
  // Descriptors

  // A lane store keeps its descriptors in register file macros, two of them
  // since the head DW joined the descriptor; the small stores keep flops. Both
  // read in the request cycle.
  logic [DescRamBits-1:0] desc_rdata;

  hu_ram_1r1w #(
      .Depth(Cells),
      .Width(DescRamBits)
  ) u_desc (
      .clk  (clk),
      .we   (admit),
      .waddr(free_head),
      .wdata(DescRamBits'({head_beats, head_desc})),
      .re   (req_take),
      .raddr(req_head),
      .rdata(desc_rdata)
  );

  assign dq_entry = cell_desc_t'(desc_rdata[CellDescBits-1:0]);
  assign dq_desc  = dq_entry.desc;

  if (DescRamBits > CellDescBits) begin : g_desc_pad
    logic [DescRamBits-CellDescBits-1:0] unused_desc_pad;

    assign unused_desc_pad = desc_rdata[DescRamBits-1:CellDescBits];
  end

  //--------------------------------------------------------------------------
  // Cell state. The admission's writes reach every cell, and admit is decided
  // late, so they are registered and applied in the next cycle. A request
  // can name a cell in the cycle after its admission, so it reads the state
  // with that pending write applied. The decision and the reader come a
  // cycle later still and read the registers, and the checker asserts that
  // they never meet a pending write.

  logic             admit_pending;
  logic [Cells-1:0] admit_cell;
  logic             admit_poison;
  logic [Cells-1:0] done_q;
  logic [Cells-1:0] poison_q;
  logic [Cells-1:0] poison_in_q;
  logic [Cells-1:0] end_select;
  logic [Cells-1:0] done_next;
  logic [Cells-1:0] poison_next;
  logic [Cells-1:0] poison_in_next;

  always_ff @(posedge clk) begin
    if (rst || clear_q) admit_pending <= 1'b0;
    else admit_pending <= admit;
  end

  always_ff @(posedge clk) begin
    admit_cell   <= Cells'(1) << free_head;
    admit_poison <= head_poison;
  end

  always_comb begin
    for (int c = 0; c < Cells; c++) begin
      logic fresh;
      fresh = admit_pending && admit_cell[c];
      cell_done[c] = done_q[c] && !fresh;
      cell_poison[c] = fresh ? admit_poison : poison_q[c];
      cell_poison_in[c] = fresh ? admit_poison : poison_in_q[c];
    end
  end

  assign end_select = end_valid ? (Cells'(1) << end_cell) : '0;
  assign done_next = cell_done | end_select;
  assign poison_next = cell_poison | (end_poison ? end_select : '0);
  assign poison_in_next = cell_poison_in | (end_poison_in ? end_select : '0);

  always_ff @(posedge clk) begin
    if (end_valid) cell_end[end_cell] <= end_beats;
    poison_q    <= poison_next;
    poison_in_q <= poison_in_next;
  end

  always_ff @(posedge clk) begin
    if (rst || clear_q) done_q <= '0;
    else done_q <= done_next;
  end

  //--------------------------------------------------------------------------
  // Queues and walker

  hu_buf_queue #(
      .Cells    (Cells),
      .NumQueues(NumQueues)
  ) u_queue (
      .clk         (clk),
      .rst         (rst),
      .clear       (clear_q),
      .push        (admit),
      .push_select (admit_select),
      .push_queue  (sop_queue),
      .push_cell   (free_head),
      .pop         (pop),
      .pop_queue   (dq_queue),
      .pop_select  (dq_select),
      .pop_cell    (dq_cell),
      .detach      (detach),
      .detach_queue(pev_queue),
      .wr_active   (wr_active),
      .wr_cell     (wr_cell),
      .walk_hold   (nopath_full),
      .queue_count (queue_count),
      .queue_head  (queue_head),
      .walk_count  (walk_count),
      .walk_step   (walk_step),
      .wfree_valid (wfree_valid),
      .wfree_cell  (wfree_cell),
      .wfree_queue (wfree_queue)
  );


  // Cells held per queue
  always_ff @(posedge clk) begin
    if (rst || clear_q) begin
      for (int q = 0; q < NumQueues; q++) begin
        occ[q] <= '0;
      end
    end else begin
      // The late admission only picks between two sums formed early
      for (int q = 0; q < NumQueues; q++) begin
        occ_t freed;
        freed = occ[q] - occ_t'(dfree_valid && (dfree_queue == queue_t'(q))) -
            occ_t'(wfree_valid && (wfree_queue == queue_t'(q)));
        occ[q] <= admit_select[q] ? occ_t'(freed + occ_t'(1)) : freed;
      end
    end
  end

  //--------------------------------------------------------------------------
  // Path copies. A removal (path_removed of the old and new entry) detaches
  // the queue. The shared count is kept against pca, which can lag
  // pca_limit, the larger of the written allocation pca_cfg and the bound
  // below. Classification takes the larger of pca and pca_limit, so a raise
  // applies at once and a cut once the queue is down to it.

  // The removal test is made on the event as it arrives, so the detach that
  // the admission and the walker follow starts at a register.
  always_ff @(posedge clk) begin
    if (rst || clear_q) begin
      pev_valid <= 1'b0;
    end else begin
      pev_valid <= !IsCtl && pathev.valid && (pathev.hopid != '0);
    end
  end

  always_ff @(posedge clk) begin
    pev_queue   <= queue_t'(pathev.hopid);
    pev_new     <= pathev.new_entry;
    pev_removal <= path_removed(pathev.old_entry, pathev.new_entry);
  end

  assign detach = pev_valid && pev_removal;

  always_ff @(posedge clk) begin
    if (rst || clear_q) begin
      path_valid <= '0;
      path_valid[0] <= 1'b1;
      if (IsCtl) path_valid <= '1;
      path_ise <= '0;
      path_set_on <= '0;
      for (int q = 0; q < NumQueues; q++) begin
        pca_cfg[q] <= '0;
        pca[q] <= '0;
      end
    end else begin
      if (pev_valid) begin
        path_valid[pev_queue] <= pev_new.dw1.valid;
        path_ise[pev_queue] <= pev_new.dw1.ise;
        path_set_on[pev_queue] <= pev_new.dw1.valid && pev_new.dw1.ce &&
            (32'(pev_new.dw1.counter_id) < CntSets);
        path_set[pev_queue] <= pev_new.dw1.counter_id[2:0];
        pca_cfg[pev_queue] <= pev_new.dw0.credits;
      end
      for (int q = 0; q < NumQueues; q++) begin
        logic [6:0] low;
        low = (pca_limit[q] < pca[q]) ? pca_limit[q] : pca[q];
        if ((occ[q] < occ_t'(low)) || ((occ[q] == occ_t'(low)) && !admit_select[q])) begin
          pca[q] <= pca_limit[q];
        end else if (admit_select[q] && pca_step[q]) begin
          pca[q] <= pca[q] + 7'd1;
        end
      end
    end
  end

  // pca takes pca_limit only where the queue holds no cell above either
  // value after this cycle, since shared_used would change otherwise. Until
  // a raise is taken whole, a cell admitted between the two is dedicated and
  // lifts pca by one, so the number of cells above pca stays the same.
  always_comb begin
    for (int q = 0; q < NumQueues; q++) begin
      pca_class[q] = (pca_limit[q] > pca[q]) ? pca_limit[q] : pca[q];
      pca_step[q]  = (occ[q] >= occ_t'(pca[q])) && (occ[q] < occ_t'(pca_limit[q]));
    end
  end

  // Allocation bound and committed cells of a lane store
  if (IsLane) begin : g_bound
    hu_buf_bound #(
        .NumQueues(NumQueues),
        .DedCells (Cells - NfcCells - PoolCells)
    ) u_bound (
        .clk           (clk),
        .rst           (rst),
        .clear         (clear_q),
        .rec_valid     (cret.rec_valid),
        .rec           (cret.rec),
        .event_valid   (pathev.valid),
        .event_hopid   (pathev.hopid),
        .event_old     (pathev.old_entry),
        .event_new     (pathev.new_entry),
        .pev_valid     (pev_valid),
        .pev_queue     (pev_queue),
        .pev_credits   (pev_new.dw0.credits),
        .pev_path_valid(pev_new.dw1.valid),
        .pca_cfg       (pca_cfg),
        .path_valid    (path_valid),
        .occ           (occ),
        .pca_limit     (pca_limit),
        .bound         (bound),
        .bound_hold    (bound_hold),
        .grant         (grant),
        .commit        (commit),
        .room          (room)
    );
  end else begin : g_no_bound
    logic unused_rec;

    assign unused_rec = cret.rec_valid ^ (^cret.rec);
    assign commit = '0;
    assign room = '0;

    always_comb begin
      for (int q = 0; q < NumQueues; q++) begin
        pca_limit[q] = pca_cfg[q];
        bound[q] = '0;
        grant[q] = '0;
      end
      bound_hold = '0;
    end
  end

  assign cret.room = room;

  //--------------------------------------------------------------------------
  // Dequeue. The request cycle reads the head and its descriptor; the next
  // cycle checks the queue again and grants, refuses, or discards a head that
  // is complete and poisoned. Ready is low while a decision is pending, so no
  // pop can change the head under a request being read.

  // A request taken while the registered clear is high is dropped, as the
  // crossbar drops its own in that cycle.
  assign deq.req_ready = !dq_valid;
  assign req_take = deq.req_valid && deq.req_ready;
  assign req_queue = queue_t'(deq.req_queue);
  assign req_head = queue_head[req_queue];

  always_ff @(posedge clk) begin
    if (rst || clear_q) dq_valid <= 1'b0;
    else dq_valid <= req_take || (dq_valid && !dq_done);
  end

  // The queue is also kept one-hot, because it selects among every queue's
  // count and head in the cycle of the pop.
  always_ff @(posedge clk) begin
    if (req_take) begin
      dq_queue <= req_queue;
      dq_select <= NumQueues'(1) << req_queue;
      dq_bad <= 32'(deq.req_queue) >= NumQueues;
      dq_cell <= req_head;
      // a protocol or control head that is not yet complete is refused
      dq_seen <= (queue_count[req_queue] != '0) && (IsLane || cell_done[req_head]);
    end
  end

  // The head cell is also kept one-hot, so the decision finds whether it is
  // dead (complete and poisoned) through an AND-OR of registers rather than a
  // select on dq_cell, which sat on the grant queue's count path.
  logic [Cells-1:0] dq_cell_select;

  always_ff @(posedge clk) begin
    if (req_take) dq_cell_select <= Cells'(1) << req_head;
  end

  assign dq_dead = |(dq_cell_select & done_q & poison_q);
  assign dq_poison_in = |(dq_cell_select & poison_in_q);

  // A request that waits across a detach of its queue stays refused, even
  // if a new packet reuses the head cell meanwhile
  always_ff @(posedge clk) begin
    if (req_take) begin
      dq_stale <= detach && (pev_queue == req_queue);
    end else if (detach && (pev_queue == dq_queue)) begin
      dq_stale <= 1'b1;
    end
  end

  // No pop can come while a decision is pending and a detach of the queue
  // marks the request stale, so the head that the request saw is still the
  // head here, and only a detach in this cycle needs checking. The checker
  // asserts that the head, count and path valid are unchanged.
  assign dq_ok = dq_valid && !dq_bad && dq_seen && !dq_stale && !(detach && (pev_queue == dq_queue));
  assign dq_discard = dq_ok && dq_dead;
  assign dq_grant = dq_ok && !dq_discard;
  assign dq_direct = dq_grant && direct_ready;
  assign dq_done = dq_valid &&
      (dq_grant ? (direct_ready || gq_in_ready) : (!dq_discard || (!rd_can_free && !discard_hold)));
  assign pop = dq_done && dq_ok;

  always_ff @(posedge clk) begin
    if (rst || clear_q) begin
      deq.resp_valid <= 1'b0;
      deq.resp_grant <= 1'b0;
    end else begin
      deq.resp_valid <= dq_done;
      deq.resp_grant <= dq_done && dq_grant;
    end
  end

  always_ff @(posedge clk) begin
    if (dq_done) begin
      deq.resp_len  <= dq_desc.len;
      deq.resp_head <= dq_desc.head_valid;
    end
  end

  // Grant queue of two entries. The head is a register of its own, loaded
  // from the tail on a pop and written through when the queue empties, so
  // the reader's load sees the grant straight from flip-flops rather than
  // through a read pointer's select.
  assign gq_in = {dq_cell, dq_queue, dq_entry};
  assign gq_push = dq_done && dq_grant && !direct_ready && gq_in_ready;
  assign gq_in_ready = !gq_tail_valid;

  always_ff @(posedge clk) begin
    if (rst || clear_q) begin
      gq_valid      <= 1'b0;
      gq_tail_valid <= 1'b0;
    end else if (gq_pop) begin
      gq_valid      <= gq_tail_valid || gq_push;
      gq_tail_valid <= 1'b0;
    end else if (gq_push) begin
      gq_valid      <= 1'b1;
      gq_tail_valid <= gq_valid;
    end
  end

  // Equal copy of gq_valid for the reader's grant selects. It carries keep
  // because synthesis would join it with gq_valid and put the selects' loads
  // back on the reader's control.
  always_ff @(posedge clk) begin
    if (rst || clear_q) gq_select <= 1'b0;
    else if (gq_pop) gq_select <= gq_tail_valid || gq_push;
    else if (gq_push) gq_select <= 1'b1;
  end

  // An empty entry follows the input every cycle, which keeps the late
  // push out of the data enables
  always_ff @(posedge clk) begin
    if (gq_pop || !gq_valid) gq_out <= gq_tail_valid ? gq_tail : gq_in;
  end

  always_ff @(posedge clk) begin
    if (!gq_tail_valid) gq_tail <= gq_in;
  end

  assign gq_entry = cell_desc_t'(gq_out[CellDescBits-1:0]);

  hu_buf_rd #(
      .Cells    (Cells),
      .WordBeats(WordBeats),
      .QueueBits(QueueBits)
  ) u_rd (
      .clk            (clk),
      .rst            (rst),
      .clear          (clear_q),
      .direct_valid   (dq_direct),
      .direct_ready   (direct_ready),
      .direct_cell    (dq_cell),
      .direct_queue   (dq_queue),
      .direct_desc    (dq_desc),
      .direct_beats   (dq_entry.beats),
      .grant_valid    (gq_valid),
      .grant_select   (gq_select),
      .grant_pop      (gq_pop),
      .grant_cell     (gq_out[GrantBits-1-:CellBits]),
      .grant_queue    (gq_out[CellDescBits+:QueueBits]),
      .grant_desc     (gq_entry.desc),
      .grant_beats    (gq_entry.beats),
      .look_cell      (look_cell),
      .look_done      (done_q[look_cell]),
      .look_end       (cell_end[look_cell]),
      .look_poison    (poison_q[look_cell]),
      .look_new_cell  (look_new_cell),
      .look_new_done  (done_q[look_new_cell]),
      .look_new_end   (cell_end[look_new_cell]),
      .look_new_poison(poison_q[look_new_cell]),
      .wr_active      (wr_active),
      .wr_cell        (wr_cell),
      .wr_words       (wr_words),
      .wr_bank_busy   (wr_bank_busy),
      .store_rd_en    (store_rd_en),
      .store_rd_cell  (store_rd_cell),
      .store_rd_word  (store_rd_word),
      .store_rd_data  (store_rd_data),
      .free_valid     (rd_free_valid),
      .free_cell      (rd_free_cell),
      .free_queue     (rd_free_queue),
      .busy           (rd_busy),
      .reading        (rd_reading),
      .rd             (rd)
  );

  // A discard waits until the reader has no packet, so the two never free a
  // cell in one cycle, and while its counter set's backlog is full. The
  // reader's own free is decided late, so the wait looks at registers only.
  assign rd_can_free = rd_reading || gq_valid;

  always_ff @(posedge clk) begin
    if (rst || clear_q) dfree_valid <= 1'b0;
    else dfree_valid <= rd_free_valid || (dq_done && dq_discard);
  end

  always_ff @(posedge clk) begin
    dfree_cell  <= rd_free_valid ? rd_free_cell : dq_cell;
    dfree_queue <= rd_free_valid ? rd_free_queue : dq_queue;
  end

  //--------------------------------------------------------------------------
  // Free list and shared pool

  hu_buf_free #(
      .Cells(Cells)
  ) u_free (
      .clk     (clk),
      .rst     (rst),
      .clear   (clear_q),
      .pop     (admit),
      .head    (free_head),
      .count   (free_count),
      .nonempty(free_any),
      .push_a  (dfree_valid),
      .cell_a  (dfree_cell),
      .push_b  (wfree_valid),
      .cell_b  (wfree_cell)
  );

  // Free cells and the cells of HopID 0 together, which must stay above the
  // reserve for any other HopID to take a cell. A free of another HopID adds
  // one and an admission to another HopID takes one. The admission is late,
  // so it is applied in the next cycle, where it picks one of two registered
  // compares.
  logic [CountBits-1:0] reserve_base;
  logic [CountBits-1:0] reserve_sum;
  logic [CountBits-1:0] reserve_next;
  logic                 reserve_taken;
  logic                 reserve_above;
  logic                 reserve_above_one;

  assign reserve_sum = reserve_base - CountBits'(reserve_taken);
  assign reserve_next = reserve_sum + CountBits'(dfree_valid && (dfree_queue != '0)) +
      CountBits'(wfree_valid && (wfree_queue != '0));
  assign reserve_ok = reserve_taken ? reserve_above_one : reserve_above;

  always_ff @(posedge clk) begin
    if (rst || clear_q) begin
      reserve_base <= CountBits'(Cells);
      reserve_taken <= 1'b0;
      reserve_above <= Cells > NfcCells;
      reserve_above_one <= Cells > NfcCells + 1;
    end else begin
      reserve_base <= reserve_next;
      reserve_taken <= admit && (sop_queue != '0);
      reserve_above <= 32'(reserve_next) > NfcCells;
      reserve_above_one <= 32'(reserve_next) > NfcCells + 1;
    end
  end

  // Frees count as if applied after this cycle's admission, deq before walk.
  // Admission is decided late, so each free is compared against its
  // allocation for both outcomes, which are registered with whether the
  // admission met the free's queue, and the next cycle picks one. The three
  // changes are added to the count there, which keeps the adder off the
  // admission path. shared_used is that sum, so it is up to date in every
  // cycle.
  logic deq_over_kept;
  logic deq_over_admit;
  logic walk_over_kept;
  logic walk_over_admit;
  logic walk_after_deq;
  logic deq_dec_kept_q;
  logic deq_dec_taken_q;
  logic deq_taken_q;
  logic walk_dec_kept_q;
  logic walk_dec_taken_q;
  logic walk_taken_q;
  logic shared_add_q;
  logic shared_dec_deq_q;
  logic shared_dec_walk_q;
  occ_t shared_base;
  occ_t occ_deq;
  occ_t occ_walk;

  assign occ_deq = occ[dfree_queue];
  assign walk_after_deq = dfree_valid && (dfree_queue == wfree_queue);
  assign occ_walk = occ[wfree_queue] - occ_t'(walk_after_deq);
  assign deq_over_kept = occ_deq > occ_t'(pca[dfree_queue]);
  assign deq_over_admit = occ_t'(occ_deq + occ_t'(1)) > occ_t'(pca[dfree_queue]);
  assign walk_over_kept = occ_walk > occ_t'(pca[wfree_queue]);
  assign walk_over_admit = occ_t'(occ_walk + occ_t'(1)) > occ_t'(pca[wfree_queue]);
  always_ff @(posedge clk) begin
    if (rst || clear_q || !IsLane) begin
      shared_base <= '0;
      shared_add_q <= 1'b0;
      deq_dec_kept_q <= 1'b0;
      deq_dec_taken_q <= 1'b0;
      deq_taken_q <= 1'b0;
      walk_dec_kept_q <= 1'b0;
      walk_dec_taken_q <= 1'b0;
      walk_taken_q <= 1'b0;
    end else begin
      shared_base <= shared_used;
      shared_add_q <= admit_shared;
      // An admission that lifts pca moves the limit with the cell, so the
      // free compares as if nothing was admitted
      deq_dec_kept_q <= dfree_valid && (dfree_queue != '0) && deq_over_kept;
      deq_dec_taken_q <= dfree_valid && (dfree_queue != '0) &&
          (pca_step[dfree_queue] ? deq_over_kept : deq_over_admit);
      deq_taken_q <= admit && (sop_queue == dfree_queue);
      walk_dec_kept_q <= wfree_valid && (wfree_queue != '0) && walk_over_kept;
      walk_dec_taken_q <= wfree_valid && (wfree_queue != '0) &&
          (pca_step[wfree_queue] ? walk_over_kept : walk_over_admit);
      walk_taken_q <= admit && (sop_queue == wfree_queue);
    end
  end

  assign shared_dec_deq_q = deq_taken_q ? deq_dec_taken_q : deq_dec_kept_q;
  assign shared_dec_walk_q = walk_taken_q ? walk_dec_taken_q : walk_dec_kept_q;

  assign shared_used = shared_base + occ_t'(shared_add_q) - occ_t'(shared_dec_deq_q) -
      occ_t'(shared_dec_walk_q);

  //--------------------------------------------------------------------------
  // Events, credit returns and counters

  // Every freed cell is reported, HopID 0 included; the receiver returns no
  // credit for HopID 0
  assign cret.deq_valid = dfree_valid;
  assign cret.deq_hopid = hopid_t'(dfree_queue);
  assign cret.flush_valid = wfree_valid;
  assign cret.flush_hopid = hopid_t'(wfree_queue);
  assign cret.flush_busy = flush_busy;

  // Registered, so it rises the cycle after the event that starts a flush.
  // The lane ingress waits a few cycles after every event before it trusts a
  // low flush_busy.
  always_ff @(posedge clk) begin
    if (rst || clear_q) begin
      flush_busy <= 1'b0;
    end else begin
      flush_busy <= (walk_count != '0) || detach ||
          (!IsCtl && pathev.valid && (pathev.hopid != '0) && pathev.old_entry.dw1.valid);
    end
  end

  always_ff @(posedge clk) begin
    if (rst || clear_q) begin
      cret.drop_valid <= 1'b0;
    end else begin
      cret.drop_valid <= drop_overflow || drop_nopath;
    end
  end

  always_ff @(posedge clk) begin
    cret.drop_hopid <= hopid_t'(sop_queue);
    cret.occ_count  <= occ[queue_t'(cret.occ_hopid)];
  end

  // Walker frees count as NoPath too.
  // The lane ingress has already counted a packet it poisoned in the path's
  // counter set, so a lane discard adds to the set only when the poison is
  // the buffer's own.
  logic discard_counted;

  assign discard_counted = dq_done && dq_discard && path_set_on[dq_queue] &&
      !(IsLane && dq_poison_in);
  assign discard_hold = path_set_on[dq_queue] && !(IsLane && dq_poison_in) &&
      owed_full[path_set[dq_queue]];

  hu_buf_cnt u_cnt (
      .clk             (clk),
      .rst             (rst),
      .clear           (clear_q),
      .overflow        (drop_overflow),
      .overflow_counted(drop_counted),
      .overflow_set    (path_set[sop_queue]),
      .nopath_drop     (drop_nopath),
      .nopath_walk     (walk_step),
      .discard         (dq_done && dq_discard),
      .discard_counted (discard_counted),
      .discard_set     (path_set[dq_queue]),
      .nopath_full     (nopath_full),
      .owed_full       (owed_full),
      .cnt             (cnt)
  );

  //--------------------------------------------------------------------------
  // Store empty

  // The flag is registered, so it looks at what can change the state in this
  // cycle. With every cell free nothing can be freed, and a walk cannot start
  // because every queue is empty.
  logic empty_next;

  assign empty_next = (free_count == CountBits'(Cells)) && !admit && (walk_count == '0) &&
      !head_valid && !enq.valid && !pkt_open && !wr_active &&
      !deq.req_valid && !dq_valid && !gq_valid && !rd_busy && !dfree_valid && !wfree_valid;

  always_ff @(posedge clk) begin
    if (rst || clear_q) empty <= 1'b1;
    else empty <= empty_next;
  end

endmodule
