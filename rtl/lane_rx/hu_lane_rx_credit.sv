// Credit grant records of one lane adapter. Freed and dropped packets count
// up per HopID and leave as one ADD per cycle, picked round robin. A path
// that is set up or removed owes a SET once the buffer has finished
// flushing, and a SET that raises the grant waits for room in the store and
// may go out in parts. A link-up or resync request walks every HopID with
// SHARED_SET, SYNC and SYNC_DONE. Once the last SET or SYNC of a HopID has
// stood through two epoch ends of working link cycles, a RELEASE tells our
// own buffer that the partner can spend no older grant. Each pick is one
// stage, the counter read and clear the next.
module hu_lane_rx_credit #(
    parameter hu_build_pkg::build_e Build = hu_build_pkg::BuildHost,
    parameter int unsigned Adp = 1
) (
    input logic            clk,
    input logic            rst,
    input logic            clear,
          hu_link_if.user  link,
          hu_pathev_if.dst pathev,
          hu_cret_if.rx    cret,
          hu_crec_if.src   crec,
    input logic            own_drop_valid,
    input hu_pkg::hopid_t  own_drop_hopid
);

  import hu_pkg::*;
  import hu_own_pkg::*;
  import hu_build_pkg::*;

  localparam logic [7:0] PoolCells = 8'(shared_cells(Build, Adp));
  localparam logic [7:0] CountMax = 8'hFF;
  localparam int unsigned SyncFirst = 1;
  localparam int unsigned SyncLast = NumHopIds - 1;
  localparam int unsigned StepDone = NumHopIds + 1;
  localparam logic [1:0] SettleCycles = 2'd3;
  // A raise picked in cycle t is presented in t + 2 and the buffer shows it
  // in the room from t + 6 at the latest, which we see in t + 7 through our
  // room register. The b stage starts the wait in t + 1.
  localparam logic [2:0] RaiseWait = 3'd5;

  typedef logic [NumHopIds-1:0] hop_vec_t;
  typedef logic [$clog2(NumHopIds+2)-1:0] step_t;

  // Lowest set bit, one-hot, with a prefix OR of log depth
  function automatic hop_vec_t first_one(input hop_vec_t candidates);
    hop_vec_t seen;
    seen = candidates;
    for (int shift = 1; shift < NumHopIds; shift = shift * 2) seen = seen | (seen << shift);
    return candidates & ~(seen << 1);
  endfunction

  // Next candidate above the last pick, wrapping to the lowest
  function automatic hop_vec_t rr_first(input hop_vec_t candidates, input hop_vec_t above);
    hop_vec_t upper;
    upper = candidates & above;
    return (upper != '0) ? first_one(upper) : first_one(candidates);
  endfunction

  // Bits strictly above a one-hot pick, with the same log-depth prefix OR
  function automatic hop_vec_t above_of(input hop_vec_t onehot);
    hop_vec_t seen;
    seen = onehot;
    for (int shift = 1; shift < NumHopIds; shift = shift * 2) seen = seen | (seen << shift);
    return seen << 1;
  endfunction

  function automatic hopid_t encode(input hop_vec_t onehot);
    hopid_t index;
    index = '0;
    for (int h = 0; h < NumHopIds; h++) if (onehot[h]) index = index | hopid_t'(h);
    return index;
  endfunction

  logic link_ok;
  logic resync_start;

  assign link_ok = link.up && !link.recovery;
  assign resync_start = link.came_up || link.resync;

  // Path copy from the change events
  hop_vec_t path_valid_q;
  logic [6:0] path_credits_q[NumHopIds];

  always_ff @(posedge clk) begin
    if (rst || clear) begin
      path_valid_q <= '0;
    end else if (pathev.valid) begin
      path_valid_q[pathev.hopid] <= pathev.new_entry.dw1.valid;
    end
  end

  always_ff @(posedge clk) begin
    if (pathev.valid) path_credits_q[pathev.hopid] <= pathev.new_entry.dw0.credits;
  end

  // A setup is a removal seen backwards: a path that turns valid, or that
  // changes its output or allocation. Either one owes a SET.
  logic setup_event;
  logic remove_event;
  logic owe_event;

  assign setup_event = pathev.valid && path_removed(pathev.new_entry, pathev.old_entry);
  assign remove_event = pathev.valid && path_removed(pathev.old_entry, pathev.new_entry);
  assign owe_event = (setup_event || remove_event) && pathev.hopid != '0;

  // Record register, loaded at the end of this file
  logic  rec_valid_q;
  crec_t rec_q;
  logic  grant_write;

  assign grant_write = rec_valid_q && (rec_q.op == CrecSet || rec_q.op == CrecSync);

  // Target and grant per HopID, now and as they stand next cycle. The raise
  // vector is registered from the next values, so it is exact in every cycle
  // and the pick reads it straight from flip-flops.
  logic [6:0] target     [NumHopIds];
  logic [6:0] target_next[NumHopIds];
  logic [6:0] grant_q    [NumHopIds];
  logic [6:0] grant_next [NumHopIds];

  always_comb begin
    for (int h = 0; h < NumHopIds; h++) begin
      target[h] = path_valid_q[h] ? path_credits_q[h] : '0;
      target_next[h] = target[h];
      if (pathev.valid && pathev.hopid == hopid_t'(h)) begin
        target_next[h] = pathev.new_entry.dw1.valid ? pathev.new_entry.dw0.credits : '0;
      end
      grant_next[h] = grant_q[h];
      if (grant_write && rec_q.hopid == hopid_t'(h)) grant_next[h] = rec_q.count[6:0];
    end
    target[0] = '0;
    target_next[0] = '0;
    grant_next[0] = '0;
  end

  hop_vec_t raise_next;
  hop_vec_t raise_q;

  always_comb begin
    for (int h = 0; h < NumHopIds; h++) raise_next[h] = target_next[h] > grant_next[h];
  end

  always_ff @(posedge clk) begin
    if (rst || clear) begin
      for (int h = 0; h < NumHopIds; h++) grant_q[h] <= '0;
      raise_q <= '0;
    end else begin
      for (int h = 0; h < NumHopIds; h++) grant_q[h] <= grant_next[h];
      raise_q <= raise_next;
    end
  end

  // The buffer may raise flush_busy a cycle or two after the event, so we
  // let a few cycles pass before trusting a low flush_busy. The result is
  // registered to keep it off the pick path.
  logic [1:0] settle_q;
  logic       settled_q;

  always_ff @(posedge clk) begin
    if (rst || clear) begin
      settle_q  <= '0;
      settled_q <= 1'b0;
    end else begin
      settled_q <= (settle_q == '0) && !pathev.valid && !cret.flush_busy;
      if (pathev.valid) begin
        settle_q <= SettleCycles;
      end else if (settle_q != '0) begin
        settle_q <= settle_q - 2'd1;
      end
    end
  end

  // Resync walker
  logic rs_active_q;
  step_t rs_step_q;
  hop_vec_t rs_onehot_q;
  logic rs_read;
  logic rs_issue;
  logic synced_q;
  logic sync_valid_q;
  hopid_t sync_hopid_q;
  logic [6:0] sync_credits_q;
  logic [6:0] sync_credits;
  logic [6:0] sync_target;
  logic [6:0] sync_grant;

  // The walker stops a cycle after the link does. The read request leaves
  // from registers alone, so it can still show in the first cycle of link
  // down or Recovery, and only its internal use waits for link_ok.
  assign rs_read = rs_active_q && rs_step_q >= step_t'(SyncFirst) && rs_step_q <= step_t'(SyncLast);
  assign rs_issue = rs_read && link_ok;

  always_ff @(posedge clk) begin
    if (rst || clear || link.went_down || !link_ok) begin
      rs_active_q  <= 1'b0;
      rs_step_q    <= '0;
      sync_valid_q <= 1'b0;
    end else if (resync_start) begin
      rs_active_q  <= 1'b1;
      rs_step_q    <= step_t'(SyncFirst);
      sync_valid_q <= 1'b0;
    end else begin
      sync_valid_q <= rs_issue;
      if (rs_active_q) begin
        rs_step_q   <= rs_step_q + step_t'(1);
        rs_active_q <= (rs_step_q != step_t'(StepDone));
      end
    end
  end

  // The step is also kept one-hot, so the SYNC read and the counter restart
  // need no decode of rs_step_q. It shifts out of range past HopID 127.
  always_ff @(posedge clk) begin
    if (rst || clear || link.went_down || !link_ok) begin
      rs_onehot_q <= '0;
    end else if (resync_start) begin
      rs_onehot_q <= hop_vec_t'(1) << SyncFirst;
    end else if (rs_active_q) begin
      rs_onehot_q <= rs_onehot_q << 1;
    end
  end

  // A SYNC never raises the grant
  always_comb begin
    sync_target = '0;
    sync_grant  = '0;
    for (int h = 0; h < NumHopIds; h++) begin
      if (rs_onehot_q[h]) begin
        sync_target |= target[h];
        sync_grant |= grant_q[h];
      end
    end
    sync_credits = (sync_target < sync_grant) ? sync_target : sync_grant;
  end

  always_ff @(posedge clk) begin
    sync_hopid_q   <= hopid_t'(rs_step_q);
    sync_credits_q <= sync_credits;
  end

  // ADD and SET are held until the partner has been resynchronized.
  always_ff @(posedge clk) begin
    if (rst || link.went_down || !link_ok) begin
      synced_q <= 1'b0;
    end else if (rs_active_q && rs_step_q == step_t'(StepDone)) begin
      synced_q <= 1'b1;
    end
  end

  assign cret.occ_req   = rs_read;
  assign cret.occ_hopid = hopid_t'(rs_step_q);

  // Release epochs. A HopID turns young at its SET or SYNC, old at the next
  // epoch end and due at the one after, so its RELEASE comes at least a whole
  // epoch of working cycles after that record. A stop of the link sends an
  // old HopID back to young, and an owing event idles it until its SET.
  localparam int unsigned EpochBits = $clog2(ReleaseEpoch);

  logic     [EpochBits-1:0] epoch_q;
  logic                     epoch_end;
  logic                     stopped_q;
  logic                     take_rel_pick;
  logic                     due_any_q;
  hop_vec_t                 young_q;
  hop_vec_t                 old_q;
  hop_vec_t                 due_q;
  hop_vec_t                 young_next;
  hop_vec_t                 old_next;
  hop_vec_t                 due_next;
  hop_vec_t                 due_stay;
  hop_vec_t                 due_new;
  hop_vec_t                 event_hop;
  hop_vec_t                 grant_hop;
  hop_vec_t                 rel_pick;
  hop_vec_t                 rel_taken;

  // The link input already heads the counter restart, so the epoch and the
  // state vectors see a stop a cycle late, from a register. Every cycle
  // after the last stop is working, so the epoch counts cycles from the one
  // after the stop, and no epoch ends there. An old HopID goes back to young
  // in that cycle too, where nothing can tell old from young.
  assign epoch_end = link_ok && !stopped_q && (epoch_q == EpochBits'(ReleaseEpoch - 1));

  always_ff @(posedge clk) begin
    if (rst || clear) begin
      stopped_q <= 1'b0;
      epoch_q   <= '0;
    end else begin
      stopped_q <= !link_ok;
      epoch_q   <= stopped_q ? EpochBits'(1) : epoch_q + 1'b1;
    end
  end

  always_comb begin
    event_hop = owe_event ? (hop_vec_t'(1) << pathev.hopid) : '0;
    grant_hop = grant_write ? (hop_vec_t'(1) << rec_q.hopid) : '0;
    rel_taken = take_rel_pick ? rel_pick : '0;
    young_next = ~event_hop & (grant_hop | (epoch_end ? '0 : young_q) | (stopped_q ? old_q : '0));
    old_next = ~event_hop & ~grant_hop & (epoch_end ? young_q : stopped_q ? '0 : old_q);
    due_stay = ~event_hop & ~grant_hop & due_q;
    due_new = ~event_hop & ~grant_hop & (epoch_end ? old_q : '0);
    due_stay[0] = 1'b0;
    due_new[0] = 1'b0;
    due_next = (due_stay & ~rel_taken) | due_new;
    young_next[0] = 1'b0;
    old_next[0] = 1'b0;
  end

  // The flag is registered from the next state, so the pick decides from
  // flip-flops alone. The pick comes late, so it only chooses between two
  // reductions that are ready before it.
  always_ff @(posedge clk) begin
    if (rst || clear) begin
      young_q   <= '0;
      old_q     <= '0;
      due_q     <= '0;
      due_any_q <= 1'b0;
    end else begin
      young_q <= young_next;
      old_q <= old_next;
      due_q <= due_next;
      due_any_q <= (due_new != '0) ||
          (take_rel_pick ? ((due_stay & ~rel_pick) != '0) : (due_stay != '0));
    end
  end

  assign rel_pick = first_one(due_q);

  // Pick stage. A picked HopID leaves the candidates at once, so the next
  // pick never repeats it, while the round-robin pointer follows a cycle
  // later from the registered pick to keep it off the search path.
  logic     pick_ok;
  logic     take_set_pick;
  logic     take_add_pick;
  logic     b_valid_q;
  logic     b_set_q;
  logic     b_rel_q;
  logic     add_due;
  logic     add_turn;
  logic     release_turn;
  hop_vec_t b_onehot_q;
  hop_vec_t b_taken_q;
  hop_vec_t add_above_q;
  hop_vec_t set_above_q;
  hop_vec_t nonzero_q;
  hop_vec_t set_pending_q;
  hop_vec_t set_candidates;
  hop_vec_t raise_held_q;
  hop_vec_t fresh_q;
  hop_vec_t add_pick;
  hop_vec_t set_pick;
  hop_vec_t add_taken;
  hop_vec_t add_candidates;
  hopid_t   b_hopid;

  // Decide between SET and ADD from the candidate vectors themselves, which
  // is shallower than testing the round-robin results, and mask with
  // settled_q only here to keep its fan-out small.
  assign pick_ok = link_ok && synced_q && !rs_active_q && !resync_start && !clear;
  // A HopID taken last cycle still shows a count until its restart lands,
  // so it is masked here rather than in nonzero_q, which keeps the pick off
  // the path into nonzero_q.
  assign add_candidates = nonzero_q & ~b_taken_q;
  assign add_pick = rr_first(add_candidates, add_above_q);

  logic       raise_ok;
  logic [2:0] raise_wait_q;
  logic [6:0] room_q;
  logic [6:0] b_room_q;
  logic       room_ok_q;
  logic       b_room_ok_q;
  logic       b_raise;

  // A raise stays out of the pick until the room allows one. The b stage
  // tells a raise from the grant, so no SET is picked right behind another,
  // and none in the cycle of a path change event, which keeps the target
  // and grant that the b stage reads at the values the pick saw.
  //
  // The first SET owed after a path change event goes out even without
  // room, carrying the grant it has. The buffer holds the bound of the
  // path from the event until a SET, and the cells under that bound may be
  // the very room that the raise waits for, so waiting could last for ever.
  assign set_candidates = set_pending_q & ~(raise_held_q & ~fresh_q);
  assign set_pick = rr_first(set_candidates, set_above_q);
  assign take_set_pick = pick_ok && settled_q && !pathev.valid && !(b_valid_q && b_set_q) &&
      (set_candidates != '0);

  // A RELEASE goes after the SETs, and yields to a waiting ADD every other
  // cycle. The ADD side of the choice reads flip-flops only, to keep it off
  // the ADD search. No RELEASE is picked while a SET is in the two stages
  // behind the pick, so a HopID due when its raise SET was picked is young
  // again before it can be picked.
  logic set_shown_q;
  logic release_block;

  always_ff @(posedge clk) begin
    if (rst || clear) set_shown_q <= 1'b0;
    else set_shown_q <= b_valid_q && b_set_q;
  end

  assign release_block = (b_valid_q && b_set_q) || set_shown_q;
  assign add_due = add_candidates != '0;
  assign add_turn = !due_any_q || b_rel_q || release_block;
  assign release_turn = due_any_q && !release_block && !(b_rel_q && add_due);
  assign take_rel_pick = pick_ok && !take_set_pick && release_turn;
  assign take_add_pick = pick_ok && !take_set_pick && add_turn && add_due;
  assign add_taken = take_add_pick ? add_pick : '0;

  // Room for raises, read a cycle late. The raises held back are kept as a
  // vector of flip-flops, so the pick does not start from one wide fan-out.
  assign raise_ok = (cret.room != '0) && !b_raise && (raise_wait_q <= 3'd1);

  always_ff @(posedge clk) begin
    if (rst || clear) begin
      raise_wait_q <= '0;
      raise_held_q <= '0;
    end else begin
      if (b_raise && b_room_ok_q) raise_wait_q <= RaiseWait;
      else if (raise_wait_q != '0) raise_wait_q <= raise_wait_q - 3'd1;
      raise_held_q <= raise_ok ? '0 : raise_next;
    end
  end

  always_ff @(posedge clk) begin
    if (rst || clear) begin
      fresh_q <= '0;
    end else begin
      fresh_q <= fresh_q & ~(take_set_pick ? set_pick : '0);
      if (owe_event) fresh_q[pathev.hopid] <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    room_q      <= cret.room;
    b_room_q    <= room_q;
    room_ok_q   <= raise_ok;
    b_room_ok_q <= room_ok_q;
  end

  always_ff @(posedge clk) begin
    if (rst || clear) begin
      b_valid_q <= 1'b0;
      b_set_q <= 1'b0;
      b_rel_q <= 1'b0;
      add_above_q <= '1;
      set_above_q <= '1;
    end else begin
      b_valid_q <= take_set_pick || take_add_pick || take_rel_pick;
      b_set_q   <= take_set_pick;
      b_rel_q   <= take_rel_pick;
      if (b_valid_q && b_set_q) set_above_q <= above_of(b_onehot_q);
      if (b_valid_q && !b_set_q && !b_rel_q) add_above_q <= above_of(b_onehot_q);
    end
  end

  // The pick is kept one-hot and encoded in the next stage, off the search
  always_ff @(posedge clk) begin
    b_onehot_q <= take_set_pick ? set_pick : release_turn ? rel_pick : add_pick;
  end

  always_ff @(posedge clk) begin
    if (rst || clear) b_taken_q <= '0;
    else b_taken_q <= add_taken;
  end

  assign b_hopid = encode(b_onehot_q);

  // Return counters
  logic [7:0] count_q  [NumHopIds];
  logic [7:0] b_count;

  // A SET carries its target, or as much of a raise as the room covers. A
  // RELEASE carries the count as it will stand when presented, with this
  // cycle's returns, since it does not restart the counter.
  logic [6:0] b_target;
  logic [7:0] b_reach;
  logic       b_short;
  logic [7:0] b_kept;

  always_comb begin
    logic [6:0] grant;
    logic [7:0] count;
    logic [8:0] kept;
    b_target = '0;
    grant = '0;
    count = '0;
    for (int h = 0; h < NumHopIds; h++) begin
      if (b_onehot_q[h]) begin
        b_target |= target[h];
        grant |= grant_q[h];
        count |= count_q[h];
      end
    end
    b_raise = b_valid_q && b_set_q && ((b_onehot_q & raise_q) != '0);
    b_reach = 8'(grant) + ((b_raise && b_room_ok_q) ? 8'(b_room_q) : 8'd0);
    b_short = b_reach < 8'(b_target);
    kept = 9'(count) + 9'(cret.deq_valid && cret.deq_hopid == b_hopid) +
        9'(cret.flush_valid && cret.flush_hopid == b_hopid) +
        9'(cret.drop_valid && cret.drop_hopid == b_hopid) +
        9'(own_drop_valid && own_drop_hopid == b_hopid);
    b_kept = kept[8] ? CountMax : kept[7:0];
    b_count = b_set_q ? (b_short ? b_reach : 8'(b_target)) : b_rel_q ? b_kept : count;
  end

  // A counter restarts when its count is taken by an ADD or when SYNC
  // samples the occupancy; this cycle's returns are kept either way.
  logic [7:0] count_next[NumHopIds];
  hop_vec_t inc_deq;
  hop_vec_t inc_flush;
  hop_vec_t inc_drop;
  hop_vec_t inc_own;
  hop_vec_t restart;

  always_comb begin
    inc_deq   = cret.deq_valid ? (hop_vec_t'(1) << cret.deq_hopid) : '0;
    inc_flush = cret.flush_valid ? (hop_vec_t'(1) << cret.flush_hopid) : '0;
    inc_drop  = cret.drop_valid ? (hop_vec_t'(1) << cret.drop_hopid) : '0;
    inc_own   = own_drop_valid ? (hop_vec_t'(1) << own_drop_hopid) : '0;
    restart   = b_taken_q | (rs_issue ? rs_onehot_q : '0);
    for (int h = 0; h < NumHopIds; h++) begin
      logic [8:0] sum;
      sum = (restart[h] ? 9'd0 : {1'b0, count_q[h]}) + 9'(inc_deq[h]) + 9'(inc_flush[h]) +
          9'(inc_drop[h]) + 9'(inc_own[h]);
      count_next[h] = sum[8] ? CountMax : sum[7:0];
    end
    count_next[0] = '0;
  end

  always_ff @(posedge clk) begin
    if (rst || clear || link.went_down) begin
      for (int h = 0; h < NumHopIds; h++) count_q[h] <= '0;
      nonzero_q <= '0;
    end else begin
      for (int h = 0; h < NumHopIds; h++) begin
        count_q[h]   <= count_next[h];
        nonzero_q[h] <= (count_next[h] != '0);
      end
    end
  end

  // Owed SETs. A SYNC settles the one of its HopID if it carries the
  // target, and a SET that covers only part of a raise owes the rest.
  hop_vec_t sync_onehot;
  hop_vec_t short_owed;

  assign sync_onehot = rs_issue ? rs_onehot_q : '0;
  assign short_owed  = (b_valid_q && b_set_q && b_short) ? b_onehot_q : '0;

  always_ff @(posedge clk) begin
    if (rst || clear) begin
      set_pending_q <= '0;
    end else begin
      set_pending_q <= (set_pending_q & ~(take_set_pick ? set_pick : '0) & ~sync_onehot) |
          (sync_onehot & raise_q) | short_owed;
      if (owe_event) set_pending_q[pathev.hopid] <= 1'b1;
    end
  end

  // Record register. The link port has a valid of its own, low for a
  // RELEASE, so no gate sits between the flip-flop and the port.
  logic crec_valid_q;

  always_ff @(posedge clk) begin
    if (rst || clear) begin
      rec_valid_q <= 1'b0;
      crec_valid_q <= 1'b0;
      rec_q <= '0;
    end else begin
      rec_valid_q <= 1'b0;
      crec_valid_q <= 1'b0;
      rec_q <= '0;
      if (!link_ok) begin
        rec_valid_q <= 1'b0;
      end else if (rs_active_q && rs_step_q == step_t'(SyncFirst)) begin
        rec_valid_q <= 1'b1;
        crec_valid_q <= 1'b1;
        rec_q <= '{op: CrecSharedSet, hopid: '0, count: PoolCells, held: '0};
      end else if (sync_valid_q) begin
        rec_valid_q <= 1'b1;
        crec_valid_q <= 1'b1;
        rec_q <= '{
            op: CrecSync,
            hopid: sync_hopid_q,
            count: 8'(sync_credits_q),
            held: cret.occ_count
        };
      end else if (rs_active_q && rs_step_q == step_t'(StepDone)) begin
        rec_valid_q <= 1'b1;
        crec_valid_q <= 1'b1;
        rec_q <= '{op: CrecSyncDone, hopid: '0, count: '0, held: '0};
      end else if (b_valid_q) begin
        rec_valid_q <= 1'b1;
        crec_valid_q <= !b_rel_q;
        rec_q <= '{
            op: b_set_q ? CrecSet : b_rel_q ? CrecRelease : CrecAdd,
            hopid: b_hopid,
            count: b_count,
            held: '0
        };
      end
    end
  end

  // The record leaves straight from its register, so one loaded in the last
  // working cycle still shows in the first cycle of link down or Recovery,
  // where the logical layer does not take it. Nothing is lost, because the
  // partner's sender clears its credit state on a drop, and the resync that
  // ends Recovery recounts every cell.
  assign crec.valid = crec_valid_q;
  assign crec.rec = rec_q;

  // The buffer keeps its allocation bound from the same records, and from
  // the RELEASEs
  assign cret.rec_valid = rec_valid_q;
  assign cret.rec = rec_q;

endmodule
