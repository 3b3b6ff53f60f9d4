// Reset, first-cycle, upstream loss and path-race tests of the device build

  // Ports in reset
  logic rst_seen = 1;
  always @(posedge clk) rst_seen <= rst;

  bit reset_watch = 0;
  int reset_cycles_seen = 0;

  function automatic string valids_high();
    string names;
    names = "";
    if (p0_tx_valid !== 1'b0) names = {names, " p0_tx_valid"};
    if (p1_tx_valid !== 1'b0) names = {names, " p1_tx_valid"};
    if (p2_tx_valid !== 1'b0) names = {names, " p2_tx_valid"};
    if (p0_crec_out_valid !== 1'b0) names = {names, " p0_crec_out_valid"};
    if (p1_crec_out_valid !== 1'b0) names = {names, " p1_crec_out_valid"};
    if (p2_crec_out_valid !== 1'b0) names = {names, " p2_crec_out_valid"};
    if (p0_lr_req !== 1'b0) names = {names, " p0_lr_req"};
    if (p1_lr_req !== 1'b0) names = {names, " p1_lr_req"};
    if (p2_lr_req !== 1'b0) names = {names, " p2_lr_req"};
    if (u0_out_valid !== 1'b0) names = {names, " u0_out_valid"};
    if (pe0_out_valid !== 1'b0) names = {names, " pe0_out_valid"};
    if (pe1_out_valid !== 1'b0) names = {names, " pe1_out_valid"};
    if (pe0_os_out_valid !== 1'b0) names = {names, " pe0_os_out_valid"};
    if (pe1_os_out_valid !== 1'b0) names = {names, " pe1_os_out_valid"};
    if (sleep_ready !== 1'b0) names = {names, " sleep_ready"};
    if (pe0_ei_out !== 1'b1) names = {names, " pe0_ei_out"};
    if (pe1_ei_out !== 1'b1) names = {names, " pe1_ei_out"};
    if (pe0_tunnel_up !== 1'b0) names = {names, " pe0_tunnel_up"};
    if (pe1_tunnel_up !== 1'b0) names = {names, " pe1_tunnel_up"};
    if (pe0_perst_n_out !== 1'b0) names = {names, " pe0_perst_n_out"};
    if (pe1_perst_n_out !== 1'b1) names = {names, " pe1_perst_n_out"};
    return names;
  endfunction

  // Every ready and valid output is low in every reset cycle, the first
  // included
  always @(posedge clk) begin
    if (reset_watch && rst) begin
      string names;
      reset_cycles_seen++;
      check(u0_in_ready === 1'b0 && pe0_in_ready === 1'b0 && pe1_in_ready === 1'b0 &&
            pe0_os_in_ready === 1'b0 && pe1_os_in_ready === 1'b0,
            "a ready output is high while rst is high");
      names = valids_high();
      check(names == "", $sformatf("output not at its reset value while rst is high:%s", names));
      if (!rst_seen) count_caught();
    end
  end

  // What the inputs carried in the first cycle after reset
  longint release_cycle = -1;
  bit first_sop[3];
  int first_sop_dw[3];
  bit first_crec_valid[3];
  bit [25:0] first_crec[3];
  bit first_u3;
  bit first_wake;

  always @(posedge clk) begin
    if (rst_seen && !rst) begin
      release_cycle = cycle;
      for (int port = 0; port < 3; port++) begin
        first_sop[port] = pin_rx_valid[port] && pin_rx_sop[port];
        first_sop_dw[port] = pin_rx_sop_dw[port];
      end
      first_crec_valid = '{p0_crec_in_valid, p1_crec_in_valid, p2_crec_in_valid};
      first_crec = '{p0_crec_in, p1_crec_in, p2_crec_in};
      first_u3 = u0_in_valid && u0_in_sop;
      first_wake = wake;
    end
  end

  task automatic lane_now(int port, lane_item item);
    case (port)
      0: lane0.send_item(item);
      1: lane1.send_item(item);
      default: lane2.send_item(item);
    endcase
  endtask

  // Answer to a Read Request sent by hand, matched against the model
  task automatic await_answer(dws_t want, string what, int limit = 3000);
    int waited;
    bit found;
    found = 0;
    waited = 0;
    while (!found && waited < limit) begin
      @(posedge clk);
      waited++;
      foreach (ctl_rx[i]) begin
        if (ctl_rx[i].pdf == PdfRead && bytes_to_dws(ctl_rx[i].data) == want) begin
          found = 1;
          ctl_rx.delete(i);
          break;
        end
      end
    end
    check(found, $sformatf("%s got no matching response", what));
  endtask

  function automatic bit answered(dws_t want);
    foreach (ctl_rx[i]) if (ctl_rx[i].pdf == PdfRead && bytes_to_dws(ctl_rx[i].data) == want) return 1;
    return 0;
  endfunction

  // Everything from before a reset is written off
  task automatic enter_reset();
    allow_loss_all();
    lane0.send_q.delete();
    lane1.send_q.delete();
    lane2.send_q.delete();
    while (!lanes_idle()) @(posedge clk);
    reset_watch = 1;
    rst <= 1;

    // A packet that ended at the edge that took the reset is only matched at
    // the next edge, so the predictions are dropped after it
    @(posedge clk);
    @(negedge clk);
    model.reset();
    cm_forget();
    forget_counts();
    forget_expected();
    ctl_rx.delete();
    u3_open = 0;
  endtask

  //--------------------------------------------------------------------------
  // Every input busy while rst is high, then an access on every port in the
  // first cycle after it

  task automatic test_first_cycle();
    dws_t none;
    dws_t values;
    dws_t held_want;
    dws_t first_want;
    dws_t body;
    int action;
    int out_adp;
    ref_pkt item;
    int dw_of_port[3] = '{3, 6, 0};
    start_all();
    permutation_paths();
    for (int i = 0; i < 60; i++)
      lane_send(i % 3, data_pkt(4'h9, 8 + $urandom_range(3), $urandom_range(256, 1)));
    repeat (200) @(posedge clk);
    enter_reset();

    // Inputs busy in reset: a control packet on each lane, records on each
    // credit input, an item on the USB3 input, and wake
    lane0.drive_in_reset = 1;
    lane1.drive_in_reset = 1;
    lane2.drive_in_reset = 1;
    lane0.record_at_release = 1;
    lane1.record_at_release = 1;
    lane2.record_at_release = 1;
    usb.drive_in_reset = 1;
    wake <= 1;
    body = make_ctl(0, req_dw3(SpaceRouter, 0, 6, 1, 0), none);
    held_want = model.control_down(PdfRead, body, action, out_adp);
    for (int port = 0; port < 3; port++) begin
      lane_item junk;
      junk = new(ctl_pkt(PdfRead, body));
      junk.now = 1;
      junk.start_dw = 1 + port;
      lane_now(port, junk);
    end
    lane0.record_q.push_back({RecSharedSet, 7'd0, 8'd32, 8'h00});
    lane1.record_q.push_back({RecSharedSet, 7'd0, 8'd32, 8'h00});
    lane2.record_q.push_back({RecSyncDone, 7'd0, 8'h00, 8'h00});
    item = usb3_item(4'h1, 20);
    usb3_send(item);
    repeat (8) @(posedge clk);
    check(lane0.idle() && lane1.idle() && lane2.idle(), "lane stimulus in reset was not all driven");
    lane0.drive_in_reset = 0;
    lane1.drive_in_reset = 0;
    lane2.drive_in_reset = 0;
    lane0.spacing.clear();
    lane1.spacing.clear();
    lane2.spacing.clear();

    // First-cycle packets, queued at the edge that releases rst: a Read
    // Request from the CM at DW 3 of port 0, and control packets from the
    // downstream ports at DW 6 and DW 0 that must go up unchanged. The
    // resync starts here so that SHARED_SET is presented in the same cycle.
    body = make_ctl(0, req_dw3(SpaceRouter, 0, 0, 2, 0), none);
    first_want = model.control_down(PdfRead, body, action, out_adp);
    @(negedge clk);
    lane0.start_resync();
    lane1.start_resync();
    lane2.start_resync();
    @(posedge clk);
    rst <= 0;
    for (int port = 0; port < 3; port++) begin
      lane_item first;
      if (port == 0) first = new(ctl_pkt(PdfRead, body));
      else
        first = new(ctl_pkt(PdfRead, make_ctl(56'h0102 + port, req_dw3(SpaceAdapter, port, 0, 1, 0),
                                              none)));
      first.now = 1;
      first.start_dw = dw_of_port[port];
      if (port == 0) lane_now(0, first);
      else lane_send_item(port, first);
    end
    @(posedge clk);
    wake <= 0;
    @(posedge clk);
    usb.drive_in_reset = 0;

    for (int port = 0; port < 3; port++) begin
      check(first_sop[port] && first_sop_dw[port] == dw_of_port[port], $sformatf(
            "port %0d: start %0d at DW %0d in the first cycle after reset, expected one at DW %0d",
            port, first_sop[port], first_sop_dw[port], dw_of_port[port]));
      check(first_crec_valid[port] && first_crec[port][25:23] == RecSharedSet, $sformatf(
            "port %0d: no SHARED_SET on crec_in in the first cycle after reset", port));
    end
    check(first_u3, "USB3 item not presented in the first cycle after reset");
    check(first_wake, "wake low in the first cycle after reset");
    $display("first_cycle: %0d reset cycles watched, release at cycle %0d, USB3 item taken at %0d",
             reset_cycles_seen, release_cycle, usb.taken_at);

    // The first-cycle request is answered, the one sent in reset never
    await_answer(first_want, "Read Request in the first cycle after reset");
    wait_port_synced(0);
    wait_port_synced(1);
    wait_port_synced(2);
    wait_delivered();
    check(!answered(held_want), "a Read Request sent while rst was high was answered");
    check(sleep_ready === 1'b0, "sleep_ready high after wake in the first cycle after reset");

    // The USB3 item met an inactive adapter; traffic needs every sender synced
    enumerate();
    check_counters(Usb, CntNoPath, CntNoPath);
    cfg_read(SpaceRouter, 0, 0, 8, values);
    permutation_paths();
    for (int i = 0; i < 150; i++)
      lane_send(i % 3, data_pkt(4'h9, 8 + $urandom_range(3), $urandom_range(256, 1)));
    drain();
    check_balance();
  endtask

  //--------------------------------------------------------------------------
  // Upstream loss at the start of the first cycles after reset, and reset
  // in the middle of an upstream loss. After each, every path is gone and
  // every buffer free within 300 cycles of the loss, and the CM can
  // enumerate and set up paths again.

  task automatic traffic_down(int count);
    for (int i = 0; i < count; i++)
      lane_send(1 + $urandom_range(1), data_pkt(4'h9, 8 + $urandom_range(3), $urandom_range(256, 1)));
  endtask

  task automatic loss_clear_check(string what, bit want_recovery);
    longint lr_at[3];
    lr_at[1] = -1;
    lr_at[2] = -1;
    repeat (400) begin
      @(posedge clk);
      if (!rst && p1_lr_req && lr_at[1] < 0) lr_at[1] = cycle;
      if (!rst && p2_lr_req && lr_at[2] < 0) lr_at[2] = cycle;
    end
    $display("%s: loss at cycle %0d, stores clear after %0d, all clear after %0d, Link Recovery requests at %0d and %0d",
             what, loss_cycle, stores_after, cleared_after, lr_at[1], lr_at[2]);
    check(loss_cycle >= 0, $sformatf("%s: the loss was not seen", what));
    check(stores_after >= 0 && stores_after <= 300, $sformatf(
          "%s: stores clear %0d cycles after upstream loss, limit 300", what, stores_after));
    check(cleared_after >= 0 && cleared_after <= 300, $sformatf(
          "%s: cleared state %0d cycles after upstream loss, limit 300", what, cleared_after));
    if (want_recovery)
      check(lr_at[1] >= 0 && lr_at[2] >= 0 && lr_at[1] - loss_cycle <= 300 &&
            lr_at[2] - loss_cycle <= 300, $sformatf(
            "%s: no Link Recovery request on a downstream port within 300 cycles of the loss", what));
    loss_watch = 0;
  endtask

  task automatic enumerate_again();
    dws_t values;
    repeat (200) @(posedge clk);
    port_up(0);
    wait_port_synced(1);
    wait_port_synced(2);
    enumerate();
    read_all_spaces();
    cfg_read(SpacePath, Down1, 16, 8, values);
    cfg_read(SpacePath, Down2, 16, 8, values);
    lane_paths();
    traffic_down(60);
    drain();
    check_balance();
  endtask

  // p0_link_up first low in cycle at of the first cycles after reset (0 is
  // the first); at 0 the link was never up after reset, so no Link Recovery
  // is required there
  task automatic test_loss_first();
    start_all();
    for (int at = 0; at < 4; at++) begin
      lane_paths();
      traffic_down(40);
      repeat (150) @(posedge clk);
      enter_reset();
      repeat (6) @(posedge clk);
      cleared_after = -1;
      stores_after = -1;
      arm_loss_watch();
      rst <= 0;
      repeat (at) @(posedge clk);
      lane0.link_down_now(lane0.cycle + 1);
      model.link_up[Up] = 0;
      loss_clear_check($sformatf("loss %0d cycles after reset", at), at > 0);
      forget_expected();
      forget_counts();
      enumerate_again();
    end
  endtask

  // Reset delay cycles after the first cycle of upstream loss, released
  // while the upstream link is still down
  task automatic test_reset_loss();
    int delays[5] = '{0, 1, 2, 7, 60};
    start_all();
    foreach (delays[k]) begin
      lane_paths();
      lane1.ready_percent = 40;
      lane2.ready_percent = 40;
      traffic_down(120);
      repeat (300) @(posedge clk);
      allow_loss_all();
      lane1.send_q.delete();
      lane2.send_q.delete();
      cleared_after = -1;
      stores_after = -1;
      arm_loss_watch();
      port_down(0);
      model.reset();
      cm_forget();
      repeat (delays[k]) @(posedge clk);
      reset_watch = 1;
      rst <= 1;
      repeat (6) @(posedge clk);
      model.reset();
      lane1.ready_percent = 100;
      lane2.ready_percent = 100;
      rst <= 0;
      loss_clear_check($sformatf("reset %0d cycles into upstream loss", delays[k]), 0);
      forget_expected();
      forget_counts();
      ctl_rx.delete();
      u3_open = 0;
      enumerate_again();
    end
  endtask

  //--------------------------------------------------------------------------
  // Packets of one HopID around a path table write. Each packet is
  // predicted at its start: before the Write Request is sent the model's
  // old entry holds, after the Write Response the new one, and in between
  // either may. A removal also flushes queued packets, so that window opens
  // RaceFlush cycles before the request.

  localparam int RaceHop = 12;
  localparam int RaceOutHop = 24;
  localparam int RaceFlush = 64;

  typedef struct {
    lane_item item;
    int serial;
    longint start;
  } race_t;

  race_t race_log[$];
  int race_next = 0;
  int race_phase = 0;
  bit race_keep = 0;
  longint race_issue = -1;
  longint race_answer = -1;
  bit race_before_routes;
  bit race_after_routes;

  function automatic void race_predict();
    while (race_next < race_log.size() && race_log[race_next].item.on_wire) begin
      ref_pkt out;
      bit routes;
      bit either;
      int out_adp;
      int out_hopid;
      race_log[race_next].start = race_log[race_next].item.start_cycle;
      data_in++;
      either = race_phase == 1 && race_before_routes != race_after_routes;
      if (either) begin
        routes = 1;
        out_adp = Down2;
        out_hopid = RaceOutHop;
      end else begin
        routes = model.route(Down1, RaceHop, out_adp, out_hopid);
        check(routes == (race_phase == 0 ? race_before_routes : race_after_routes), $sformatf(
              "path race: the model's entry of HopID %0d is %0s in phase %0d", RaceHop,
              routes ? "valid" : "invalid", race_phase));
      end
      if (routes) begin
        out = race_log[race_next].item.packet.copy();
        out.source = race_log[race_next].item.packet;
        out.hopid = 7'(out_hopid);
        out.in_adp = Down1;
        out.in_hopid = 7'(RaceHop);
        out.may_drop = either;
        expect_at(out_adp, out);
      end else predicted[Down1][CntNoPath]++;
      race_next++;
    end
  endfunction

  always @(posedge clk) race_predict();

  function automatic void race_open_window();
    int key;
    key = Down2 * 128 + RaceOutHop;
    if (!expected.exists(key)) return;
    for (int i = 0; i < expected[key].size(); i++)
      if (expected[key][i].source != null && expected[key][i].source.sent_cycle >= race_issue - RaceFlush)
        expected[key][i].may_drop = 1;
  endfunction

  task automatic path_race_round(string op, int lead, int tail);
    bit [31:0] dw1;
    int first_index;
    first_index = race_log.size();
    race_phase = 0;
    race_keep = 1;
    fork
      while (race_keep) begin
        race_t entry;
        entry.item = new(data_pkt(4'h9, RaceHop, 4 + 4 * $urandom_range(3)));
        entry.serial = entry.item.packet.serial;
        race_log.push_back(entry);
        lane1.send_item(entry.item);
        while (!entry.item.on_wire) @(posedge clk);
        @(posedge clk);
      end
      begin
        repeat (lead) @(posedge clk);
        race_predict();
        race_issue = cycle;
        race_phase = 1;
        if (op == "remove") race_open_window();
        case (op)
          "setup": path_setup(Down1, RaceHop, Down2, RaceOutHop, 16, 2, 0, 0, 32);
          "remove": path_remove(Down1, RaceHop);
          default: begin
            dw1 = model.path_space[Down1][2*RaceHop+1];
            if (op == "ese") dw1[27] = ~dw1[27];
            else dw1[3:0] = dw1[3:0] % 15 + 1;
            cfg_write1(SpacePath, Down1, 2 * RaceHop + 1, dw1);
          end
        endcase
        race_answer = cycle;
        race_phase = 2;
        repeat (tail) @(posedge clk);
        race_keep = 0;
      end
    join
    while (!lane1.idle()) @(posedge clk);
    @(posedge clk);
    race_predict();
    drain();
    path_race_outcome(op, first_index);
  endtask

  // Outcomes in start order: a setup drops a prefix of the round, a removal
  // a suffix, a field rewrite nothing
  task automatic path_race_outcome(string op, int first_index);
    int sent;
    int changes;
    bit last;
    bit got;
    longint switch_at;
    changes = 0;
    sent = 0;
    switch_at = -1;
    last = (op == "setup") ? 0 : 1;
    for (int i = first_index; i < race_log.size(); i++) begin
      got = 0;
      foreach (delivered_serials[d]) if (delivered_serials[d] == race_log[i].serial) got = 1;
      if (got != last) begin
        changes++;
        if (switch_at < 0) switch_at = race_log[i].start;
      end
      last = got;
      sent += got;
    end
    $display("path race %s: %0d packets, %0d delivered, request sent at %0d, answered at %0d, outcome changes at %0d (%0d after the request)",
             op, race_log.size() - first_index, sent, race_issue, race_answer, switch_at,
             switch_at - race_issue);
    if (op == "setup" || op == "remove")
      check(changes == 1, $sformatf("path race %s: the outcome changed %0d times in start order",
                                    op, changes));
    else
      check(changes == 0 && sent == race_log.size() - first_index, $sformatf(
            "path race %s: %0d of %0d packets delivered", op, sent, race_log.size() - first_index));
  endtask

  task automatic test_path_race();
    string op;
    int rounds;
    if (!$value$plusargs("op=%s", op)) op = "setup";
    if (!$value$plusargs("rounds=%d", rounds)) rounds = 4;
    start_all();
    lane_paths();
    lane1.ignore_credit[RaceHop] = 1;
    for (int round = 0; round < rounds; round++) begin
      case (op)
        "setup": begin
          race_before_routes = 0;
          race_after_routes = 1;
          path_remove(Down1, RaceHop);
        end
        "remove": begin
          race_before_routes = 1;
          race_after_routes = 0;
          path_setup(Down1, RaceHop, Down2, RaceOutHop, 16, 2, 0, 0, 32);
        end
        default: begin
          race_before_routes = 1;
          race_after_routes = 1;
          if (round == 0) path_setup(Down1, RaceHop, Down2, RaceOutHop, 16, 2, 0, 1, 32);
        end
      endcase
      repeat (100) @(posedge clk);
      path_race_round(op, 80 + round, 80);
    end
    check_balance();
  endtask

  //--------------------------------------------------------------------------
  // PCIe port access in the first cycle after reset

  bit pcie_reset_watch = 0;
  bit first_pcie_beat[2];
  bit first_pcie_set[2];
  longint pcie_beat_taken[2] = '{-1, -1};
  longint pcie_set_taken[2] = '{-1, -1};

  always @(posedge clk) begin
    bit beat_now[2];
    bit set_now[2];
    beat_now = '{pe0_in_valid && pe0_in_sop && pe0_in_ready,
                 pe1_in_valid && pe1_in_sop && pe1_in_ready};
    set_now = '{pe0_os_in_valid && pe0_os_in_ready, pe1_os_in_valid && pe1_os_in_ready};
    if (pcie_reset_watch && rst)
      check(pe0_in_ready === 1'b0 && pe0_os_in_ready === 1'b0 && pe1_in_ready === 1'b0 &&
            pe1_os_in_ready === 1'b0, $sformatf(
            "PCIe readies high while rst is high: in %b %b, os_in %b %b", pe0_in_ready,
            pe1_in_ready, pe0_os_in_ready, pe1_os_in_ready));
    if (rst_seen && !rst) begin
      first_pcie_beat = beat_now;
      first_pcie_set  = set_now;
    end
    for (int port = 0; port < 2; port++) begin
      if (pcie_reset_watch && !rst && pcie_beat_taken[port] < 0 && beat_now[port])
        pcie_beat_taken[port] = cycle;
      if (pcie_reset_watch && !rst && pcie_set_taken[port] < 0 && set_now[port])
        pcie_set_taken[port] = cycle;
    end
  end

  // A TLP, then a DLLP, and an ordered set are held at pe0 and pe1 through
  // reset. After reset PE is clear, so each adapter must take the TLP's
  // first beat and the ordered set in the first cycle, drop all of it and
  // count the TLP and the DLLP as NoPath. Then both tunnels are set up and
  // carry traffic both ways.
  task automatic test_pcie_first_cycle();
    dws_t values;
    start_all();
    enter_reset();
    pcie_reset_watch = 1;

    pcie0.drive_in_reset = 1;
    pcie1.drive_in_reset = 1;
    for (int adp = 8; adp <= 9; adp++) begin
      pcie_send(adp, hu_pcie_ref_pkg::KindTlp, pcie_packet(hu_pcie_ref_pkg::KindTlp, 100).data);
      pcie_send(adp, hu_pcie_ref_pkg::KindDllp, pcie_packet(hu_pcie_ref_pkg::KindDllp, 6).data);
    end
    pcie0.send_os({4{32'h1E00_4A4A}});
    pcie1.send_os({4{32'h2D00_4545}});
    repeat (8) @(posedge clk);

    // Released with the lane resync started in the same cycle
    @(negedge clk);
    lane0.start_resync();
    lane1.start_resync();
    lane2.start_resync();
    @(posedge clk);
    rst <= 0;
    @(posedge clk);
    pcie0.drive_in_reset = 0;
    pcie1.drive_in_reset = 0;
    while ((pcie_set_taken[0] < 0 || pcie_set_taken[1] < 0) && cycle < release_cycle + 20)
      @(posedge clk);
    repeat (20) @(posedge clk);
    pcie_reset_watch = 0;
    $display("pcie_first_cycle: release at cycle %0d, TLP starts taken at %0d (pe0) and %0d (pe1), ordered sets at %0d and %0d",
             release_cycle, pcie_beat_taken[0], pcie_beat_taken[1], pcie_set_taken[0],
             pcie_set_taken[1]);
    for (int port = 0; port < 2; port++) begin
      check(first_pcie_beat[port], $sformatf(
            "pe%0d: first TLP beat not taken in the first cycle after reset", port));
      check(first_pcie_set[port], $sformatf(
            "pe%0d: ordered set not taken in the first cycle after reset", port));
    end

    // Every packet taken and dropped, nothing sent on
    repeat (50) @(posedge clk);
    check(pcie0.idle() && pcie1.idle(), "the TLPs and DLLPs were not all taken after reset");
    wait_port_synced(0);
    wait_port_synced(1);
    wait_port_synced(2);
    enumerate();
    for (int adp = 8; adp <= 9; adp++) begin
      predicted[adp][CntNoPath] += 2;
      check_counters(adp, CntNoPath, CntNoPath);
    end
    check(pcie0.received.size() == 0 && pcie0.os_received.size() == 0 &&
          pcie1.received.size() == 0 && pcie1.os_received.size() == 0 && pe0_ei_out === 1'b1 &&
          pe1_ei_out === 1'b1 && pe0_tunnel_up === 1'b0 && pe1_tunnel_up === 1'b0,
          "output or tunnel state after packets at inactive PCIe adapters");

    pcie_traffic_one(8, 0, 30, 31);
    pcie_traffic_one(9, 1, 32, 33);
  endtask

  //--------------------------------------------------------------------------
  // Resets at random points of traffic on every lane, USB3 and PCIe port.
  // Every valid output and lr_req must be low in every reset cycle. The
  // units' own valids are read at the first reset cycle only to count how
  // often the reset caught them high, so that the test is known to reach
  // the case.

  int caught_tx = 0;
  int caught_crec = 0;
  int caught_other = 0;

  // Called by the reset watch, which adds no process, so that the random
  // stream of every other test stays as it was
  function automatic void count_caught();
`ifndef HU_GATE_NETLIST
    if (dut.lane_tx[0].valid || dut.lane_tx[1].valid || dut.lane_tx[2].valid) caught_tx++;
    if (dut.crec_out[0].valid || dut.crec_out[1].valid || dut.crec_out[2].valid) caught_crec++;
    if (dut.u3_out[0].valid || dut.pe[0].out_valid || dut.pe[1].out_valid ||
        dut.pe[0].os_out_valid || dut.pe[1].os_out_valid || dut.pe[0].tunnel_up ||
        dut.pe[1].tunnel_up || dut.lr_req != '0)
      caught_other++;
`endif
  endfunction

  // Tunnel traffic of PCIe adapter adp across port, both ways
  task automatic reset_round_pcie(int adp, int port, int hop_out, int hop_in);
    hu_pcie_ref_pkg::pcie_tx_model far;
    hu_pcie_ref_pkg::tun_pkt_t tunneled[$];
    far = new();
    pcie_from_port(adp, 2 * port + 1, hop_out, pcie_packet(hu_pcie_ref_pkg::KindTlp, 300));
    pcie_from_port(adp, 2 * port + 1, hop_out, pcie_packet(hu_pcie_ref_pkg::KindDllp, 8));
    tunneled.push_back(far.ei(0));
    far.packet(pcie_packet(hu_pcie_ref_pkg::KindTlp, 280), tunneled);
    far.packet(pcie_packet(hu_pcie_ref_pkg::KindDllp, 8), tunneled);
    tunneled.push_back(hu_pcie_ref_pkg::ord_set({$urandom, $urandom, $urandom, $urandom}));
    far.packet(pcie_packet(hu_pcie_ref_pkg::KindTlp, 200), tunneled);
    pcie_into_tunnel(port, hop_in, tunneled);
  endtask

  // The reset ends both tunnels, so their models and repeat timers start
  // again with the next ones
  function automatic void reset_pcie_forget();
    pcie0.send_q.delete();
    pcie0.os_send_q.delete();
    pcie1.send_q.delete();
    pcie1.os_send_q.delete();
    pcie_tunnel_of.delete();
    for (int adp = 8; adp <= 9; adp++) begin
      pcie_tx[adp] = null;
      pcie_rx[adp] = null;
      pcie_ei_last[adp] = 1;
      for (int pdf = 0; pdf < 16; pdf++) pcie_control_seen[adp][pdf] = 0;
    end
  endfunction

  // Paths of one round: four from each port to the next, the USB3 tunnel
  // across port 0 and both PCIe tunnels, within the 92 cells of a Lane 0
  // adapter
  task automatic reset_round_paths();
    permutation_paths(15);
    usb3_path(0, 12);
    pcie_tunnel_open(8, 0, 30, 31);
    pcie_tunnel_open(9, 1, 32, 33);
  endtask

  task automatic reset_round_traffic();
    for (int i = 0; i < 36; i++)
      lane_send(i % 3, data_pkt(4'h9, 8 + $urandom_range(3), $urandom_range(256, 1)));
    usb3_send(usb3_item(4'h4, 20 + $urandom_range(600, 0)));
    usb3_send(usb3_item(4'h3, 20));
    usb3_from_lane(0, 12, usb3_item(4'h4, 20 + $urandom_range(600, 0)));
    usb3_from_lane(0, 12, usb3_item(4'h4, 20 + $urandom_range(600, 0)));
    reset_round_pcie(8, 0, 30, 31);
    reset_round_pcie(9, 1, 32, 33);
  endtask

  task automatic test_reset_outputs();
    int rounds;
    int hold;
    if (!$value$plusargs("rounds=%d", rounds)) rounds = 30;
    watchdog_limit = 100000 + 20000 * rounds;
    start_all();
    lane0.ready_in_reset = 1;
    lane1.ready_in_reset = 1;
    lane2.ready_in_reset = 1;
    usb.drop_in_reset = 1;
    pcie0.drop_in_reset = 1;
    pcie1.drop_in_reset = 1;
    lane0.ready_percent = 70;
    lane1.ready_percent = 70;
    lane2.ready_percent = 70;
    usb.ready_percent = 60;
    reset_watch = 1;

    for (int round = 0; round < rounds; round++) begin
      reset_round_paths();
      reset_round_traffic();
      repeat ($urandom_range(300, 20)) @(posedge clk);

      // Reset for 2 to 5 cycles; what is in flight is lost
      hold = $urandom_range(5, 2);
      $display("reset_outputs: round %0d, rst high from cycle %0d for %0d cycles", round, cycle,
               hold);
      rst <= 1;
      @(posedge clk);
      lane0.send_q.delete();
      lane1.send_q.delete();
      lane2.send_q.delete();
      usb.send_q.delete();
      allow_loss_all();

      // What left at the edge that took the reset is checked in that edge's
      // own step, so the models are dropped after it
      @(negedge clk);
      reset_pcie_forget();
      model.reset();
      cm_forget();
      forget_counts();
      forget_expected();
      ctl_rx.delete();
      u3_open = 0;
      repeat (hold - 1) @(posedge clk);
      rst <= 0;
      wait_port_synced(0);
      wait_port_synced(1);
      wait_port_synced(2);
      enumerate();
    end

    $display("reset_outputs: %0d resets, %0d reset cycles watched; the reset caught a unit's lane valid %0d times, a credit record %0d times, another valid, tunnel_up or lr_req %0d times",
             rounds, reset_cycles_seen, caught_tx, caught_crec, caught_other);
    check(caught_tx > 0 && caught_crec > 0, $sformatf(
          "no reset came while a unit's lane valid (%0d) or credit record (%0d) was high",
          caught_tx, caught_crec));

    // The router carries traffic after the last reset
    reset_watch = 0;
    lane0.ready_in_reset = 0;
    lane1.ready_in_reset = 0;
    lane2.ready_in_reset = 0;
    permutation_paths();
    for (int i = 0; i < 60; i++)
      lane_send(i % 3, data_pkt(4'h9, 8 + $urandom_range(3), $urandom_range(256, 1)));
    drain();
  endtask

  // Adapter 9 active toward port 1. pe1 streams a 4,000-byte TLP back to
  // back, and upstream loss comes after 10 beats. The port goes on with the
  // rest, which the adapter takes and drops without a count, so the stores
  // must read clear long before the TLP ends and stay clear while it
  // streams. Both downstream partners answer lr_req with Link Recovery 30
  // cycles after the loss and set the credits again after it.
  localparam int StreamClearLimit = 30;

  task automatic test_reset_loss_streaming();
    int taken;
    longint clear_at;
    longint end_at;
    int fell;
    dws_t values;
    start_all();
    pcie_tunnel_open(9, 1, 32, 33);
    lane1.auto_recovery = 0;
    lane2.auto_recovery = 0;

    // 10 beats taken, then the loss
    pcie_from_port(9, Down1, 32, pcie_packet(hu_pcie_ref_pkg::KindTlp, 4000));
    taken = 0;
    while (taken < 10) begin
      @(posedge clk);
      if (pe1_in_valid && pe1_in_ready) taken++;
    end
    allow_loss_all();
    arm_loss_watch();
    port_down(0);
    model.reset();
    cm_forget();
    forget_counts();
    while (loss_cycle < 0) @(posedge clk);
    fork
      begin
        while (cycle < loss_cycle + 30) @(posedge clk);
        fork
          lane1.recover();
          lane2.recover();
        join
      end
    join_none

    // Stores clear while the rest streams
    clear_at = -1;
    end_at = -1;
    fell = 0;
    while (!pcie1.idle() && cycle < loss_cycle + 1000) begin
      @(posedge clk);
      if (clear_at < 0 && dut.u_state_chk.stores_clear === 1'b1)
        clear_at = cycle - loss_cycle;
      else if (clear_at >= 0 && dut.u_state_chk.stores_clear !== 1'b1) fell++;
    end
    end_at = cycle - loss_cycle;
    wait fork;
    repeat (300) @(posedge clk);
    forget_expected();
    loss_watch = 0;
    $display("reset_loss_streaming: loss at cycle %0d, stores clear %0d cycles after it, TLP ended after %0d",
             loss_cycle, clear_at, end_at);
    check(pcie1.idle(), "reset_loss_streaming: the port never finished its TLP");
    check(end_at > StreamClearLimit, $sformatf(
          "reset_loss_streaming: the TLP ended %0d cycles after the loss, too early for the case",
          end_at));
    check(clear_at >= 0 && clear_at <= StreamClearLimit, $sformatf(
          "reset_loss_streaming: stores clear %0d cycles after the loss, limit %0d", clear_at,
          StreamClearLimit));
    check(fell == 0, $sformatf(
          "reset_loss_streaming: stores_clear low in %0d cycles after it rose, with the port streaming",
          fell));

    // Plugged again: no count of the rest, and the tunnel carries traffic
    lane1.auto_recovery = 1;
    lane2.auto_recovery = 1;
    port_up(0);
    wait_port_synced(1);
    wait_port_synced(2);
    enumerate();
    check_counters(9, CntNoPath, CntFraming);

    // the loss cleared the adapter, so its control packets start afresh
    pcie_ei_last[9] = 1;
    for (int pdf = 0; pdf < 16; pdf++) pcie_control_seen[9][pdf] = 0;
    pcie_traffic_one(9, 1, 34, 35);
  endtask
