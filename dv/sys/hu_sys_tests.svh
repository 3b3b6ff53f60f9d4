// Tests of the two-router testbench

  // Adapter types and store sizes as the specification's adapter tables give them
  function automatic bit [23:0] table_type(bit device, int adp);
    if (adp == 0) return 24'h00_00_00;
    if (adp == 9 || (adp == 8 && !device)) return 24'h10_01_02;
    if (adp == 8) return 24'h0E_01_01;
    if (device) return (adp == 7) ? 24'h20_01_02 : 24'h00_00_01;
    if (adp <= 4) return 24'h00_00_01;
    return (adp == 5) ? 24'h10_01_01 : 24'h20_01_01;
  endfunction

  function automatic bit is_lane0(bit device, int adp);
    return (adp == 1 || adp == 3 || (device && adp == 5));
  endfunction

  function automatic bit is_lane1(bit device, int adp);
    return (adp == 2 || adp == 4 || (device && adp == 6));
  endfunction

  function automatic int table_buffers(bit device, int adp);
    if (is_lane0(device, adp)) return 128;
    return is_lane1(device, adp) ? 0 : 16;
  endfunction

  // Router space and its capability chain
  task automatic walk_router(bit device);
    dws_t values;
    int next;
    int hops;
    bit seen_tmu;
    bit seen_vsec;
    cfg_read(device, SpaceRouter, 0, 0, 16, values);
    next = (values.size() == 16) ? int'(values[1][7:0]) : 0;
    hops = 0;
    seen_tmu = 0;
    seen_vsec = 0;
    while (next != 0 && hops < 8) begin
      cfg_read(device, SpaceRouter, 0, next, 1, values);
      if (values.size() == 0) break;
      if (values[0][15:8] == 8'h03) seen_tmu = 1;
      if (values[0][15:8] == 8'h05) seen_vsec = 1;
      next = values[0][7:0];
      hops++;
    end
    check(seen_tmu && seen_vsec && hops < 8, $sformatf(
          "%s router capability chain lacks the TMU capability or the VSEC, or does not end",
          device ? "device" : "host"));
  endtask

  // Basic registers and capabilities of every adapter
  task automatic walk_adapters(bit device);
    dws_t values;
    string who;
    ref_router model;
    model = device ? device_model : host_model;
    who = device ? "device" : "host";
    for (int adp = 0; adp <= model.max_adapter(); adp++) begin
      cfg_read(device, SpaceAdapter, adp, 0, model.adapter_dws(adp), values);
      if (values.size() < 8) continue;
      check(values[2] == {8'h01, table_type(device, adp)}, $sformatf(
            "%s adapter %0d: ADP_CS_2 is %08h, the adapter table gives %06h", who, adp, values[2],
            table_type(device, adp)));
      check(values[3][25:20] == 6'(adp), $sformatf("%s adapter %0d: Adapter Number %0d", who, adp,
                                                  values[3][25:20]));
      check(int'(values[4][19:10]) == table_buffers(device, adp), $sformatf(
            "%s adapter %0d: Total Buffers %0d, expected %0d", who, adp, values[4][19:10],
            table_buffers(device, adp)));
      check(values[4][29:20] == (is_lane0(device, adp) ? 10'd32 : 10'd0) &&
            values[4][9:0] == (is_lane0(device, adp) ? 10'd4 : 10'd0), $sformatf(
            "%s adapter %0d: ADP_CS_4 is %08h", who, adp, values[4]));
      if (model.has_paths(adp)) cfg_read(device, SpacePath, adp, 0, 4, values);
    end
  endtask

  // Wait for a Hot Plug Event of host port 0, plug or unplug
  task automatic expect_hotplug(int seen_before, bit unplug, int limit = 6000);
    int waited;
    bit found;
    waited = 0;
    found = 0;
    while (!found && waited < limit) begin
      @(posedge clk);
      waited++;
      for (int i = seen_before; i < cm.notif_log.size(); i++)
        if (cm.notif_log[i][31] == unplug && cm.notif_log[i][5:0] == 6'(HostPort)) found = 1;
    end
    check(found, $sformatf("no %s Hot Plug Event for host adapter 1 within %0d cycles",
                           unplug ? "unplug" : "plug", limit));
  endtask

  // Enumeration of both routers, the device through the host
  task automatic test_enum();
    expect_hotplug(0, 0);
    walk_router(0);
    walk_adapters(0);
    walk_router(1);
    walk_adapters(1);

    // A route past the device names its port 1, which is down
    cfg_read_route_error();
  endtask

  task automatic cfg_read_route_error();
    dws_t none;
    dws_t got;
    bit [3:0] got_pdf;
    bit ok;
    int action;
    int out_adp;
    void'(device_model.control_down(PdfRead, make_ctl(56'h0301, req_dw3(SpaceRouter, 0, 0, 1,
                                                                         cm.seq), none), action,
                                    out_adp));
    check(action == 1, "the device model does not refuse a route through its port 1");
    cm.request(PdfRead, 56'h0301, SpaceRouter, 0, 0, 1, none, got, got_pdf, ok);
    check(ok && got_pdf == PdfNotif && got.size() == 4 && got[2][7:0] == EvConn &&
          got[2][13:8] == 6'd3 && {got[0][23:0], got[1]} == DeviceRoute, $sformatf(
          "read routed through the device's port 1: PDF %0h DW3 %08h, expected EvErrConn from the device for adapter 3",
          got_pdf, got.size() > 2 ? got[2] : 0));
  endtask

  // USB3 tunnel end to end, both ways
  task automatic test_usb3();
    tunnel_setup();
    host_usb.ready_percent = 60;
    device_usb.ready_percent = 70;
    cable.a_to_b.ready_percent = 80;
    cable.b_to_a.ready_percent = 80;
    traffic(40);
    drain();
    check(down_delivered == 40 && up_delivered == 40, $sformatf(
          "%0d items delivered down and %0d up, 40 each sent", down_delivered, up_delivered));
    balance_check();

    // Teardown: Path Enable cleared with Valid kept
    cfg_write1(0, SpaceAdapter, HostUsb, 9, 32'h4000_0000);
    cfg_write1(1, SpaceAdapter, DeviceUsb, 9, 32'h4000_0000);
    repeat (20) @(posedge clk);
    check(h_u0_remote_term === 1'b0 && d_u0_remote_term === 1'b0,
          "remote termination kept after Path Enable was cleared");
  endtask

  // Header faults on both lanes under USB3 load, then a clean round. The
  // rates are percentages of the USB3 packets on the cable. With one-bit
  // faults alone every item must arrive.
  task automatic test_hec_faults();
    int flip1;
    int flip2;
    int drop;
    int waited;
    flip1 = 6;
    flip2 = 3;
    drop = 1;
    void'($value$plusargs("flip1=%d", flip1));
    void'($value$plusargs("flip2=%d", flip2));
    void'($value$plusargs("drop=%d", drop));
    tunnel_setup();
    host_usb.ready_percent = 80;
    device_usb.ready_percent = 80;
    set_faults(flip1, flip2, drop);
    allow_loss = (flip2 != 0 || drop != 0);
    traffic(120);
    waited = 0;
    while ((!host_usb.idle() || !device_usb.idle()) && waited < 100000) begin
      @(posedge clk);
      waited++;
    end
    repeat (500) @(posedge clk);
    set_faults(0, 0, 0);
    repeat (2000) @(posedge clk);
    wait_synced();
    $display("cable: down %0d corrected, %0d uncorrectable, %0d lost, %0d cut; up %0d, %0d, %0d, %0d; %0d recoveries",
             cable.a_to_b.corrected_count, cable.a_to_b.uncorrectable_count,
             cable.a_to_b.dropped_count, cable.a_to_b.partial_count,
             cable.b_to_a.corrected_count, cable.b_to_a.uncorrectable_count,
             cable.b_to_a.dropped_count, cable.b_to_a.partial_count, cable.recoveries);
    check(cable.a_to_b.corrected_count > 0 && cable.b_to_a.corrected_count > 0 &&
          (flip2 == 0 || cable.a_to_b.uncorrectable_count > 0 &&
           cable.b_to_a.uncorrectable_count > 0 && cable.recoveries > 0),
          "too few faults to test");

    // Every item from here on must arrive
    allow_loss = 0;
    traffic(10);
    drain();
    $display("items: down %0d delivered, %0d discarded; up %0d delivered, %0d discarded",
             down_delivered, down_discarded, up_delivered, up_discarded);
    balance_check();
  endtask

  function automatic void set_faults(int flip1, int flip2, int drop);
    cable.a_to_b.flip1_percent = flip1;
    cable.b_to_a.flip1_percent = flip1;
    cable.a_to_b.flip2_percent = flip2;
    cable.b_to_a.flip2_percent = flip2;
    cable.a_to_b.drop_percent = drop;
    cable.b_to_a.drop_percent = drop;
  endfunction

  // Until the device's USB3 adapter is handing an item to the link with
  // more beats to go than pass before the router clear. The item in flight
  // is the oldest one expected, since nothing is lost before the pull. The
  // model's state is read at the falling edge, away from its own updates.
  task automatic wait_usb3_out_item(int limit = 20000);
    int waited;
    waited = 0;
    @(negedge clk);
    while (!(device_usb.in_item && down_sent.size() != 0 &&
             down_sent[0].len - device_usb.item_bytes.size() >= 192) && waited < limit) begin
      @(negedge clk);
      waited++;
    end
    check(waited < limit, "no item on its way out of the device's USB3 adapter to cut");
    $display("cable: unplugged at cycle %0d with %0d of %0d bytes out of the device's USB3 adapter",
             cycle, device_usb.item_bytes.size(), down_sent.size() != 0 ? down_sent[0].len : 0);
    @(posedge clk);
    cable.pull();
  endtask

  // Cable pulled in the middle of a packet into the device, then plugged
  // again: the device is back to its defaults, the host reports both
  // changes, and the tunnel is set up again and carries traffic. With
  // +cut_usb3_out the pull comes while the device's USB3 adapter is in the
  // middle of an item instead, which the router clear must cut.
  task automatic test_unplug();
    dws_t values;
    int seen;
    int waited;
    longint first_low;
    bit cut_out;
    cut_out = $test$plusargs("cut_usb3_out");
    tunnel_setup();
    traffic(30);
    repeat (100) @(posedge clk);
    seen = cm.notif_log.size();
    if (cut_out) wait_usb3_out_item();
    else cable.unplug_mid_packet(0);
    first_low = cable.unplug_cycle;
    host_model.unplug(HostPort);
    device_model.reset();
    device_model.link_up[DevicePort] = 0;
    allow_loss = 1;
    forgive(down_sent);
    forgive(up_sent);

    // Upstream loss clears the device within 300 cycles
    waited = 0;
    while (device_router.u_state_chk.disconnect_clear !== 1'b1 && cycle < first_low + 300) begin
      @(posedge clk);
      waited++;
    end
    check(device_router.u_state_chk.disconnect_clear === 1'b1, $sformatf(
          "device not clear %0d cycles after the unplug", cycle - first_low));
    check(h_u0_remote_term === 1'b0 && d_u0_remote_term === 1'b0,
          "remote termination kept after the unplug");
    expect_hotplug(seen, 1);

    // Items still queued are taken and dropped
    waited = 0;
    while ((!host_usb.idle() || !device_usb.idle()) && waited < 40000) begin
      @(posedge clk);
      waited++;
    end
    repeat (300) @(posedge clk);
    if (cut_out)
      check(clear_cuts == 1, "the item on its way out of the device's USB3 adapter was not cut");

    // Plug again. Before enumeration the device reads its defaults, and
    // the host has lost the path whose input was port 0.
    seen = cm.notif_log.size();
    cable_plug();
    expect_hotplug(seen, 0);
    cfg_read(1, SpaceRouter, 0, 0, 7, values);
    check(values.size() == 7 && values[6][5:4] == 2'd1 && values[3][31] == 1'b0,
          "device router not back in Uninitialized Plugged with TopologyID Valid clear");
    cfg_read(1, SpaceAdapter, DeviceUsb, 8, 2, values);
    cfg_read(1, SpacePath, DevicePort, 2 * DownHop, 2, values);
    cfg_read(1, SpacePath, DeviceUsb, 16, 2, values);
    cfg_read(0, SpacePath, HostPort, 2 * UpHop, 2, values);

    // Enumerate again and carry traffic through the new tunnel
    enumerate_device();
    tunnel_setup(0);
    allow_loss = 0;
    traffic(20);
    drain();
  endtask

  task automatic run_test(string name);
    case (name)
      "enum": test_enum();
      "usb3": test_usb3();
      "hec_faults": test_hec_faults();
      "unplug": test_unplug();
      "pcie": test_pcie();
      "perst_load": test_perst_load();
      "seg_loss_pairs": test_seg_loss_pairs();
      "unplug_tlp": test_unplug_tlp();
      "pcie_rate": test_pcie_rate();
      "events": test_events();
      "event_retry": test_event_retry();
      "event_reenum": test_event_reenum();
      default: fail($sformatf("no test %s", name));
    endcase
  endtask
