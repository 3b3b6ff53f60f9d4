// Crossbar between the packet buffers and the egress units. Every egress
// runs its own scheduler and asks the ingress that holds the chosen queue
// for one packet; every ingress grants one asking egress per cycle and
// streams its packets in the order the buffer took their requests. An
// egress takes beats from one owning ingress at a time, switching only
// between packets, and each beat passes one register on its way out. The
// parts talk only through registers, so the read ready toward each buffer
// is a register too, loaded with the ownership and stream head that the
// next cycle will hold.
module hu_xbar
  import hu_pkg::*;
  import hu_build_pkg::*;
#(
    parameter build_e Build = BuildHost,
    localparam int unsigned NumXp = num_xbar_ports(Build)
) (
    input logic clk,
    input logic rst,
    input logic clear,

    hu_enqev_if.dst  enqev [NumXp],
    hu_deq_if.xbar   deq   [NumXp],
    hu_pkt_if.dst    rd    [NumXp],
    hu_egr_if.xbar   egr   [NumXp],
    hu_pathev_if.dst pathev[NumXp],

    output logic [NumXp-1:0] discard_pulse
);

  localparam int unsigned XpBits = $clog2(NumXp);
  localparam int unsigned NumSlots = 4;
  localparam int unsigned SlotBits = $clog2(NumSlots);
  localparam int unsigned StrayBits = 8;
  localparam int unsigned GroupW = 16;
  localparam int unsigned Groups = NumHopIds / GroupW;

  typedef logic [XpBits-1:0] xp_t;
  typedef logic [GroupW-1:0] slice_t;
  typedef logic [$clog2(Groups)-1:0] group_t;
  typedef logic [$clog2(GroupW)-1:0] ingroup_t;

  // Interface signals as arrays
  logic clear_q;

  logic ev_valid[NumXp];
  adp_t ev_out_adp[NumXp];
  hopid_t ev_out_hopid[NumXp];
  hopid_t ev_in_hopid[NumXp];
  // by egress, then source
  hopid_t ev_in_hopid_copy[NumXp][NumXp][HopIdCopies];
  logic [NumXp-1:0] ev_stray[NumXp];
  logic stray_valid[NumXp];
  xp_t stray_egress[NumXp];
  logic [NumHopIds-1:0] stray_waiting[NumXp];
  logic drain_valid[NumXp];
  hopid_t drain_queue[NumXp];
  xp_t drain_egress[NumXp];
  logic stray_take[NumXp];
  hopid_t stray_take_queue[NumXp];
  logic removal[NumXp];
  hopid_t removal_queue[NumXp];

  logic pv_valid[NumXp];
  hopid_t pv_hopid[NumXp];
  path_entry_t pv_old[NumXp];
  path_entry_t pv_new[NumXp];

  logic rd_valid[NumXp];
  logic rd_sop[NumXp];
  logic rd_eop[NumXp];
  beat_t rd_data[NumXp];
  pkt_desc_t rd_desc[NumXp];
  logic rd_poison[NumXp];
  logic [NumXp-1:0] rd_ready;

  // Egress requests and their outcome. The schedulers register a copy of
  // each request per ingress, indexed [egress][ingress], and every ingress
  // takes its own column.
  logic [NumXp-1:0] req_valid[NumXp];
  hopid_t req_queue[NumXp][NumXp];
  logic [SlotBits-1:0] req_slot[NumXp][NumXp];
  logic req_discard[NumXp][NumXp];
  logic [NumXp-1:0] in_req_valid[NumXp];
  hopid_t in_req_queue[NumXp][NumXp];
  logic [SlotBits-1:0] in_req_slot[NumXp][NumXp];
  logic in_req_discard[NumXp][NumXp];
  logic [NumXp-1:0] win[NumXp];
  logic win_stray[NumXp];

  logic res_valid[NumXp];
  xp_t res_egress[NumXp];
  logic [SlotBits-1:0] res_slot[NumXp];
  logic res_grant[NumXp];
  len_t res_len[NumXp];
  logic res_head[NumXp];

  // Stream heads and egress owners
  logic head_valid[NumXp];
  xp_t head_egress[NumXp];
  logic head_discard[NumXp];
  logic next_valid[NumXp];
  xp_t next_egress[NumXp];
  logic [NumXp-1:0] head_pop;
  logic [NumXp-1:0] take;
  logic [NumXp-1:0] coming_valid;
  xp_t coming_egress[NumXp];
  logic [NumXp-1:0] ready_next;

  logic [NumXp-1:0] owned;
  xp_t owner[NumXp];
  xp_t owner_rr[NumXp];
  logic [NumXp-1:0] busy;
  logic [NumXp-1:0] owns_next[NumXp];

  // Egress outputs
  logic [NumXp-1:0] out_valid;
  logic [NumXp-1:0] out_sop;
  logic [NumXp-1:0] out_eop;
  logic [NumXp-1:0] out_poison;
  logic [NumXp-1:0] room_ret;
  beat_t out_data[NumXp];
  pkt_desc_t out_desc[NumXp];

  for (genvar x = 0; x < NumXp; x++) begin : g_flat
    assign ev_valid[x] = enqev[x].valid;
    assign ev_out_adp[x] = enqev[x].out_adp;
    assign ev_out_hopid[x] = enqev[x].out_hopid;
    assign ev_in_hopid[x] = enqev[x].in_hopid;
    for (genvar e = 0; e < NumXp; e++) begin : g_copy
      assign ev_in_hopid_copy[e][x] = enqev[x].in_hopid_copy[e];
    end

    assign rd_valid[x] = rd[x].valid;
    assign rd_sop[x] = rd[x].sop;
    assign rd_eop[x] = rd[x].eop;
    assign rd_data[x] = rd[x].data;
    assign rd_desc[x] = rd[x].desc;
    assign rd_poison[x] = rd[x].poison;
    assign rd[x].ready = rd_ready[x];

    assign pv_valid[x] = pathev[x].valid;
    assign pv_hopid[x] = pathev[x].hopid;
    assign pv_old[x] = pathev[x].old_entry;
    assign pv_new[x] = pathev[x].new_entry;
  end

  always_ff @(posedge clk) begin
    if (rst) clear_q <= 1'b0;
    else clear_q <= clear;
  end

  // Stray enqueues back to their ingress, with the egress that refused them.
  // The schedulers register their flow match, so a stray arrives here a
  // cycle after its enqueue event.
  always_comb begin
    for (int unsigned i = 0; i < NumXp; i++) begin
      stray_valid[i]  = 1'b0;
      stray_egress[i] = '0;
      for (int unsigned e = 0; e < NumXp; e++) begin
        stray_valid[i] |= ev_stray[e][i];
        stray_egress[i] |= xp_t'(e) & {XpBits{ev_stray[e][i]}};
      end
    end
  end

  // Strays waiting in each queue of each ingress. Only a removal clears the
  // count, because the buffer flushes the queue then, and any other rewrite
  // leaves the queued strays to be drained. The drain candidate is the next
  // queue with strays after the last one taken. It is registered, and skips
  // the cycle after a take reaches us or a removal so that it never names a
  // queue from a count that has since changed. The ingress registers its
  // take, so it also holds off its own drains and asks for that queue in the
  // cycle after the take.
  //
  // Every unit applies a path event a cycle after the path table shows it,
  // like the buffer that flushes the removed queue. A stray whose enqueue
  // event came in the event's own cycle is counted as the removal clears,
  // so the clear covers it. One whose event came a cycle later was admitted
  // in the event's cycle and flushed too, but it reaches us after the clear,
  // so we drop that count.
  for (genvar i = 0; i < NumXp; i++) begin : g_stray
    logic [StrayBits-1:0] count[NumHopIds];
    xp_t egress[NumHopIds];
    group_t rotate_group;
    slice_t rotate_mask;
    hopid_t rotate_next;
    hopid_t next_queue;
    xp_t candidate_egress;
    hopid_t new_queue;
    logic removed_valid;
    hopid_t removed_queue;
    logic stray_flushed;
    logic [StrayBits-1:0] count_next[NumHopIds];
    logic [StrayBits-1:0] count_up[NumHopIds];
    logic [StrayBits-1:0] count_down[NumHopIds];
    logic [NumHopIds-1:0] nonzero;
    logic [NumHopIds-1:0] nonzero_next;
    xp_t egress_next[NumHopIds];

    always_ff @(posedge clk) begin
      if (rst || clear_q) removed_valid <= 1'b0;
      else removed_valid <= pv_valid[i] && path_removed(pv_old[i], pv_new[i]);
    end

    always_ff @(posedge clk) begin
      if (rst || clear_q) stray_flushed <= 1'b0;
      else stray_flushed <= removed_valid && (removed_queue == ev_in_hopid[i]);
    end

    // qualified by removed_valid and the schedulers' strays
    always_ff @(posedge clk) begin
      removed_queue <= pv_hopid[i];
      new_queue <= ev_in_hopid[i];
    end

    assign removal[i] = removed_valid;
    assign removal_queue[i] = removed_queue;
    assign stray_waiting[i] = nonzero;

    // Lowest queue with strays at or after the rotation, else the lowest.
    // Each group of 16 queues finds its first queue, and its first at or
    // after the rotation's place in a group, beside the group choice, so
    // only an 8-way select follows the choice. A 128-queue priority chain
    // does not fit the cycle. The rotation is kept as its group and its
    // mask within a group, so no decode sits in front of the search.
    //
    // We register the candidate's egress with it, because the drain goes
    // to the ingress, another block, and must leave from flip-flops. The
    // pick reads the egress table as it will be after this edge, which is
    // the table the drain would see in its own cycle. A queue keeps one
    // egress, that of its newest stray (see the known issues).
    always_comb begin
      logic [Groups-1:0] any_full;
      logic [Groups-1:0] any_high;
      ingroup_t first_full[Groups];
      ingroup_t first_high[Groups];
      xp_t egress_full[Groups];
      xp_t egress_high[Groups];
      logic use_high;
      group_t pick_group;

      for (int g = 0; g < Groups; g++) begin
        slice_t full;
        slice_t high;
        slice_t seen_full;
        slice_t seen_high;
        full = nonzero[g*GroupW+:GroupW];
        high = full & rotate_mask;
        any_full[g] = (full != '0);
        any_high[g] = (high != '0);
        first_full[g] = '0;
        first_high[g] = '0;
        for (int j = GroupW - 1; j >= 0; j--) begin
          if (full[j]) first_full[g] = ingroup_t'(j);
          if (high[j]) first_high[g] = ingroup_t'(j);
        end

        seen_full = '0;
        seen_high = '0;
        egress_full[g] = '0;
        egress_high[g] = '0;
        for (int j = 0; j < GroupW; j++) begin
          egress_full[g] |= egress_next[g*GroupW+j] & {XpBits{full[j] && (seen_full == '0)}};
          egress_high[g] |= egress_next[g*GroupW+j] & {XpBits{high[j] && (seen_high == '0)}};
          seen_full[j] = full[j];
          seen_high[j] = high[j];
        end
      end

      // the rotation's own group if it has strays at or after the place,
      // else the next group with any, wrapping around
      use_high   = any_high[rotate_group];
      pick_group = rotate_group;
      if (!use_high) begin
        for (int g = Groups - 1; g >= 0; g--) begin
          if (any_full[g]) pick_group = group_t'(g);
        end
        for (int g = Groups - 1; g >= 0; g--) begin
          if (any_full[g] && (group_t'(g) > rotate_group)) pick_group = group_t'(g);
        end
      end

      next_queue  = {pick_group, use_high ? first_high[pick_group] : first_full[pick_group]};
      candidate_egress = use_high ? egress_high[pick_group] : egress_full[pick_group];
    end

    // The steps of each count are formed from the registers alone, so the
    // late take and stray inputs only select among them. They are written
    // out bit by bit because synthesis folds an adder pair behind a select
    // into one adder after the select.
    always_comb begin
      for (int unsigned h = 0; h < NumHopIds; h++) begin
        logic carry;
        logic borrow;
        carry  = 1'b1;
        borrow = 1'b1;
        for (int unsigned k = 0; k < StrayBits; k++) begin
          count_up[h][k]   = count[h][k] ^ carry;
          count_down[h][k] = count[h][k] ^ borrow;
          carry  = carry & count[h][k];
          borrow = borrow & !count[h][k];
        end
      end
    end

    always_comb begin
      for (int unsigned h = 0; h < NumHopIds; h++) begin
        logic up;
        logic down;
        up   = stray_valid[i] && !stray_flushed && (new_queue == hopid_t'(h));
        // a removal since the take was issued has cleared the count already
        down = stray_take[i] && (stray_take_queue[i] == hopid_t'(h)) && nonzero[h];
        count_next[h]   = count[h];
        nonzero_next[h] = nonzero[h];
        if (removed_valid && (removed_queue == hopid_t'(h))) begin
          count_next[h]   = '0;
          nonzero_next[h] = 1'b0;
        end else if (up && !down) begin
          count_next[h]   = count_up[h];
          nonzero_next[h] = (count[h] != '1);
        end else if (down && !up) begin
          count_next[h]   = count_down[h];
          nonzero_next[h] = (count[h] != StrayBits'(1));
        end
      end
    end

    always_comb begin
      for (int unsigned h = 0; h < NumHopIds; h++) begin
        egress_next[h] = egress[h];
        if (stray_valid[i] && (new_queue == hopid_t'(h))) egress_next[h] = stray_egress[i];
      end
    end

    // A drain take always takes the candidate, so the rotation moves past
    // the queue taken
    assign rotate_next = stray_take_queue[i] + hopid_t'(1);

    always_ff @(posedge clk) begin
      if (rst || clear_q) begin
        for (int unsigned h = 0; h < NumHopIds; h++) begin
          count[h]  <= '0;
          egress[h] <= '0;
        end
        nonzero <= '0;
        rotate_group <= '0;
        rotate_mask <= '1;
        drain_valid[i] <= 1'b0;
        drain_queue[i] <= '0;
        drain_egress[i] <= '0;
      end else begin
        for (int unsigned h = 0; h < NumHopIds; h++) begin
          count[h]   <= count_next[h];
          nonzero[h] <= nonzero_next[h];
          egress[h]  <= egress_next[h];
        end
        if (stray_take[i] && !win_stray[i]) begin
          rotate_group <= group_t'(rotate_next >> $clog2(GroupW));
          rotate_mask  <= ~((slice_t'(1) << ingroup_t'(rotate_next)) - slice_t'(1));
        end

        drain_valid[i] <= (nonzero != '0) && !stray_take[i] && !removed_valid;
        drain_queue[i] <= next_queue;
        drain_egress[i] <= candidate_egress;
      end
    end
  end

  // Ingress side. The ingress sees the buffer's read handshake itself, so
  // its stream moves on the beat without a path through our logic.
  always_comb begin
    for (int unsigned i = 0; i < NumXp; i++) begin
      for (int unsigned e = 0; e < NumXp; e++) begin
        in_req_valid[i][e] = req_valid[e][i];
        in_req_queue[i][e] = req_queue[e][i];
        in_req_slot[i][e] = req_slot[e][i];
        in_req_discard[i][e] = req_discard[e][i];
      end
    end
  end

  for (genvar i = 0; i < NumXp; i++) begin : g_in
    hu_xbar_ingress #(
        .Build(Build),
        .Xp   (i)
    ) u_ingress (
        .clk             (clk),
        .rst             (rst),
        .clear           (clear),
        .req_valid       (in_req_valid[i]),
        .req_queue       (in_req_queue[i]),
        .req_slot        (in_req_slot[i]),
        .req_discard     (in_req_discard[i]),
        .win             (win[i]),
        .win_stray       (win_stray[i]),
        .stray_waiting   (stray_waiting[i]),
        .drain_valid     (drain_valid[i]),
        .drain_queue     (drain_queue[i]),
        .drain_egress    (drain_egress[i]),
        .stray_take      (stray_take[i]),
        .stray_take_queue(stray_take_queue[i]),
        .removed_valid   (removal[i]),
        .removed_queue   (removal_queue[i]),
        .deq_req_valid   (deq[i].req_valid),
        .deq_req_ready   (deq[i].req_ready),
        .deq_req_queue   (deq[i].req_queue),
        .deq_req_egress  (deq[i].req_egress),
        .deq_resp_valid  (deq[i].resp_valid),
        .deq_resp_grant  (deq[i].resp_grant),
        .deq_resp_len    (deq[i].resp_len),
        .deq_resp_head   (deq[i].resp_head),
        .res_valid       (res_valid[i]),
        .res_egress      (res_egress[i]),
        .res_slot        (res_slot[i]),
        .res_grant       (res_grant[i]),
        .res_len         (res_len[i]),
        .res_head        (res_head[i]),
        .head_valid      (head_valid[i]),
        .head_egress     (head_egress[i]),
        .head_discard    (head_discard[i]),
        .rd_valid        (rd_valid[i]),
        .rd_ready        (rd_ready[i]),
        .rd_eop          (rd_eop[i]),
        .next_valid      (next_valid[i]),
        .next_egress     (next_egress[i])
    );
  end

  // Egress schedulers. Grants and answers go from every ingress to every
  // scheduler, and each picks out its own.
  for (genvar e = 0; e < NumXp; e++) begin : g_out
    hu_xbar_sched #(
        .Build(Build),
        .Xp   (e)
    ) u_sched (
        .clk          (clk),
        .rst          (rst),
        .clear        (clear),
        .ev_valid     (ev_valid),
        .ev_out_adp   (ev_out_adp),
        .ev_out_hopid (ev_out_hopid),
        .ev_in_hopid  (ev_in_hopid_copy[e]),
        .ev_stray     (ev_stray[e]),
        .pv_valid     (pv_valid),
        .pv_hopid     (pv_hopid),
        .pv_old       (pv_old),
        .pv_new       (pv_new),
        .ded_ok       (egr[e].ded_ok),
        .ded_last     (egr[e].ded_last),
        .shared_ok    (egr[e].shared_ok),
        .hold         (egr[e].hold),
        .discard      (egr[e].discard),
        .room_ret     (room_ret[e]),
        .debit_valid  (egr[e].debit_valid),
        .debit_hopid  (egr[e].debit_hopid),
        .refund_valid (egr[e].refund_valid),
        .refund_hopid (egr[e].refund_hopid),
        .req_valid    (req_valid[e]),
        .req_queue    (req_queue[e]),
        .req_slot     (req_slot[e]),
        .req_discard  (req_discard[e]),
        .win          (win),
        .win_stray    (win_stray),
        .res_in_valid (res_valid),
        .res_in_egress(res_egress),
        .res_in_slot  (res_slot),
        .res_in_grant (res_grant),
        .res_in_len   (res_len),
        .res_in_head  (res_head)
    );
  end

  // Stream movement. An ingress may send only to an egress it owns. The
  // owner registers also fan out to every egress's data select, so the ready
  // toward the buffer is registered instead, from the next owners and the
  // packet that will head each stream after this cycle's last beat. It keeps
  // its former value in every cycle except the first of a reset, in which
  // both sides clear.
  always_comb begin
    for (int unsigned i = 0; i < NumXp; i++) begin
      take[i] = rd_valid[i] && rd_ready[i];
      head_pop[i] = take[i] && rd_eop[i];
      coming_valid[i] = head_pop[i] ? next_valid[i] : head_valid[i];
      coming_egress[i] = head_pop[i] ? next_egress[i] : head_egress[i];
    end
  end

  always_comb begin
    for (int unsigned i = 0; i < NumXp; i++) begin
      ready_next[i] = 1'b0;
      for (int unsigned e = 0; e < NumXp; e++) begin
        if (coming_egress[i] == xp_t'(e)) ready_next[i] = coming_valid[i] && owns_next[e][i];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (rst || clear_q) rd_ready <= '0;
    else rd_ready <= ready_next;
  end

  // Ownership changes only between packets. The owner keeps the egress
  // while no other ingress waits for it, so one ingress sending to several
  // egresses in turn loses no cycle.
  for (genvar e = 0; e < NumXp; e++) begin : g_own
    logic [NumXp-1:0] waiting;
    logic busy_next;
    logic any_wait;
    xp_t pick;

    // An OR over the ingresses keeps the buffers' late read valids off a
    // priority chain. It needs at most one taker per egress, which holds
    // because only the owner gets a read ready for it (a_take_owner).
    always_comb begin
      logic any_take;
      logic any_end;
      any_take = 1'b0;
      any_end  = 1'b0;
      for (int unsigned i = 0; i < NumXp; i++) begin
        any_take |= take[i] && (head_egress[i] == xp_t'(e));
        any_end  |= take[i] && (head_egress[i] == xp_t'(e)) && rd_eop[i];
      end
      busy_next = any_take ? !any_end : busy[e];

      for (int unsigned i = 0; i < NumXp; i++) begin
        waiting[i] = head_valid[i] && (head_egress[i] == xp_t'(e)) &&
            !(owned[e] && (owner[e] == xp_t'(i)));
      end
      any_wait = |waiting;
      // lowest waiting ingress at or after the pointer, else the lowest
      pick = '0;
      for (int i = NumXp - 1; i >= 0; i--) begin
        if (waiting[i]) pick = xp_t'(i);
      end
      for (int i = NumXp - 1; i >= 0; i--) begin
        if (waiting[i] && (xp_t'(i) >= owner_rr[e])) pick = xp_t'(i);
      end

      for (int unsigned i = 0; i < NumXp; i++) begin
        if (!busy_next && any_wait) owns_next[e][i] = (pick == xp_t'(i));
        else owns_next[e][i] = owned[e] && (owner[e] == xp_t'(i));
      end
    end

    always_ff @(posedge clk) begin
      if (rst || clear_q) begin
        owned[e] <= 1'b0;
        owner[e] <= '0;
        owner_rr[e] <= '0;
        busy[e] <= 1'b0;
      end else begin
        busy[e] <= busy_next;
        if (!busy_next && any_wait) begin
          owned[e] <= 1'b1;
          owner[e] <= pick;
          owner_rr[e] <= (pick == xp_t'(NumXp - 1)) ? '0 : pick + xp_t'(1);
        end
      end
    end
  end

  // Egress output register
  for (genvar e = 0; e < NumXp; e++) begin : g_dout
    logic send;
    logic drop;
    logic src_take;
    logic src_discard;
    logic src_sop;
    logic src_eop;
    logic src_poison;
    beat_t src_data;
    pkt_desc_t src_desc;

    always_comb begin
      src_take = 1'b0;
      src_sop = 1'b0;
      src_eop = 1'b0;
      src_poison = 1'b0;
      src_data = '0;
      src_desc = '0;
      src_discard = 1'b0;
      for (int unsigned i = 0; i < NumXp; i++) begin
        logic hit;
        hit = (owner[e] == xp_t'(i));
        src_take |= hit && owned[e] && take[i] && (head_egress[i] == xp_t'(e));
        src_discard |= hit && head_discard[i];
        src_sop |= hit && rd_sop[i];
        src_eop |= hit && rd_eop[i];
        src_poison |= hit && rd_poison[i];
        src_data |= rd_data[i] & {BeatBits{hit}};
        src_desc |= rd_desc[i] & {$bits(pkt_desc_t) {hit}};
      end
      send = src_take && !src_discard;
      drop = src_take && src_discard;
    end

    always_ff @(posedge clk) begin
      if (rst || clear_q) begin
        out_valid[e] <= 1'b0;
        out_sop[e] <= 1'b0;
        out_eop[e] <= 1'b0;
        out_poison[e] <= 1'b0;
        discard_pulse[e] <= 1'b0;
      end else begin
        out_valid[e] <= send;
        out_sop[e] <= send && src_sop;
        out_eop[e] <= send && src_eop;
        out_poison[e] <= send && src_poison;
        discard_pulse[e] <= drop && src_eop;
      end
    end

    // data and descriptor need no reset, valid qualifies them
    always_ff @(posedge clk) begin
      out_data[e] <= src_data;
      out_desc[e] <= src_desc;
    end

    assign egr[e].valid = out_valid[e];
    assign egr[e].sop = out_sop[e];
    assign egr[e].eop = out_eop[e];
    assign egr[e].poison = out_poison[e];
    assign egr[e].data = out_data[e];
    assign egr[e].desc = out_desc[e];
    assign room_ret[e] = egr[e].room_ret;
  end

endmodule
