// Device tests of credits at link up and of path rewrites under load

  // Upstream loss, then port 0 up again with the partner's SHARED_SET offset
  // cycles after the first cycle in which p0_link_up is high. The partner
  // holds HopID 50 at allocation 2 and keeps every cell it gets, so the
  // router may send exactly two of four packets until a SET raises it.
  task automatic first_record_round(int offset, int hopid);
    int held;
    int want;
    int got;
    allow_loss_all();
    port_down(0);
    repeat (2) @(posedge clk);
    model.reset();
    cm_forget();
    forget_counts();
    repeat (400) @(posedge clk);
    forget_expected();

    lane0.grant(50, 2, 0);
    lane0.free_delay_min = 1000000;
    lane0.free_delay_max = 1000000;
    lane0.bring_up_at(offset);
    model.link_up[Up] = 1;
    wait_port_synced(0);
    wait_port_synced(1);
    wait_port_synced(2);
    enumerate();
    path_setup(Down1, hopid, Up, 50, 8, 1, 0, 0, 2);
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
    check_balance();
  endtask

  task automatic test_first_record();
    int offset;
    start_all();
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

  // Forty packets on HopID h of port 1 toward port 2, whose logical layer
  // takes one beat in three, and the entry rewritten from Output HopID x to
  // y 10 to 50 cycles after the first is queued
  task automatic rewrite_round(int round, inout int link_discards);
    lane_item items[$];
    int hopid;
    int old_hop;
    int new_hop;
    dws_t source_before;
    dws_t source_after;
    dws_t egress_before;
    dws_t egress_after;
    int delivered_before;
    int serials_before;
    int arrived;
    int nopath;
    int discards;
    int seen[int];
    hopid = 20 + round;
    old_hop = 40 + 2 * round;
    new_hop = old_hop + 1;
    path_setup(Down1, hopid, Down2, old_hop, 30, 1, 0, 0, 32);
    lane2.grant(new_hop, 32, 0);
    repeat (50) @(posedge clk);
    cfg_read(SpaceCounter, Down1, 0, 8, source_before);
    cfg_read(SpaceCounter, Down2, 0, 8, egress_before);
    delivered_before = delivered;
    serials_before = delivered_serials.size();
    rewrite_from = -1;
    rewrite_to = -1;

    for (int i = 0; i < 40; i++) begin
      lane_item item;
      item = new(data_pkt(4'h9, hopid, $urandom_range(256, 1)));
      items.push_back(item);
      lane1.send_item(item);
      data_in++;
    end
    fork
      begin
        repeat ($urandom_range(50, 10)) @(posedge clk);
        rewrite_from = cycle;
        path_setup(Down1, hopid, Down2, new_hop, 30, 1, 0, 0, 32);
        rewrite_to = cycle;
      end
      foreach (items[i]) begin
        while (!items[i].on_wire) @(posedge clk);
        expect_rewritten(items[i], Down1, Down2, old_hop, new_hop);
      end
    join
    drain();

    // Every packet delivered once or counted as NoPath at the source
    cfg_read(SpaceCounter, Down1, 0, 8, source_after);
    cfg_read(SpaceCounter, Down2, 0, 8, egress_after);
    if (source_after.size() != 8 || egress_after.size() != 8 || source_before.size() != 8 ||
        egress_before.size() != 8) begin
      fail($sformatf("rewrite round %0d: counters could not be read", round));
      return;
    end
    arrived = delivered - delivered_before;
    nopath = source_after[CntNoPath] - source_before[CntNoPath];
    discards = egress_after[CntLinkDiscard] - egress_before[CntLinkDiscard];
    link_discards += discards;
    $display("rewrite: round %0d, HopID %0d moved from %0d to %0d at cycle %0d (response at %0d): %0d delivered, %0d NoPath at adapter 3, %0d LinkDiscard at adapter 5",
             round, hopid, old_hop, new_hop, rewrite_from, rewrite_to, arrived, nopath, discards);
    check(arrived + nopath == 40, $sformatf(
          "rewrite round %0d: 40 packets in, %0d delivered and %0d counted NoPath at adapter 3",
          round, arrived, nopath));
    check(discards == 0, $sformatf(
          "rewrite round %0d: %0d packets counted LinkDiscard at adapter 5, whose link stayed up",
          round, discards));
    for (int i = serials_before; i < delivered_serials.size(); i++) begin
      check(!seen.exists(delivered_serials[i]), $sformatf(
            "rewrite round %0d: packet %0d delivered twice", round, delivered_serials[i]));
      seen[delivered_serials[i]] = 1;
    end
    path_remove(Down1, hopid);
    repeat (50) @(posedge clk);
  endtask

  task automatic test_rewrite_load();
    int link_discards;
    int rounds;
    if (!$value$plusargs("rounds=%d", rounds)) rounds = 30;
    start_all();
    link_discards = 0;
    lane1.full_rate = 1;
    lane2.ready_percent = 33;
    for (int round = 0; round < rounds; round++) rewrite_round(round, link_discards);
    lane1.full_rate = 0;
    lane2.ready_percent = 100;
    $display("rewrite: %0d LinkDiscard at adapter 5 over %0d rounds", link_discards, rounds);
    check_balance();
  endtask

  // Path Credits Allocated lowered from 8 to 1 while the partner waits for
  // credit. The next hop grants nothing, so the path's packets stay queued
  // at adapter 3 until the rewrite flushes them. The partner then sends
  // within the credit it holds, and none of that may be dropped for room.
  task automatic test_pca_drop();
    dws_t counts_before;
    dws_t counts_after;
    int overflow;
    start_all();
    path_setup(Down1, 10, Down2, 30, 8, 1, 0, 0, 0);
    repeat (200) @(posedge clk);
    cfg_read(SpaceCounter, Down1, 0, 8, counts_before);
    for (int i = 0; i < 8; i++) lane_send(1, data_pkt(4'h9, 10, 16));
    while (!lane1.idle()) @(posedge clk);
    repeat (200) @(posedge clk);

    // Queued packets may be flushed; what the partner sends after must arrive
    allow_loss_all();
    for (int i = 0; i < 22; i++) lane_send(1, data_pkt(4'h9, 10, 16));
    repeat (100) @(posedge clk);
    check(lane1.send_q.size() == 22, $sformatf("the partner sent %0d packets on an allocation of 8",
                                               30 - lane1.send_q.size()));
    path_setup(Down1, 10, Down2, 30, 1, 1, 0, 0, 0);
    repeat (600) @(posedge clk);
    cfg_read(SpaceCounter, Down1, 0, 8, counts_after);
    if (counts_before.size() != 8 || counts_after.size() != 8) begin
      fail("counters of adapter 3 could not be read");
      return;
    end
    overflow = counts_after[CntOverflow] - counts_before[CntOverflow];
    $display("pca_drop: %0d NoPath and %0d Overflow at adapter 3 after the rewrite, the partner's credit %0d of %0d",
             counts_after[CntNoPath] - counts_before[CntNoPath], overflow,
             lane1.tx_credit.credit[10], lane1.tx_credit.alloc[10]);
    check(overflow == 0, $sformatf(
          "%0d packets the partner sent within its credit were dropped as Overflow", overflow));

    // The next hop grants: everything queued leaves and the credits settle
    lane2.grant(30, 8, 0);
    drain();
    repeat (100) @(posedge clk);
    check(lane1.tx_credit.alloc[10] == 1 && lane1.tx_credit.credit[10] == 1, $sformatf(
          "the partner ends with credit %0d and allocation %0d for HopID 10, expected 1 and 1",
          lane1.tx_credit.credit[10], lane1.tx_credit.alloc[10]));
    check_balance();
  endtask

  // First receive start on port 1 and first transmit start presented on
  // port 2 since the watch was armed
  bit ese_watch = 0;
  longint ese_rx_sop = -1;
  longint ese_tx_sop = -1;

  always @(posedge clk) begin
    if (!rst && ese_watch) begin
      if (ese_rx_sop < 0 && p1_rx_valid && p1_rx_sop) ese_rx_sop = cycle;
      if (ese_tx_sop < 0 && p2_tx_valid && p2_tx_sop) ese_tx_sop = cycle;
    end
  end

  function automatic void ese_watch_arm();
    ese_rx_sop = -1;
    ese_tx_sop = -1;
    ese_watch  = 1;
  endfunction

  // An ESE path granted one cell at the partner, which keeps every cell it
  // gets. Two 200-byte packets arrive back to back, one for the dedicated
  // cell and one for the pool, and port 2 enters Link Recovery for 5 cycles
  // from +lead cycles before the first beat would be presented (the idle
  // latency is measured first). After the resync the router may send
  // exactly the one dedicated and 32 shared cells in all.
  task automatic test_ese_recovery();
    int lead;
    int latency;
    int held;
    int got;
    if (!$value$plusargs("lead=%d", lead)) lead = 1;
    start_all();
    lane1.full_rate = 1;
    lane1.gap_percent = 0;
    path_setup(Down1, 10, Down2, 60, 8, 1, 0, 1, 1, 1);
    repeat (50) @(posedge clk);

    // Idle latency from the receive start to the first transmit beat
    ese_watch_arm();
    lane_send(1, data_pkt(4'h9, 10, 200));
    drain();
    latency = int'(ese_tx_sop - ese_rx_sop);
    check(ese_rx_sop >= 0 && ese_tx_sop > ese_rx_sop && latency > lead + 1, $sformatf(
          "idle latency of the ESE path measured as %0d cycles", latency));

    lane2.free_delay_min = 1000000;
    lane2.free_delay_max = 1000000;
    lane2.recovery_cycles = 5;
    held = lane2.rx_occ[60];
    ese_watch_arm();
    lane_send(1, data_pkt(4'h9, 10, 200));
    lane_send(1, data_pkt(4'h9, 10, 200));
    do @(negedge clk); while (ese_rx_sop < 0);
    repeat (latency - lead - 1) @(negedge clk);
    lane2.recover_now();
    ese_watch = 0;
    $display("ese_recovery: receive start at cycle %0d, Link Recovery from cycle %0d, idle latency %0d",
             ese_rx_sop, lane2.recovery_log[lane2.recovery_log.size()-1], latency);
    wait_port_synced(2);

    // With every cell kept, the dedicated cell and the pool and no more
    for (int i = 0; i < 38; i++) lane_send(1, data_pkt(4'h9, 10, 200));
    repeat (2000) @(posedge clk);
    got = lane2.rx_occ[60] - held;
    $display("ese_recovery: %0d packets reached the partner, which keeps every cell", got);
    check(got == 1 + lane2.pool, $sformatf(
          "%0d packets left port 2 on one dedicated cell and a pool of %0d, all kept by the partner",
          got, lane2.pool));

    // Cells back: the rest follows and every credit comes home
    lane2.free_delay_min = 4;
    lane2.free_delay_max = 12;
    lane2.free_all_now();
    drain();
    check_balance();
  endtask

  task automatic run_rewrite_test(string name);
    case (name)
      "first_record": test_first_record();
      "rewrite_load": test_rewrite_load();
      "pca_drop": test_pca_drop();
      "ese_recovery": test_ese_recovery();
      default: fail($sformatf("no test called %s", name));
    endcase
  endtask
