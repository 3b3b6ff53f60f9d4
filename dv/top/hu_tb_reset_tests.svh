// Reset, first-cycle and path-race tests of the host build

  // Ports in reset
  logic rst_seen = 1;
  always @(posedge clk) rst_seen <= rst;

  bit reset_watch = 0;
  int reset_cycles_seen = 0;

  function automatic string readies_high();
    string names;
    names = "";
    if (u0_in_ready !== 1'b0) names = {names, " u0_in_ready"};
    if (u1_in_ready !== 1'b0) names = {names, " u1_in_ready"};
    if (m_axi_rready !== 1'b0) names = {names, " m_axi_rready"};
    if (m_axi_bready !== 1'b0) names = {names, " m_axi_bready"};
    if (s_axil_awready !== 1'b0) names = {names, " s_axil_awready"};
    if (s_axil_wready !== 1'b0) names = {names, " s_axil_wready"};
    if (s_axil_arready !== 1'b0) names = {names, " s_axil_arready"};
    return names;
  endfunction

  function automatic string valids_high();
    string names;
    names = "";
    if (p0_tx_valid !== 1'b0) names = {names, " p0_tx_valid"};
    if (p1_tx_valid !== 1'b0) names = {names, " p1_tx_valid"};
    if (p0_crec_out_valid !== 1'b0) names = {names, " p0_crec_out_valid"};
    if (p1_crec_out_valid !== 1'b0) names = {names, " p1_crec_out_valid"};
    if (p0_lr_req !== 1'b0) names = {names, " p0_lr_req"};
    if (p1_lr_req !== 1'b0) names = {names, " p1_lr_req"};
    if (u0_out_valid !== 1'b0) names = {names, " u0_out_valid"};
    if (u1_out_valid !== 1'b0) names = {names, " u1_out_valid"};
    if (m_axi_arvalid !== 1'b0) names = {names, " m_axi_arvalid"};
    if (m_axi_awvalid !== 1'b0) names = {names, " m_axi_awvalid"};
    if (m_axi_wvalid !== 1'b0) names = {names, " m_axi_wvalid"};
    if (s_axil_bvalid !== 1'b0) names = {names, " s_axil_bvalid"};
    if (s_axil_rvalid !== 1'b0) names = {names, " s_axil_rvalid"};
    if (pe0_out_valid !== 1'b0) names = {names, " pe0_out_valid"};
    if (pe0_os_out_valid !== 1'b0) names = {names, " pe0_os_out_valid"};
    if (irq !== 1'b0) names = {names, " irq"};
    if (sleep_ready !== 1'b0) names = {names, " sleep_ready"};
    if (pe0_ei_out !== 1'b1) names = {names, " pe0_ei_out"};
    if (pe0_tunnel_up !== 1'b0) names = {names, " pe0_tunnel_up"};
    if (pe0_perst_n_out !== 1'b1) names = {names, " pe0_perst_n_out"};
    return names;
  endfunction

  // Every ready and valid output is low in every reset cycle, the first
  // included
  always @(posedge clk) begin
    if (reset_watch && rst) begin
      string names;
      reset_cycles_seen++;
      names = readies_high();
      check(names == "", $sformatf("ready high while rst is high:%s", names));
      names = valids_high();
      check(names == "", $sformatf("output not at its reset value while rst is high:%s", names));
      if (!rst_seen) count_caught();
    end
    if (reads_on && !rst && s_axil_rvalid && s_axil_rready) check_read();
  end

  // What the inputs carried in the first cycle after reset
  longint release_cycle = -1;
  bit first_sop[2];
  int first_sop_dw[2];
  bit [25:0] first_crec[2];
  bit first_crec_valid[2];
  bit first_u3[2];
  bit [2:0] first_axil;
  bit first_wake;

  always @(posedge clk) begin
    if (rst_seen && !rst) begin
      release_cycle = cycle;
      first_sop[0] = p0_rx_valid && p0_rx_sop;
      first_sop[1] = p1_rx_valid && p1_rx_sop;
      first_sop_dw[0] = p0_rx_sop_dw;
      first_sop_dw[1] = p1_rx_sop_dw;
      first_crec_valid[0] = p0_crec_in_valid;
      first_crec_valid[1] = p1_crec_in_valid;
      first_crec[0] = p0_crec_in;
      first_crec[1] = p1_crec_in;
      first_u3[0] = u0_in_valid && u0_in_sop;
      first_u3[1] = u1_in_valid && u1_in_sop;
      first_axil = {s_axil_awvalid, s_axil_wvalid, s_axil_arvalid};
      first_wake = wake;
    end
  end

  // Control packet that the host must receive unchanged
  task automatic await_host_ctl(ref_pkt packet, string what, int limit = 4000);
    int waited;
    bit found;
    found = 0;
    waited = 0;
    while (!found && waited < limit) begin
      @(posedge clk);
      waited++;
      foreach (cm.ctl_rx[i]) begin
        if (cm.ctl_rx[i].differs(packet) == "") begin
          found = 1;
          cm.ctl_rx.delete(i);
          break;
        end
      end
    end
    check(found, $sformatf("%s never reached the host", what));
  endtask

  function automatic bit host_got_ctl(ref_pkt packet);
    foreach (cm.ctl_rx[i]) if (cm.ctl_rx[i].differs(packet) == "") return 1;
    return 0;
  endfunction

  function automatic ref_pkt read_request(int addr);
    dws_t none;
    return ctl_pkt(PdfRead, make_ctl(56'h01, req_dw3(SpaceRouter, 0, addr, 1, 0), none));
  endfunction

  //--------------------------------------------------------------------------
  // Every input busy while rst is high, then an access on every port in the
  // first cycle after it

  task automatic test_first_cycle();
    ref_pkt held[2];
    ref_pkt first[2];
    ref_pkt item[2];
    lane_item lane_items[2];
    bit [31:0] id;
    bit [31:0] base_hi;
    bit [1:0] bresp;
    longint write_taken;
    longint read_taken;
    int b_before;
    int r_before;
    int counts[8];
    dws_t values;
    bit [31:0] base_value;
    base_value = 32'h5A5A_1234;

    // Into reset with the CM quiet
    while (!cm.tx_idle() || cm.bus_busy) @(posedge clk);
    repeat (20) @(posedge clk);
    cm.hold_bus();
    b_before = cm.b_count;
    r_before = cm.r_count;
    reset_watch = 1;
    rst <= 1;
    @(posedge clk);
    forgive_all();
    model.reset();

    // Inputs busy in reset: a control packet on each lane, a record on each
    // credit input, an item on each USB3 input, a register write and read,
    // and wake
    lane0.drive_in_reset = 1;
    lane1.drive_in_reset = 1;
    lane0.record_at_release = 1;
    lane1.record_at_release = 1;
    usb0.drive_in_reset = 1;
    usb1.drive_in_reset = 1;
    wake <= 1;
    for (int port = 0; port < 2; port++) begin
      lane_item junk;
      held[port] = read_request(6 + port);
      junk = new(held[port]);
      junk.now = 1;
      junk.start_dw = 2 + port;
      if (port == 0) lane0.send_item(junk);
      else lane1.send_item(junk);
    end
    lane0.record_q.push_back({RecSharedSet, 7'd0, 8'd32, 8'h00});
    lane1.record_q.push_back({RecSharedSet, 7'd0, 8'd32, 8'h00});
    lane0.record_q.push_back({RecSyncDone, 7'd0, 8'h00, 8'h00});
    lane1.record_q.push_back({RecSyncDone, 7'd0, 8'h00, 8'h00});
    for (int n = 0; n < 2; n++) begin
      item[n] = new(usb3_kinds[n], 7'd0, 20);
      repeat (20) item[n].data.push_back(8'($urandom));
    end
    usb0.send(item[0]);
    usb1.send(item[1]);
    fork
      cm.write_read_held(12'h024, base_value, 12'h000, id, bresp, write_taken, read_taken);
    join_none
    repeat (8) @(posedge clk);
    check(lane0.idle() && lane1.idle() && lane0.record_q.size() == 0 &&
          lane1.record_q.size() == 0, "lane stimulus in reset was not all driven");
    lane0.drive_in_reset = 0;
    lane1.drive_in_reset = 0;
    lane0.spacing.clear();
    lane1.spacing.clear();

    // First-cycle packets: control packets at DW 0 of port 0 and DW 5 of
    // port 1, queued at the edge that releases rst so that the next beat
    // carries them. The resync starts here so that SHARED_SET is presented
    // in the same cycle.
    @(negedge clk);
    lane0.start_resync();
    lane1.start_resync();
    @(posedge clk);
    rst <= 0;
    for (int port = 0; port < 2; port++) begin
      first[port] = read_request(port);
      lane_items[port] = new(first[port]);
      lane_items[port].now = 1;
      lane_items[port].start_dw = port == 0 ? 0 : 5;
      if (port == 0) lane0.send_item(lane_items[port]);
      else lane1.send_item(lane_items[port]);
    end
    @(posedge clk);
    wake <= 0;
    @(posedge clk);
    usb0.drive_in_reset = 0;
    usb1.drive_in_reset = 0;

    // The stimulus really was in the first cycle
    check(first_sop[0] && first_sop_dw[0] == 0 && first_sop[1] && first_sop_dw[1] == 5, $sformatf(
          "lane starts in the first cycle after reset: port 0 %0d at DW %0d, port 1 %0d at DW %0d",
          first_sop[0], first_sop_dw[0], first_sop[1], first_sop_dw[1]));
    for (int port = 0; port < 2; port++)
      check(first_crec_valid[port] && first_crec[port][25:23] == RecSharedSet, $sformatf(
            "port %0d: no SHARED_SET on crec_in in the first cycle after reset", port));
    check(first_u3[0] && first_u3[1], "USB3 items not presented in the first cycle after reset");
    check(first_axil == 3'b111, $sformatf("AXI4-Lite valids %03b in the first cycle after reset",
                                          first_axil));
    check(first_wake, "wake low in the first cycle after reset");
    $display("first_cycle: %0d reset cycles watched, release at cycle %0d, USB3 items taken at %0d and %0d, register write taken at %0d and read at %0d",
             reset_cycles_seen, release_cycle, usb0.taken_at, usb1.taken_at, write_taken,
             read_taken);

    // Register bus: one answer each, the write kept, ID right
    while (write_taken < 0 || read_taken < 0 || cm.b_count == b_before || cm.r_count == r_before)
      @(posedge clk);
    repeat (20) @(posedge clk);
    check(cm.b_count - b_before == 1 && cm.r_count - r_before == 1, $sformatf(
          "%0d write and %0d read responses to one write and one read",
          cm.b_count - b_before, cm.r_count - r_before));
    check(bresp == 2'b00, $sformatf("write response %0d to the first-cycle write", bresp));
    check(id == cm.HiaId, $sformatf("ID read in the first cycle after reset is %08h", id));
    cm.release_bus();
    cm.reg_read(12'h024, base_hi);
    check(base_hi == base_value, $sformatf(
          "TX_BASE_HI written in the first cycle after reset reads %08h, expected %08h", base_hi,
          base_value));

    // Control packets: the first-cycle ones reach the host, the reset ones never
    wait_synced();
    cm.start();
    await_host_ctl(first[0], "control packet started at DW 0 of port 0 in the first cycle");
    await_host_ctl(first[1], "control packet started at DW 5 of port 1 in the first cycle");
    repeat (200) @(posedge clk);
    check(!host_got_ctl(held[0]) && !host_got_ctl(held[1]),
          "a control packet sent while rst was high reached the host");
    check(sleep_ready === 1'b0, "sleep_ready high after wake in the first cycle after reset");

    // Each USB3 item of the first cycle is dropped at its inactive adapter
    for (int adp = 6; adp < 8; adp++) begin
      read_counters(adp, counts);
      check(counts[CntNoPath] == 1, $sformatf(
            "adapter %0d NoPath is %0d after one item at the inactive adapter, expected 1", adp,
            counts[CntNoPath]));
    end
    cfg_read(SpaceRouter, 0, 0, 8, values);

    // Traffic both ways needs both senders synced from that SHARED_SET
    lane_paths();
    random_traffic(200);
    drain();
  endtask

  //--------------------------------------------------------------------------
  // Packets of one HopID around a path table write. Each packet is
  // predicted at its start: before the Write Request is posted the model's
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

  // The old and the new entry's outcome for a packet of RaceHop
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
      lane_in++;
      either = race_phase == 1 && race_before_routes != race_after_routes;
      if (either) begin
        routes = 1;
        out_adp = Port1;
        out_hopid = RaceOutHop;
      end else begin
        routes = model.route(Port0, RaceHop, out_adp, out_hopid);
        check(routes == (race_phase == 0 ? race_before_routes : race_after_routes), $sformatf(
              "path race: the model's entry of HopID %0d is %0s in phase %0d", RaceHop,
              routes ? "valid" : "invalid", race_phase));
      end
      if (routes) begin
        out = race_log[race_next].item.packet.copy();
        out.source = race_log[race_next].item.packet;
        out.hopid = 7'(out_hopid);
        out.in_adp = Port0;
        out.in_hopid = 7'(RaceHop);
        out.may_drop = either;
        expect_at(out_adp, out);
      end else predicted_drops[Port0][CntNoPath]++;
      race_next++;
    end
  endfunction

  always @(posedge clk) race_predict();

  // A removal may flush what was queued in the last RaceFlush cycles
  function automatic void race_open_window();
    foreach (expected[key])
      for (int i = 0; i < expected[key].size(); i++)
        if (key == Port1 * 128 + RaceOutHop && expected[key][i].source != null &&
            expected[key][i].source.sent_cycle >= race_issue - RaceFlush)
          expected[key][i].may_drop = 1;
  endfunction

  // One round: a packet every other cycle, the write posted after lead
  // cycles, and the stream kept up for tail cycles after the response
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
        lane0.send_item(entry.item);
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
          "setup": path_setup(Port0, RaceHop, Port1, RaceOutHop, 16, 2, 0, 0, 32);
          "remove": path_remove(Port0, RaceHop);
          default: begin
            dw1 = model.path_space[Port0][2*RaceHop+1];
            if (op == "ese") dw1[27] = ~dw1[27];
            else dw1[3:0] = dw1[3:0] % 15 + 1;
            cfg_write1(SpacePath, Port0, 2 * RaceHop + 1, dw1);
          end
        endcase
        race_answer = cycle;
        race_phase = 2;
        repeat (tail) @(posedge clk);
        race_keep = 0;
      end
    join
    while (!lane0.idle()) @(posedge clk);
    @(posedge clk);
    race_predict();
    drain();
    path_race_outcome(op, first_index);
  endtask

  // Outcomes in start order: a setup drops a prefix of the round, a removal
  // a suffix, a field rewrite nothing
  task automatic path_race_outcome(string op, int first_index);
    int switched;
    int changes;
    bit last;
    bit got;
    longint switch_at;
    changes = 0;
    switched = 0;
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
      switched += got;
    end
    $display("path race %s: %0d packets, %0d delivered, request posted at %0d, answered at %0d, outcome changes at %0d (%0d after the request)",
             op, race_log.size() - first_index, switched, race_issue, race_answer, switch_at,
             switch_at - race_issue);
    if (op == "setup" || op == "remove")
      check(changes == 1, $sformatf("path race %s: the outcome changed %0d times in start order",
                                    op, changes));
    else
      check(changes == 0 && switched == race_log.size() - first_index, $sformatf(
            "path race %s: %0d of %0d packets delivered", op, switched,
            race_log.size() - first_index));
  endtask

  task automatic test_path_race();
    string op;
    int rounds;
    if (!$value$plusargs("op=%s", op)) op = "setup";
    if (!$value$plusargs("rounds=%d", rounds)) rounds = 4;
    lane_paths();
    balance_enabled = 1;
    lane0.ignore_credit[RaceHop] = 1;
    for (int round = 0; round < rounds; round++) begin
      case (op)
        "setup": begin
          race_before_routes = 0;
          race_after_routes = 1;
          path_remove(Port0, RaceHop);
        end
        "remove": begin
          race_before_routes = 1;
          race_after_routes = 0;
          path_setup(Port0, RaceHop, Port1, RaceOutHop, 16, 2, 0, 0, 32);
        end
        default: begin
          race_before_routes = 1;
          race_after_routes = 1;
          if (round == 0) path_setup(Port0, RaceHop, Port1, RaceOutHop, 16, 2, 0, 1, 32);
        end
      endcase
      repeat (100) @(posedge clk);
      path_race_round(op, 80 + round, 80);
    end
  endtask

  //--------------------------------------------------------------------------
  // PCIe port access in the first cycle after reset

  bit pcie_reset_watch = 0;
  bit first_pcie_beat;
  bit first_pcie_set;
  string first_pcie_pins;
  longint pcie_beat_taken = -1;
  longint pcie_set_taken = -1;

  always @(posedge clk) begin
    if (pcie_reset_watch && rst)
      check(pe0_in_ready === 1'b0 && pe0_os_in_ready === 1'b0, $sformatf(
            "pe0_in_ready %b and pe0_os_in_ready %b while rst is high", pe0_in_ready,
            pe0_os_in_ready));
    if (rst_seen && !rst) begin
      first_pcie_beat = pe0_in_valid && pe0_in_sop && pe0_in_ready;
      first_pcie_set  = pe0_os_in_valid && pe0_os_in_ready;
      first_pcie_pins = $sformatf("in_valid %b in_sop %b in_ready %b os_in_valid %b os_in_ready %b",
                                  pe0_in_valid, pe0_in_sop, pe0_in_ready, pe0_os_in_valid,
                                  pe0_os_in_ready);
    end
    if (pcie_reset_watch && !rst && pcie_beat_taken < 0 && pe0_in_valid && pe0_in_sop &&
        pe0_in_ready)
      pcie_beat_taken = cycle;
    if (pcie_reset_watch && !rst && pcie_set_taken < 0 && pe0_os_in_valid && pe0_os_in_ready)
      pcie_set_taken = cycle;
  end

  // A TLP, then a DLLP, and an ordered set are held at pe0 through reset.
  // After reset PE is clear, so the adapter must take the TLP's first beat
  // and the ordered set in the first cycle, drop all of it and count the
  // TLP and the DLLP as NoPath. Then the tunnel is set up and carries
  // traffic both ways.
  task automatic test_pcie_first_cycle();
    int counts[8];

    while (!cm.tx_idle() || cm.bus_busy) @(posedge clk);
    repeat (20) @(posedge clk);
    cm.hold_bus();
    pcie_reset_watch = 1;
    rst <= 1;
    @(posedge clk);
    forgive_all();
    model.reset();

    pcie0.drive_in_reset = 1;
    pcie_send(8, hu_pcie_ref_pkg::KindTlp, pcie_packet(hu_pcie_ref_pkg::KindTlp, 100).data);
    pcie_send(8, hu_pcie_ref_pkg::KindDllp, pcie_packet(hu_pcie_ref_pkg::KindDllp, 6).data);
    pcie0.send_os({4{32'h1E00_4A4A}});
    repeat (8) @(posedge clk);

    // Released with the lane resync started in the same cycle
    @(negedge clk);
    lane0.start_resync();
    lane1.start_resync();
    @(posedge clk);
    rst <= 0;
    @(posedge clk);
    pcie0.drive_in_reset = 0;
    while (pcie_set_taken < 0 && cycle < release_cycle + 20) @(posedge clk);
    repeat (20) @(posedge clk);
    pcie_reset_watch = 0;
    $display("pcie_first_cycle: release at cycle %0d, pe0 TLP start taken at %0d and ordered set at %0d",
             release_cycle, pcie_beat_taken, pcie_set_taken);
    check(first_pcie_beat, $sformatf(
          "pe0: first TLP beat not taken in the first cycle after reset (%s)", first_pcie_pins));
    check(first_pcie_set, $sformatf(
          "pe0: ordered set not taken in the first cycle after reset (%s)", first_pcie_pins));

    // Both packets taken and dropped, nothing sent on
    repeat (50) @(posedge clk);
    check(pcie0.idle(), "pe0: the TLP and DLLP were not all taken after reset");
    cm.release_bus();
    wait_synced();
    cm.start();
    read_counters(8, counts);
    check(counts[CntNoPath] == 2, $sformatf(
          "adapter 8 NoPath is %0d after a TLP and a DLLP with PE clear, expected 2",
          counts[CntNoPath]));
    check(pcie0.received.size() == 0 && pcie0.os_received.size() == 0 && pe0_ei_out === 1'b1 &&
          pe0_tunnel_up === 1'b0, "pe0: output or tunnel state after packets at an inactive adapter");

    pcie_traffic_one(8, 0, 30, 31);
  endtask

  //--------------------------------------------------------------------------
  // Resets at random points of traffic on every lane, USB3, PCIe and host
  // port.
  // Every valid output, lr_req and irq must be low in every reset cycle.
  // The units' own valids are read at the first reset cycle only to count
  // how often the reset caught them high, so that the test is known to
  // reach the case.

  int caught_tx = 0;
  int caught_crec = 0;
  int caught_rvalid = 0;
  int caught_other = 0;
  int reads_answered = 0;
  bit reads_on = 0;

  // Called by the reset watch, which adds no process, so that the random
  // stream of every other test stays as it was
  function automatic void count_caught();
`ifndef HU_GATE_NETLIST
    if (dut.lane_tx[0].valid || dut.lane_tx[1].valid) caught_tx++;
    if (dut.crec_out[0].valid || dut.crec_out[1].valid) caught_crec++;
    if (dut.axil.rvalid) caught_rvalid++;
    if (dut.u3_out[0].valid || dut.u3_out[1].valid || dut.axi.arvalid || dut.axi.awvalid ||
        dut.axi.wvalid || dut.axil.bvalid || dut.u_hia.irq || dut.pe[0].out_valid ||
        dut.pe[0].os_out_valid || dut.pe[0].tunnel_up)
      caught_other++;
`endif
  endfunction

  function automatic void check_read();
    reads_answered++;
    check(s_axil_rdata == cm.HiaId && s_axil_rresp == 2'b00, $sformatf(
          "register read answered %08h with response %0d, expected ID %08h", s_axil_rdata,
          s_axil_rresp, cm.HiaId));
  endfunction

  // PCIe tunnel of adapter 8 across port 0, with traffic both ways
  localparam int ResetPcieOut = 40;
  localparam int ResetPcieIn = 41;

  task automatic reset_round_pcie();
    hu_pcie_ref_pkg::pcie_tx_model far;
    hu_pcie_ref_pkg::tun_pkt_t tunneled[$];
    far = new();
    pcie_from_port(8, Port0, ResetPcieOut, pcie_packet(hu_pcie_ref_pkg::KindTlp, 300));
    pcie_from_port(8, Port0, ResetPcieOut, pcie_packet(hu_pcie_ref_pkg::KindDllp, 8));
    tunneled.push_back(far.ei(0));
    far.packet(pcie_packet(hu_pcie_ref_pkg::KindTlp, 280), tunneled);
    far.packet(pcie_packet(hu_pcie_ref_pkg::KindDllp, 8), tunneled);
    tunneled.push_back(hu_pcie_ref_pkg::ord_set({$urandom, $urandom, $urandom, $urandom}));
    far.packet(pcie_packet(hu_pcie_ref_pkg::KindTlp, 200), tunneled);
    pcie_into_tunnel(0, ResetPcieIn, tunneled);
  endtask

  // The reset ends the tunnel, so its model and its repeat timers start
  // again with the next one
  function automatic void reset_pcie_forget();
    pcie0.send_q.delete();
    pcie0.os_send_q.delete();
    pcie_tx[8] = null;
    pcie_rx[8] = null;
    pcie_tunnel_of.delete();
    pcie_ei_last[8] = 1;
    for (int pdf = 0; pdf < 16; pdf++) pcie_control_seen[8][pdf] = 0;
  endfunction

  // Paths of one round: four each way between the ports, port 0 to the
  // host and the host to port 1, each USB3 adapter both ways and the PCIe
  // tunnel
  task automatic reset_round_paths();
    lane_paths();
    path_setup(Port0, 30, Hia, 30, 8);
    path_setup(Hia, 31, Port1, 31, 8, 1, 0, 0, 16);
    path_setup(Port0, 12, Usb0, 8, 8);
    path_setup(Usb0, 8, Port0, 12, 8, 1, 0, 0, 16);
    path_setup(Port1, 12, Usb0 + 1, 8, 8);
    path_setup(Usb0 + 1, 8, Port1, 12, 8, 1, 0, 0, 16);
    cfg_write1(SpaceAdapter, Usb0, 9, 32'hC000_0000);
    cfg_write1(SpaceAdapter, Usb0 + 1, 9, 32'hC000_0000);
    pcie_tunnel_open(8, 0, ResetPcieOut, ResetPcieIn);
  endtask

  // Tunneled USB3 data item from a lane's partner
  task automatic usb3_from_lane(int port);
    bytes_t parts[$];
    bit [3:0] pdfs[$];
    ref_pkt item;
    item = usb3_data_pkt(20 + $urandom_range(600, 0));
    usb3_segments(item.data, parts, pdfs);
    foreach (parts[j]) begin
      ref_pkt segment;
      segment = new(pdfs[j], 7'd12, parts[j].size());
      segment.data = parts[j];
      segment.serial = serial++;
      lane_send(port, segment);
    end
  endtask

  task automatic reset_round_traffic();
    for (int i = 0; i < 24; i++)
      lane_send($urandom_range(1), data_pkt(4'($urandom_range(15)), 8 + $urandom_range(3),
                                            $urandom_range(256, 1)));
    for (int i = 0; i < 4; i++) lane_send(0, data_pkt(4'h9, 30, $urandom_range(256, 1)));
    for (int i = 0; i < 3; i++) hia_send(data_pkt(4'h9, 31, 32 * $urandom_range(8, 1)));
    for (int n = 0; n < 2; n++) begin
      usb3_send(Usb0 + n, usb3_data_pkt(20 + $urandom_range(600, 0)));
      usb3_send(Usb0 + n, random_pkt(4'h3, 7'd0, 20));
      usb3_from_lane(n);
      usb3_from_lane(n);
    end
    reset_round_pcie();
  endtask

  task automatic test_reset_outputs();
    int rounds;
    int hold;
    if (!$value$plusargs("rounds=%d", rounds)) rounds = 30;
    watchdog_limit = 100000 + 20000 * rounds;
    lane0.ready_in_reset = 1;
    lane1.ready_in_reset = 1;
    usb0.drop_in_reset = 1;
    usb1.drop_in_reset = 1;
    pcie0.drop_in_reset = 1;
    lane0.ready_percent = 70;
    lane1.ready_percent = 70;
    usb0.ready_percent = 60;
    usb1.ready_percent = 60;
    reset_watch = 1;

    for (int round = 0; round < rounds; round++) begin
      reset_round_paths();
      reset_round_traffic();

      // Register reads back to back from a random point up to the reset,
      // once the transmit ring holds every packet of the round
      while (!cm.tx_idle()) @(posedge clk);
      if (round % 3 != 2) repeat ($urandom_range(300, 20)) @(posedge clk);
      cm.hold_bus();
      cm.s_axil_araddr <= 12'h000;
      cm.s_axil_arvalid <= 1;
      reads_on = 1;
      repeat ($urandom_range(30, 2)) @(posedge clk);

      // Reset for 2 to 5 cycles; what is in flight is lost. Every third
      // round raises rst in the middle of a cycle in which a credit record
      // leaves a lane ingress, while the lane traffic still drains, so that
      // some resets surely catch one.
      hold = $urandom_range(5, 2);
      if (round % 3 == 2) begin
        int waited;
        waited = 0;
        do begin
          @(negedge clk);
          waited++;
        end while (!(p0_crec_out_valid || p1_crec_out_valid) && waited < 400);
      end
      $display("reset_outputs: round %0d, rst high from cycle %0d for %0d cycles", round, cycle,
               hold);
      rst <= 1;
      @(posedge clk);
      cm.s_axil_arvalid <= 0;
      reads_on = 0;
      lane0.send_q.delete();
      lane1.send_q.delete();
      usb0.send_q.delete();
      usb1.send_q.delete();

      // What left at the edge that took the reset is checked in that edge's
      // own step, so the models are dropped after it
      @(negedge clk);
      reset_pcie_forget();
      forgive_all();
      model.reset();
      repeat (hold - 1) @(posedge clk);
      rst <= 0;
      @(posedge clk);
      cm.release_bus();
      wait_synced();
      cm.start();
    end

    $display("reset_outputs: %0d resets, %0d reset cycles watched, %0d register reads answered; the reset caught a unit's lane valid %0d times, a credit record %0d times, RVALID %0d times, another valid or irq %0d times",
             rounds, reset_cycles_seen, reads_answered, caught_tx, caught_crec, caught_rvalid,
             caught_other);
    check(caught_tx > 0 && caught_crec > 0 && caught_rvalid > 0, $sformatf(
          "no reset came while a unit's lane valid (%0d), credit record (%0d) or RVALID (%0d) was high",
          caught_tx, caught_crec, caught_rvalid));

    // The router carries traffic after the last reset
    reset_watch = 0;
    lane0.ready_in_reset = 0;
    lane1.ready_in_reset = 0;
    reset_round_paths();
    reset_round_traffic();
    drain();
  endtask
