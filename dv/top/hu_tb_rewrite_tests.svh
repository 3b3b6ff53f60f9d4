// Host tests of credits at link up and of path rewrites under load

  // The partner holds HopID 50 at allocation 2 and keeps every cell it
  // gets, so the router may send exactly two of four packets until a SET
  // raises the allocation. SHARED_SET comes offset cycles after the first
  // cycle in which p0_link_up is high.
  task automatic first_record_round(int offset, int hopid);
    int held;
    int want;
    int got;
    forgive_all();
    lane0.take_down();
    model.unplug(Port0);
    repeat (300) @(posedge clk);
    lane0.grant(50, 2, 0);
    lane0.free_delay_min = 1000000;
    lane0.free_delay_max = 1000000;
    lane0.bring_up_at(offset);
    model.link_up[Port0] = 1;
    wait_synced();
    path_setup(Port1, hopid, Port0, 50, 8, 1, 0, 0, 2);
    repeat (50) @(posedge clk);

    held = lane0.rx_occ[50];
    for (int i = 0; i < 4; i++) lane_send(1, data_pkt(4'h9, hopid, 64));
    repeat (800) @(posedge clk);
    want = lane0.rx_alloc[50] - held;
    got = lane0.rx_occ[50] - held;
    $display("first_record: SHARED_SET %0d cycles after link up, %0d of 4 packets left port 0 on an allocation of %0d",
             offset, got, lane0.rx_alloc[50]);
    check(got == want, $sformatf(
          "SHARED_SET %0d cycles after link up: %0d packets left port 0, the partner's allocation lets %0d",
          offset, got, want));

    // A raised allocation lets the other two go
    lane0.grant(50, 4, 0);
    repeat (400) @(posedge clk);
    got = lane0.rx_occ[50] - held;
    check(got == 4, $sformatf(
          "SHARED_SET %0d cycles after link up: %0d of 4 packets left port 0 after SET(50, 4)",
          offset, got));

    // Cells back
    lane0.free_delay_min = 4;
    lane0.free_delay_max = 12;
    lane0.free_all_now();
    drain();
    path_remove(Port1, hopid);
    repeat (50) @(posedge clk);
  endtask

  task automatic test_first_record();
    int offset;
    if ($value$plusargs("offset=%d", offset)) first_record_round(offset, 20);
    else for (int k = 0; k < 4; k++) first_record_round(k, 20 + k);
  endtask

  // A packet of the rewritten path may leave on the old Output HopID or be
  // flushed if it started before the rewrite was issued, and must leave on
  // the new one if it started after the response. In between, either.
  longint rewrite_from = -1;
  longint rewrite_to = -1;

  function automatic void expect_copy(ref_pkt packet, int in_adp, int out_adp, int hopid,
                                      bit may_drop);
    ref_pkt out;
    out = packet.copy();
    out.source = packet;
    out.hopid = 7'(hopid);
    out.in_adp = in_adp;
    out.in_hopid = packet.hopid;
    out.may_drop = may_drop;
    expect_at(out_adp, out);
  endfunction

  function automatic void expect_rewritten(lane_item item, int in_adp, int out_adp, int old_hop,
                                           int new_hop);
    bit early;
    bit late;
    early = rewrite_from < 0 || item.start_cycle < rewrite_from;
    late = rewrite_to >= 0 && item.start_cycle > rewrite_to + 2;
    if (!late) expect_copy(item.packet, in_adp, out_adp, old_hop, 1);
    if (!early) expect_copy(item.packet, in_adp, out_adp, new_hop, !late);
  endfunction

  // Forty packets on HopID h of port 0 toward port 1, whose logical layer
  // takes one beat in three, and the entry rewritten from Output HopID x to
  // y 10 to 50 cycles after the first is queued
  task automatic rewrite_round(int round, inout int link_discards);
    lane_item items[$];
    int hopid;
    int old_hop;
    int new_hop;
    int source_before[8];
    int source_after[8];
    int egress_before[8];
    int egress_after[8];
    int delivered_before;
    int serials_before;
    int arrived;
    int nopath;
    int discards;
    int seen[int];
    hopid = 20 + round;
    old_hop = 40 + 2 * round;
    new_hop = old_hop + 1;
    path_setup(Port0, hopid, Port1, old_hop, 30, 1, 0, 0, 32);
    lane1.grant(new_hop, 32, 0);
    repeat (50) @(posedge clk);
    read_counters(Port0, source_before);
    read_counters(Port1, egress_before);
    delivered_before = delivered;
    serials_before = delivered_serials.size();
    rewrite_from = -1;
    rewrite_to = -1;

    for (int i = 0; i < 40; i++) begin
      lane_item item;
      item = new(data_pkt(4'h9, hopid, $urandom_range(256, 1)));
      items.push_back(item);
      lane0.send_item(item);
    end
    fork
      begin
        repeat ($urandom_range(50, 10)) @(posedge clk);
        rewrite_from = cycle;
        path_setup(Port0, hopid, Port1, new_hop, 30, 1, 0, 0, 32);
        rewrite_to = cycle;
      end
      foreach (items[i]) begin
        while (!items[i].on_wire) @(posedge clk);
        expect_rewritten(items[i], Port0, Port1, old_hop, new_hop);
        lane_in++;
      end
    join
    drain();

    // Every packet delivered once or counted as NoPath at the source
    read_counters(Port0, source_after);
    read_counters(Port1, egress_after);
    arrived = delivered - delivered_before;
    nopath = source_after[CntNoPath] - source_before[CntNoPath];
    discards = egress_after[CntLinkDiscard] - egress_before[CntLinkDiscard];
    link_discards += discards;
    $display("rewrite: round %0d, HopID %0d moved from %0d to %0d at cycle %0d (response at %0d): %0d delivered, %0d NoPath at adapter 1, %0d LinkDiscard at adapter 3",
             round, hopid, old_hop, new_hop, rewrite_from, rewrite_to, arrived, nopath, discards);
    check(arrived + nopath == 40, $sformatf(
          "rewrite round %0d: 40 packets in, %0d delivered and %0d counted NoPath at adapter 1",
          round, arrived, nopath));
    check(discards == 0, $sformatf(
          "rewrite round %0d: %0d packets counted LinkDiscard at adapter 3, whose link stayed up",
          round, discards));
    for (int i = serials_before; i < delivered_serials.size(); i++) begin
      check(!seen.exists(delivered_serials[i]), $sformatf(
            "rewrite round %0d: packet %0d delivered twice", round, delivered_serials[i]));
      seen[delivered_serials[i]] = 1;
    end
    path_remove(Port0, hopid);
    repeat (50) @(posedge clk);
  endtask

  task automatic test_rewrite_load();
    int link_discards;
    int rounds;
    if (!$value$plusargs("rounds=%d", rounds)) rounds = 30;
    link_discards = 0;
    lane0.full_rate = 1;
    lane1.ready_percent = 33;
    for (int round = 0; round < rounds; round++) rewrite_round(round, link_discards);
    lane0.full_rate = 0;
    lane1.ready_percent = 100;
    $display("rewrite: %0d LinkDiscard at adapter 3 over %0d rounds", link_discards, rounds);
  endtask

  // Path Credits Allocated lowered from 8 to 1 while the partner waits for
  // credit. The next hop grants nothing, so the path's packets stay queued
  // at adapter 1 until the rewrite flushes them. The partner then sends
  // within the credit it holds, and none of that may be dropped for room.
  task automatic test_pca_drop();
    int counts_before[8];
    int counts_after[8];
    int overflow;
    path_setup(Port0, 10, Port1, 30, 8, 1, 0, 0, 0);
    repeat (200) @(posedge clk);
    read_counters(Port0, counts_before);
    for (int i = 0; i < 30; i++) lane_send(0, data_pkt(4'h9, 10, 16));
    while (lane0.send_q.size() > 22) @(posedge clk);
    repeat (200) @(posedge clk);
    check(lane0.send_q.size() == 22, $sformatf(
          "the partner sent %0d packets on an allocation of 8", 30 - lane0.send_q.size()));

    // Queued packets may be flushed; what the partner sends after must arrive
    forgive_all();
    path_setup(Port0, 10, Port1, 30, 1, 1, 0, 0, 0);
    repeat (600) @(posedge clk);
    read_counters(Port0, counts_after);
    overflow = counts_after[CntOverflow] - counts_before[CntOverflow];
    $display("pca_drop: %0d NoPath and %0d Overflow at adapter 1 after the rewrite, the partner's credit %0d of %0d",
             counts_after[CntNoPath] - counts_before[CntNoPath], overflow, lane0.tx_credit.credit[10],
             lane0.tx_credit.alloc[10]);
    check(overflow == 0, $sformatf(
          "%0d packets the partner sent within its credit were dropped as Overflow", overflow));

    // The next hop grants: everything queued leaves and the credits settle
    lane1.grant(30, 8, 0);
    drain();
    repeat (100) @(posedge clk);
    check(lane0.tx_credit.alloc[10] == 1 && lane0.tx_credit.credit[10] == 1, $sformatf(
          "the partner ends with credit %0d and allocation %0d for HopID 10, expected 1 and 1",
          lane0.tx_credit.credit[10], lane0.tx_credit.alloc[10]));
  endtask

  // First receive start on port 0 and first transmit start presented on
  // port 1 since the watch was armed
  bit ese_watch = 0;
  longint ese_rx_sop = -1;
  longint ese_tx_sop = -1;

  always @(posedge clk) begin
    if (!rst && ese_watch) begin
      if (ese_rx_sop < 0 && p0_rx_valid && p0_rx_sop) ese_rx_sop = cycle;
      if (ese_tx_sop < 0 && p1_tx_valid && p1_tx_sop) ese_tx_sop = cycle;
    end
  end

  function automatic void ese_watch_arm();
    ese_rx_sop = -1;
    ese_tx_sop = -1;
    ese_watch  = 1;
  endfunction

  // An ESE path granted one cell at the partner, which keeps every cell it
  // gets. Two 200-byte packets are queued at once, one for the dedicated
  // cell and one for the pool, and port 1 enters Link Recovery for 5 cycles
  // from +lead cycles before the first beat would be presented (the idle
  // latency is measured first). After the resync the router may send
  // exactly the one dedicated and 32 shared cells in all.
  task automatic test_ese_recovery();
    int lead;
    int latency;
    int held;
    int got;
    if (!$value$plusargs("lead=%d", lead)) lead = 1;
    lane0.full_rate = 1;
    lane0.gap_percent = 0;
    path_setup(Port0, 10, Port1, 60, 8, 1, 0, 1, 1);
    lane1.grant(60, 1, 1);
    repeat (50) @(posedge clk);

    // Idle latency from the receive start to the first transmit beat
    ese_watch_arm();
    lane_send(0, data_pkt(4'h9, 10, 200));
    drain();
    latency = int'(ese_tx_sop - ese_rx_sop);
    check(ese_rx_sop >= 0 && ese_tx_sop > ese_rx_sop && latency > lead + 1, $sformatf(
          "idle latency of the ESE path measured as %0d cycles", latency));

    lane1.free_delay_min = 1000000;
    lane1.free_delay_max = 1000000;
    lane1.recovery_cycles = 5;
    held = lane1.rx_occ[60];
    ese_watch_arm();
    lane_send(0, data_pkt(4'h9, 10, 200));
    lane_send(0, data_pkt(4'h9, 10, 200));
    do @(negedge clk); while (ese_rx_sop < 0);
    repeat (latency - lead - 1) @(negedge clk);
    lane1.recover_now();
    ese_watch = 0;
    $display("ese_recovery: receive start at cycle %0d, Link Recovery from cycle %0d, idle latency %0d",
             ese_rx_sop, lane1.recovery_log[lane1.recovery_log.size()-1], latency);
    wait_synced();

    // With every cell kept, the dedicated cell and the pool and no more
    for (int i = 0; i < 38; i++) lane_send(0, data_pkt(4'h9, 10, 200));
    repeat (2000) @(posedge clk);
    got = lane1.rx_occ[60] - held;
    $display("ese_recovery: %0d packets reached the partner, which keeps every cell", got);
    check(got == 1 + lane1.pool, $sformatf(
          "%0d packets left port 1 on one dedicated cell and a pool of %0d, all kept by the partner",
          got, lane1.pool));

    // Cells back: the rest follows and every credit comes home
    lane1.free_delay_min = 4;
    lane1.free_delay_max = 12;
    lane1.free_all_now();
    drain();
  endtask

  // Committed cells of port 0's receiver, counted from the records that
  // its partner takes
  ref_commit_watch commit_watch;

  function automatic void watch_start();
    commit_watch = new();
    commit_watch.start(lane0.tx_credit);
    lane0.commit_watch = commit_watch;
  endfunction

  function automatic int queued(int hopid);
    int count;
    count = 0;
    foreach (lane0.send_q[i]) if (lane0.send_q[i].packet.hopid == hopid) count++;
    return count;
  endfunction

  // The first count packets still expected on one output stream may be lost
  function automatic void forgive_first(int out_adp, int hopid, int count);
    int key;
    take_starts();
    key = out_adp * 128 + hopid;
    if (!expected.exists(key)) return;
    for (int i = 0; i < expected[key].size() && i < count; i++) expected[key][i].may_drop = 1;
  endfunction

  function automatic void check_partner(int hopid, int alloc, string when);
    check(lane0.tx_credit.alloc[hopid] == alloc && lane0.tx_credit.credit[hopid] == alloc,
          $sformatf("%s: the partner holds credit %0d of allocation %0d on HopID %0d, expected %0d of %0d",
                    when, lane0.tx_credit.credit[hopid], lane0.tx_credit.alloc[hopid], hopid, alloc,
                    alloc));
  endfunction

  function automatic void check_watch(string name);
    $display("%s: committed cells peaked at %0d", name, commit_watch.peak);
    check(commit_watch.errors == 0, $sformatf("%0d records left the commitment above %0d, first %s",
                                              commit_watch.errors, LaneDedicated,
                                              commit_watch.first_error));
  endfunction

  // Port 0 (A) leads to port 1 (D), whose partner grants nothing on Output
  // HopIDs 60 to 62 until the end, so every packet stays in A's store.
  // HopIDs 11 (PCA 84, ISE) and 10 (PCA 8) commit all 92 cells and the
  // partner fills them and the pool. Rewriting 10 to PCA 1 flushes its 8
  // cells, and the partner may fill them again on its old allocation, so a
  // new HopID 12 with PCA 7 gets no credit until those cells come home.
  task automatic test_pca_reuse();
    int base[8];
    int counts[8];
    int resent;
    lane0.per_path_queues = 1;
    lane0.send_shared[11] = 1;
    path_setup(Port0, 11, Port1, 61, 84, 1, 1, 0, 0);
    path_setup(Port0, 10, Port1, 60, 8, 1, 0, 0, 0);
    repeat (200) @(posedge clk);
    check_partner(11, 84, "setup");
    check_partner(10, 8, "setup");
    read_counters(Port0, base);

    // Every dedicated cell and the pool filled, 12 packets held back
    for (int i = 0; i < 116; i++) lane_send(0, data_pkt(4'h9, 11, 16));
    for (int i = 0; i < 20; i++) lane_send(0, data_pkt(4'h9, 10, 16));
    for (int waited = 0; waited < 4000 && lane0.send_q.size() > 12; waited++) @(posedge clk);
    repeat (200) @(posedge clk);
    check(queued(11) == 0 && queued(10) == 12 && lane0.tx_credit.credit[11] == -32 &&
          lane0.tx_credit.credit[10] == 0 && lane0.tx_credit.shared == 0, $sformatf(
          "fill: %0d and %0d packets of HopIDs 11 and 10 held, credits %0d and %0d, shared %0d",
          queued(11), queued(10), lane0.tx_credit.credit[11], lane0.tx_credit.credit[10],
          lane0.tx_credit.shared));

    // PCA 1 for HopID 10: its 8 cells come back by ADD ahead of SET(10, 1)
    forgive_first(Port1, 60, 8);
    watch_start();
    commit_watch.change(10, 0);
    path_setup(Port0, 10, Port1, 60, 1, 1, 0, 0, 0);
    repeat (600) @(posedge clk);
    resent = 12 - queued(10);
    read_counters(Port0, counts);
    $display("pca_reuse: %0d cells of HopID 10 returned ahead of SET(10, %0d), %0d packets sent again on the old allocation",
             commit_watch.adds_held[10], commit_watch.granted[10], resent);
    check(commit_watch.adds_held[10] == 8 && commit_watch.sets[10] == 1 &&
          commit_watch.granted[10] == 1, $sformatf(
          "rewrite: ADDs of %0d cells of HopID 10 ahead of %0d SETs, the last SET(10, %0d)",
          commit_watch.adds_held[10], commit_watch.sets[10], commit_watch.granted[10]));
    check(counts[CntNoPath] - base[CntNoPath] == 8, $sformatf(
          "rewrite: %0d packets counted NoPath at adapter 1, the flush holds 8",
          counts[CntNoPath] - base[CntNoPath]));
    check(lane0.tx_credit.alloc[10] == 1 && lane0.tx_credit.credit[10] == 1 - resent, $sformatf(
          "rewrite: the partner holds credit %0d of allocation %0d on HopID 10 with %0d sent",
          lane0.tx_credit.credit[10], lane0.tx_credit.alloc[10], resent));

    // HopID 12 finds no room
    commit_watch.change(12, 0);
    path_setup(Port0, 12, Port1, 62, 7, 1, 0, 0, 0);
    for (int i = 0; i < 7; i++) lane_send(0, data_pkt(4'h9, 12, 16));
    repeat (800) @(posedge clk);
    read_counters(Port0, counts);
    check(counts[CntOverflow] == base[CntOverflow], $sformatf(
          "%0d packets dropped as Overflow at adapter 1", counts[CntOverflow] - base[CntOverflow]));
    check(lane0.tx_credit.alloc[12] == 0 && queued(12) == 7, $sformatf(
          "with no room the partner has allocation %0d on HopID 12 and sent %0d of 7 packets",
          lane0.tx_credit.alloc[12], 7 - queued(12)));

    // D grants: everything drains and SET(12, 7) follows the returns of HopID 10
    lane1.grant(60, 8, 0);
    lane1.grant(61, 16, 0);
    lane1.grant(62, 8, 0);
    drain();
    repeat (200) @(posedge clk);
    lane0.commit_watch = null;
    read_counters(Port0, counts);
    $display("pca_reuse: HopID 12 granted in %0d SETs", commit_watch.sets[12]);
    check(counts[CntOverflow] == base[CntOverflow] && counts[CntNoPath] - base[CntNoPath] == 8,
          $sformatf("end: %0d Overflow and %0d NoPath at adapter 1, expected 0 and 8",
                    counts[CntOverflow] - base[CntOverflow], counts[CntNoPath] - base[CntNoPath]));
    check_watch("pca_reuse");
    check_partner(10, 1, "end");
    check_partner(11, 84, "end");
    check_partner(12, 7, "end");
  endtask

  // HopIDs 22 (PCA 52) and 20 (PCA 40) of port 0 commit all 92 cells, and
  // the partner sends nothing on 20. Removing 20 gives its cells back with
  // SET(20, 0), so a new HopID 21 with PCA 40 is granted all 40 at once.
  task automatic test_remove_reuse();
    path_setup(Port0, 22, Port1, 72, 52, 1, 0, 0, 16);
    path_setup(Port0, 20, Port1, 70, 40, 1, 0, 0, 16);
    repeat (200) @(posedge clk);
    check_partner(22, 52, "setup");
    check_partner(20, 40, "setup");

    watch_start();
    commit_watch.change(20, 1);
    path_remove(Port0, 20);
    repeat (300) @(posedge clk);
    check(commit_watch.sets[20] == 1 && commit_watch.granted[20] == 0, $sformatf(
          "removal: %0d SETs of HopID 20, the last of %0d", commit_watch.sets[20],
          commit_watch.granted[20]));
    check_partner(20, 0, "removal");

    commit_watch.change(21, 0);
    path_setup(Port0, 21, Port1, 71, 40, 1, 0, 0, 16);
    repeat (300) @(posedge clk);
    check(commit_watch.sets[21] == 1, $sformatf("setup: HopID 21 granted in %0d SETs",
                                                commit_watch.sets[21]));
    check_partner(21, 40, "setup of 21");

    for (int i = 0; i < 40; i++) lane_send(0, data_pkt(4'h9, 21, $urandom_range(256, 1)));
    drain();
    repeat (200) @(posedge clk);
    lane0.commit_watch = null;
    check_watch("remove_reuse");
    check_partner(20, 0, "end");
    check_partner(21, 40, "end");
    check_partner(22, 52, "end");
  endtask

  // HopIDs 32 (PCA 52) and 30 (PCA 40) of port 0 commit all 92 cells, and
  // port 1's partner takes every packet at once. The partner sends 20
  // packets on 32 and nothing on 30, and the CM cuts 30 to PCA 10, which
  // leaves its old 40 cells committed until the receiver releases them.
  // cut_at is the cycle of SET(30, 10).
  task automatic cut_unused(output longint cut_at, output int base[8]);
    path_setup(Port0, 32, Port1, 82, 52, 1, 0, 0, 60);
    path_setup(Port0, 30, Port1, 80, 40, 1, 0, 0, 60);
    repeat (200) @(posedge clk);
    check_partner(32, 52, "setup");
    check_partner(30, 40, "setup");
    for (int i = 0; i < 20; i++) lane_send(0, data_pkt(4'h9, 32, $urandom_range(256, 1)));
    drain();
    check_partner(32, 52, "traffic on 32");
    read_counters(Port0, base);

    watch_start();
    commit_watch.change(30, 0);
    path_setup(Port0, 30, Port1, 80, 10, 1, 0, 0, 60);
    for (int waited = 0; waited < 1000 && commit_watch.sets[30] == 0; waited++) @(posedge clk);
    cut_at = commit_watch.granted_at[30];
    check(commit_watch.sets[30] == 1 && commit_watch.granted[30] == 10, $sformatf(
          "cut: %0d SETs of HopID 30, the last of %0d", commit_watch.sets[30],
          commit_watch.granted[30]));
  endtask

  // HopID 31 with PCA 30 needs the cells that the cut leaves unused, and
  // the partner has 30 packets ready for it
  task automatic setup_on_cut(output int delivered_before);
    delivered_before = delivered;
    commit_watch.change(31, 0);
    path_setup(Port0, 31, Port1, 81, 30, 1, 0, 0, 60);
    for (int i = 0; i < 30; i++) lane_send(0, data_pkt(4'h9, 31, $urandom_range(256, 1)));
  endtask

  // HopID 31 gets its 30 cells from the release of HopID 30, which comes
  // an epoch or more after from, the last SET or SYNC of 30, and within the
  // release limit and ReleasePerSet cycles for every SET presented before
  // it. The release is not seen on the link, but it comes RaiseLag cycles
  // or more before the first credit of 31, so only the SETs ahead of that
  // are counted. The parts in which SET(31) goes out are not given, so
  // only the first credit, the last value and its cycle are checked.
  task automatic wait_release(string name, longint from);
    longint latest;
    longint release_by;
    int sets_ahead;
    forever begin
      release_by = (commit_watch.first_credit_at[31] < 0) ? cycle + 1 :
          commit_watch.first_credit_at[31] - RaiseLag;
      sets_ahead = commit_watch.sets_between(from, release_by);
      latest = from + ReleaseLimit + ReleasePerSet * sets_ahead + RaiseLag;
      if (commit_watch.granted[31] == 30 || cycle > latest + 100) break;
      @(posedge clk);
    end
    $display("%s: %0d SETs presented after HopID 30 was last granted and before its release could act",
             name, sets_ahead);
    $display("%s: HopID 30 last granted at cycle %0d, HopID 31 first credited at %0d and last granted %0d at %0d in %0d SETs",
             name, from, commit_watch.first_credit_at[31], commit_watch.granted[31],
             commit_watch.granted_at[31], commit_watch.sets[31]);
    check(commit_watch.first_credit_at[31] < 0 ||
          commit_watch.first_credit_at[31] >= from + ReleaseEpoch, $sformatf(
          "HopID 31 first credited at cycle %0d, %0d cycles after HopID 30 was last granted, before its cells could be released",
          commit_watch.first_credit_at[31], commit_watch.first_credit_at[31] - from));
    check(commit_watch.granted[31] == 30 && commit_watch.granted_at[31] <= latest, $sformatf(
          "HopID 31 last granted %0d at cycle %0d, expected 30 by cycle %0d",
          commit_watch.granted[31], commit_watch.granted_at[31], latest));
  endtask

  // Every packet of 31 delivered and nothing dropped
  task automatic end_of_cut(string name, int base[8], int delivered_before);
    int counts[8];
    drain();
    lane0.commit_watch = null;
    read_counters(Port0, counts);
    check(delivered - delivered_before == 30, $sformatf(
          "%0d of the 30 packets of HopID 31 delivered", delivered - delivered_before));
    check(counts[CntOverflow] == base[CntOverflow] && counts[CntNoPath] == base[CntNoPath],
          $sformatf("%0d Overflow and %0d NoPath at adapter 1 after the cut, expected none",
                    counts[CntOverflow] - base[CntOverflow], counts[CntNoPath] - base[CntNoPath]));
    check_watch(name);
    check_partner(30, 10, "end");
    check_partner(31, 30, "end");
    check_partner(32, 52, "end");
  endtask

  task automatic test_cut_wait();
    int base[8];
    int delivered_before;
    longint cut_at;
    cut_unused(cut_at, base);
    setup_on_cut(delivered_before);
    wait_release("cut_wait", cut_at);
    end_of_cut("cut_wait", base, delivered_before);
  endtask

  // The same cut, with port 0 in Link Recovery 1,000 cycles after
  // SET(30, 10). The resync does not lower B(30), and the release waits an
  // epoch from SYNC(30, 10), so HopID 31 is granted no sooner than that.
  task automatic test_cut_release_recovery();
    int base[8];
    int delivered_before;
    longint cut_at;
    longint sync_at;
    cut_unused(cut_at, base);
    setup_on_cut(delivered_before);
    while (cycle < cut_at + 999) @(posedge clk);
    lane0.recover();
    wait_synced();
    sync_at = commit_watch.granted_at[30];
    $display("cut_release_recovery: SET(30, 10) at cycle %0d, Link Recovery from %0d, SYNC(30) at %0d",
             cut_at, lane0.recovery_log[lane0.recovery_log.size()-1], sync_at);
    check(commit_watch.syncs[30] == 1 && commit_watch.syncs[31] == 1 &&
          commit_watch.syncs[32] == 1 && commit_watch.granted[30] == 10 &&
          commit_watch.granted[31] == 0 && commit_watch.granted[32] == 52, $sformatf(
          "resync: %0d, %0d and %0d SYNCs of HopIDs 30 to 32 give %0d, %0d and %0d, expected one each of 10, 0 and 52",
          commit_watch.syncs[30], commit_watch.syncs[31], commit_watch.syncs[32],
          commit_watch.granted[30], commit_watch.granted[31], commit_watch.granted[32]));
    wait_release("cut_release_recovery", sync_at);
    end_of_cut("cut_release_recovery", base, delivered_before);
  endtask

  function automatic bit rewrite_test_named(string name);
    return name inside {"first_record", "rewrite_load", "pca_drop", "ese_recovery", "pca_reuse",
                        "remove_reuse", "cut_wait", "cut_release_recovery"};
  endfunction

  task automatic run_rewrite_test(string name);
    case (name)
      "first_record": begin
        balance_enabled = 1;
        test_first_record();
      end
      "rewrite_load": begin
        balance_enabled = 1;
        test_rewrite_load();
      end
      "pca_drop": begin
        balance_enabled = 1;
        test_pca_drop();
      end
      "ese_recovery": begin
        balance_enabled = 1;
        test_ese_recovery();
      end
      "pca_reuse": begin
        balance_enabled = 1;
        test_pca_reuse();
      end
      "remove_reuse": begin
        balance_enabled = 1;
        test_remove_reuse();
      end
      "cut_wait": begin
        balance_enabled = 1;
        test_cut_wait();
      end
      "cut_release_recovery": begin
        balance_enabled = 1;
        test_cut_release_recovery();
      end
      default: fail($sformatf("no test named %s", name));
    endcase
  endtask
