// Top-level tests of the device build

  // Enumeration through port 0: every space the CM walks
  task automatic test_enum();
    dws_t values;
    int next;
    int hops;
    bit seen_tmu;
    bit seen_vsec;

    // Uninitialized Unplugged until the upstream link is up
    port_up(0);
    cfg_read(SpaceRouter, 0, 0, 16, values);

    // Router capability chain
    next = model.router_space[1][7:0];
    hops = 0;
    seen_tmu = 0;
    seen_vsec = 0;
    while (next != 0 && hops < 8) begin
      cfg_read(SpaceRouter, 0, next, 1, values);
      if (values.size() == 0) break;
      if (values[0][15:8] == 8'h03) seen_tmu = 1;
      if (values[0][15:8] == 8'h05) seen_vsec = 1;
      next = values[0][7:0];
      hops++;
    end
    check(seen_tmu && seen_vsec, "router capability chain lacks the TMU capability or the VSEC");

    // Every adapter: basic registers and capabilities, path entry 0, counters
    for (int adp = 0; adp < 8; adp++) begin
      cfg_read(SpaceAdapter, adp, 0, model.adapter_dws(adp), values);
      if (model.has_paths(adp)) cfg_read(SpacePath, adp, 0, 4, values);
      cfg_read(SpaceCounter, adp, 0, 40, values);
    end

    // TMU capability takes the HiFi values
    cfg_write1(SpaceRouter, 0, 9, {8'd30, 8'd0, 16'd3125});
    cfg_write1(SpaceRouter, 0, 10, {16'h0, 8'd16, 8'd255});
    cfg_read(SpaceRouter, 0, 8, 3, values);

    // Requests the router refuses
    cfg_read(SpaceRouter, 0, 0, 0, values);
    cfg_read(SpaceRouter, 0, 0, 61, values);
    cfg_read(SpaceRouter, 0, 12, 8, values);
    cfg_read(SpacePath, 2, 0, 1, values);
    cfg_read(SpacePath, 0, 0, 1, values);
    cfg_read(SpaceAdapter, 8, 0, 1, values);
    cfg_read(SpaceAdapter, Down1, 8, 60, values);
    cfg_read(SpacePath, Down2, 200, 60, values);

    // Lane 1 adapters and entry 0 ignore writes; DHP follows Lock
    cfg_write1(SpaceAdapter, 2, 11, 32'h3);
    cfg_write1(SpacePath, Up, 1, 32'h0000_000F);
    cfg_write1(SpaceAdapter, Down1, 11, 32'h1);
    cfg_write1(SpaceAdapter, Down1, 11, 32'h3);
    cfg_write1(SpaceAdapter, Down2, 11, 32'h3);
    cfg_read(SpaceAdapter, 2, 8, 4, values);
    cfg_read(SpacePath, Up, 0, 2, values);
    cfg_read(SpaceAdapter, Down1, 8, 4, values);
    cfg_read(SpaceAdapter, Down2, 8, 4, values);

    // TopologyID, Valid, Configuration Valid: Enumerated
    enumerate();
    cfg_read(SpaceRouter, 0, 0, 8, values);
    check(values.size() == 8 && values[6][5:4] == 2, "router not Enumerated after TopologyID Valid");
  endtask

  //--------------------------------------------------------------------------
  // Control routing

  // Send a control packet down from the CM and check its outcome with the
  // model: forwarded unchanged, refused with an error notification, or dropped
  task automatic ctl_down(bit [3:0] pdf, bit [55:0] route, dws_t data, bit [31:0] dw3 = 32'h0);
    dws_t body;
    dws_t want;
    ref_pkt packet;
    int action;
    int out_adp;
    int waited;
    body = make_ctl(route, dw3, data);
    want = model.control_down(pdf, body, action, out_adp);
    packet = ctl_pkt(pdf, body);
    packet.serial = serial++;
    error_rx.delete();
    if (action == 2) expect_at(out_adp, packet);
    cm_send(packet);
    if (action == 2) wait_delivered();
    if (action != 1) begin
      repeat (20) @(posedge clk);
      return;
    end
    waited = 0;
    while (error_rx.size() == 0 && waited < 3000) begin
      @(posedge clk);
      waited++;
    end
    check(error_rx.size() != 0, $sformatf("route %014h: no error notification", route));
    if (error_rx.size() == 0) return;
    check(error_rx[0][2][7:0] == want[2][7:0] && error_rx[0][2][13:8] == want[2][13:8],
          $sformatf("route %014h: notification DW3 %08h, expected code %02h adapter %0d", route,
                    error_rx[0][2], want[2][7:0], want[2][13:8]));
    error_rx.delete();
  endtask

  task automatic test_ctlroute();
    dws_t data;
    dws_t values;
    ref_pkt packet;
    bit [3:0] pdfs[] = '{PdfRead, PdfWrite, PdfNotif, PdfNotifAck, PdfHotPlug, PdfIdomReq,
                         PdfIdomResp, PdfEnhAck};
    start_all();

    // Down to ports 1 and 2 and deeper, every type; byte 1 is not compared
    // when a packet is forwarded
    foreach (pdfs[i]) begin
      data.delete();
      for (int k = 0; k < i; k++) data.push_back($urandom);
      ctl_down(pdfs[i], 56'h0303, data, $urandom);
      ctl_down(pdfs[i], 56'h0503, data, $urandom);
      ctl_down(pdfs[i], 56'h07_0103_03 & 56'hFF_FFFF, data, $urandom);
      ctl_down(pdfs[i], 56'h0309, data, $urandom);
    end
    data.delete();
    ctl_down(PdfRead, 56'h02_0503, data, req_dw3(SpaceRouter, 0, 0, 1, 0));

    // Adapters that are not downstream Lane 0 adapters
    ctl_down(PdfRead, 56'h0403, data, req_dw3(SpaceRouter, 0, 0, 1, 1));
    ctl_down(PdfRead, 56'h0603, data, req_dw3(SpaceRouter, 0, 0, 1, 1));
    ctl_down(PdfRead, 56'h0703, data, req_dw3(SpaceRouter, 0, 0, 1, 2));
    ctl_down(PdfRead, 56'h0103, data, req_dw3(SpaceRouter, 0, 0, 1, 3));
    ctl_down(PdfRead, 56'h0003_0000_0000_03, data, req_dw3(SpaceRouter, 0, 0, 1, 0));
    ctl_down(PdfWrite, 56'h2A03, data, req_dw3(SpaceRouter, 0, 0, 1, 0));

    // Local packets the router does not serve are dropped
    ctl_down(PdfIdomReq, OwnRoute, data, 32'h0);
    ctl_down(PdfIdomResp, OwnRoute, data, 32'h0);
    ctl_down(PdfEnhAck, OwnRoute, data, 32'h0);
    ctl_down(PdfHotPlug, OwnRoute, data, 32'h0);

    // Up from both downstream ports, unchanged
    foreach (pdfs[i]) begin
      for (int port = 1; port <= 2; port++) begin
        data.delete();
        for (int k = 0; k < 3 * i; k++) data.push_back($urandom);
        packet = ctl_pkt(pdfs[i], make_ctl(56'h0103 + 56'(port << 8), $urandom, data));
        packet.serial = serial++;
        lane_send(port, packet);
        wait_delivered();
      end
    end
    drain();

    // A port that is down: EvErrConn
    port_down(2);
    wait_events(events_new + 1);
    repeat (200) @(posedge clk);
    ctl_down(PdfRead, 56'h0503, data, req_dw3(SpaceRouter, 0, 0, 1, 1));
    ctl_down(PdfWrite, 56'h01_0503, data, req_dw3(SpaceRouter, 0, 0, 1, 1));

    // TopologyID Valid clear: every downward packet is local
    cfg_write1(SpaceRouter, 0, 3, {8'h00, OwnRoute[55:32]});
    cfg(0, SpaceRouter, 0, 0, 2, data, values, 56'h0303);
    cfg(0, SpaceRouter, 0, 13, 1, data, values, 56'h0503);
    cfg(0, SpaceAdapter, Down1, 8, 4, data, values, 56'h77_0703);
    cfg_write1(SpaceRouter, 0, 3, {8'h80, OwnRoute[55:32]});
    cfg_read(SpaceRouter, 0, 6, 1, values);
    drain();
    check_counters(Up);
    check_counters(Down1);
    check_counters(Down2);
    cfg_read(SpaceCounter, 0, CntCtl, 1, values);
    check(values.size() == 1 && values[0] == model.counters[0][CntCtl], $sformatf(
          "control unit Ctl counter is %0d, expected %0d", values.size() ? values[0] : 0,
          model.counters[0][CntCtl]));
  endtask

  //--------------------------------------------------------------------------
  // Hot Plug Events and notification retry

  function automatic int hotplug_count(int adapter, bit unplug, int from);
    int count;
    count = 0;
    for (int i = from; i < hotplug_log.size(); i++)
      if (hotplug_log[i][5:0] == adapter && hotplug_log[i][31] == unplug) count++;
    return count;
  endfunction

  task automatic expect_hotplug(int adapter, bit unplug, int mark, string what);
    wait_events(events_new + 1, 4000);
    check(hotplug_count(adapter, unplug, mark) == 1, $sformatf(
          "%s: %0d Hot Plug Events for adapter %0d %s, expected 1", what,
          hotplug_count(adapter, unplug, mark), adapter, unplug ? "unplug" : "plug"));
  endtask

  task automatic test_hotplug();
    int mark;
    int copies;
    int news;
    dws_t values;
    start_all(1);
    check(hotplug_count(Down1, 0, 0) == 1 && hotplug_count(Down2, 0, 0) == 1,
          "plug events of ports 1 and 2 missing");

    // Lost acknowledgement: the event comes again after 256 cycles
    mark = hotplug_log.size();
    copies = event_copies;
    acks_to_lose = 1;
    port_down(1);
    expect_hotplug(Down1, 1, mark, "unplug with a lost acknowledgement");
    repeat (700) @(posedge clk);
    check(event_copies > copies, "no copy of an event whose acknowledgement was lost");
    check(event_copies <= copies + 2, $sformatf(
          "%0d copies of an event acknowledged after its first copy", event_copies - copies));

    // Duplicated acknowledgement: the second is ignored, the next event
    // takes the next sequence number
    mark = hotplug_log.size();
    acks_to_repeat = 1;
    port_up(1);
    expect_hotplug(Down1, 0, mark, "plug with a repeated acknowledgement");
    mark = hotplug_log.size();
    port_down(2);
    expect_hotplug(Down2, 1, mark, "unplug after a repeated acknowledgement");

    // Two ports at once, with both first acknowledgements lost
    mark = hotplug_log.size();
    acks_to_lose = 2;
    fork
      port_down(1);
      port_up(2);
    join
    wait_events(events_new + 2, 6000);
    check(hotplug_count(Down1, 1, mark) == 1 && hotplug_count(Down2, 0, mark) == 1,
          "events of two ports in one cycle not both delivered once");

    // An error notification with its acknowledgement lost
    copies = event_copies;
    acks_to_lose = 1;
    cfg_read(SpaceRouter, 0, 15, 2, values);
    repeat (700) @(posedge clk);
    check(event_copies > copies, "error notification not sent again after a lost acknowledgement");

    // Every event retired: nothing more comes
    copies = event_copies;
    news = events_new;
    repeat (1200) @(posedge clk);
    check(event_copies == copies && events_new == news, $sformatf(
          "%0d copies and %0d new events after every event was acknowledged",
          event_copies - copies, events_new - news));

    // Disable Hot Plug Events on port 1, then Lock keeps DHP set
    cfg_write1(SpaceAdapter, Down1, 11, 32'h2);
    news = events_new;
    port_up(1);
    repeat (600) @(posedge clk);
    port_down(1);
    repeat (600) @(posedge clk);
    check(events_new == news, $sformatf("%0d events from a port with DHP set", events_new - news));
    cfg_write1(SpaceAdapter, Down1, 11, 32'h3);
    cfg_write1(SpaceAdapter, Down1, 11, 32'h1);
    cfg_write1(SpaceAdapter, Down1, 11, 32'h0);
    cfg_read(SpaceAdapter, Down1, 11, 1, values);
    port_up(1);
    repeat (600) @(posedge clk);
    check(events_new == news, "event from a port whose DHP write was locked out");
    cfg_write1(SpaceAdapter, Down1, 11, 32'h0);
    mark = hotplug_log.size();
    port_down(1);
    expect_hotplug(Down1, 1, mark, "unplug after DHP cleared");

    // Notification Timeout 0 sends once
    cfg_write1(SpaceRouter, 0, 4, 32'h0);
    copies = event_copies;
    acks_to_lose = 1;
    mark = hotplug_log.size();
    port_up(1);
    expect_hotplug(Down1, 0, mark, "plug with Notification Timeout 0");
    repeat (1500) @(posedge clk);
    check(event_copies == copies, "event sent again with Notification Timeout 0");
    acknowledge(PdfHotPlug, make_ctl(model.topology(), hotplug_log[hotplug_log.size()-1], values));
    mark = hotplug_log.size();
    port_down(1);
    expect_hotplug(Down1, 1, mark, "unplug after a late acknowledgement");
    check(hotplug_log.size() == events_new - 1, $sformatf(
          "%0d Hot Plug Events and %0d events in all, expected one error notification among them",
          hotplug_log.size(), events_new));
  endtask

  //--------------------------------------------------------------------------
  // USB3 tunnel from the upstream USB3 adapter across port 0

  bit [3:0] usb3_kinds[] = '{4'h0, 4'h1, 4'h2, 4'h3, 4'h7, 4'hE};

  // Ingress lane entry first, then the USB3 adapter's entry 8, then Path
  // Enable and Valid
  task automatic usb3_path(int port = 0, int hopid = 12);
    path_setup(2 * port + 1, hopid, Usb, 8, 16);
    path_setup(Usb, 8, 2 * port + 1, hopid, 8, 1, 0, 0, 32);
    cfg_write1(SpaceAdapter, Usb, 9, 32'hC000_0000);
  endtask

  function automatic ref_pkt usb3_item(bit [3:0] kind, int len);
    ref_pkt item;
    item = random_pkt(kind, 7'd0, len);
    item.serial = serial++;
    return item;
  endfunction

  // A data packet from the partner as Start, Middles and End on hopid
  task automatic usb3_from_lane(int port, int hopid, ref_pkt item, int segments = 99);
    bytes_t parts[$];
    bit [3:0] pdfs[$];
    usb3_segments(item.data, parts, pdfs);
    foreach (parts[j]) begin
      ref_pkt segment;
      if (j >= segments) break;
      segment = new(pdfs[j], 7'(hopid), parts[j].size());
      segment.data = parts[j];
      segment.serial = serial++;
      lane_send(port, segment);
    end
  endtask

  int usb3_sizes[] = '{17, 20, 255, 256, 257, 272, 273, 512, 513, 1040, 1043, 1044};

  task automatic test_usb3();
    dws_t values;
    start_all();
    usb3_path();
    repeat (4) @(posedge clk);
    check(u0_remote_term === 1'b1, "remote termination not presented after Path Enable and Valid");
    cfg_read(SpaceAdapter, Usb, 8, 2, values);
    usb.ready_percent = 60;
    lane0.ready_percent = 70;

    // Link to router and back: every kind, data packets of up to 1,024 data bytes
    for (int round = 0; round < 4; round++) begin
      foreach (usb3_kinds[k]) usb3_send(usb3_item(usb3_kinds[k], $urandom_range(32, 1)));
      foreach (usb3_sizes[i]) usb3_send(usb3_item(4'h4, usb3_sizes[i]));
      for (int i = 0; i < 8; i++) usb3_send(usb3_item(4'h4, $urandom_range(1044, 17)));
      foreach (usb3_kinds[k]) begin
        ref_pkt packet;
        packet = data_pkt(usb3_kinds[k], 12, $urandom_range(32, 1));
        lane_send(0, packet);
      end
      foreach (usb3_sizes[i]) usb3_from_lane(0, 12, usb3_item(4'h4, usb3_sizes[i]));
      for (int i = 0; i < 8; i++) usb3_from_lane(0, 12, usb3_item(4'h4, $urandom_range(1044, 17)));
    end
    drain(100000);
    check_counters(Usb, 2, 3);

    // Path Enable cleared: remote termination withdrawn, traffic dropped
    cfg_write1(SpaceAdapter, Usb, 9, 32'h4000_0000);
    repeat (4) @(posedge clk);
    check(u0_remote_term === 1'b0, "remote termination kept after Path Enable cleared");
    usb3_send(usb3_item(4'h3, 20));
    drain();
    check_counters(Usb, 2, 3);
    path_remove(Up, 12);
    path_remove(Usb, 8);
  endtask

  // Items the adapter takes and drops: unknown kind, data too short or too
  // long; the header packet behind each must still arrive
  task automatic test_usb3_framing();
    start_all();
    usb3_path();
    repeat (20) @(posedge clk);
    usb.send(usb3_item(4'h9, 8));
    usb3_send(usb3_item(4'h3, 20));
    usb.send(usb3_item(4'h4, 16));
    usb3_send(usb3_item(4'h3, 20));
    usb.send(usb3_item(4'h4, 1045));
    usb3_send(usb3_item(4'h3, 20));
    usb.send(usb3_item(4'h5, 40));
    usb3_send(usb3_item(4'h3, 20));
    predicted[Usb][CntFraming] += 4;
    drain();
    check_counters(Usb, 2, 3);
  endtask

  //--------------------------------------------------------------------------
  // Lane-to-lane throughput on a permutation: port p sends to port p+1

  localparam int Window = 20000;
  longint window_start = -1;
  longint tx_bytes[3];
  longint tx_packets[3];

  always @(posedge clk) begin
    if (!rst && window_start >= 0 && cycle >= window_start && cycle < window_start + Window) begin
      if (p0_tx_valid && p0_tx_ready && p0_tx_sop) begin
        tx_bytes[0] += 4 + length_of(p0_tx_data[31:0]);
        tx_packets[0]++;
      end
      if (p1_tx_valid && p1_tx_ready && p1_tx_sop) begin
        tx_bytes[1] += 4 + length_of(p1_tx_data[31:0]);
        tx_packets[1]++;
      end
      if (p2_tx_valid && p2_tx_ready && p2_tx_sop) begin
        tx_bytes[2] += 4 + length_of(p2_tx_data[31:0]);
        tx_packets[2]++;
      end
    end
  end

  task automatic permutation_paths(int credits = 23, int partner_alloc = 23);
    for (int port = 0; port < 3; port++)
      for (int k = 0; k < 4; k++)
        path_setup(2 * port + 1, 8 + k, 2 * ((port + 1) % 3) + 1, 16 + k, credits, 1, 0, 0,
                   partner_alloc);
    repeat (50) @(posedge clk);
  endtask

  task automatic test_throughput();
    int min_len;
    int max_len;
    int per_port;
    real rate;
    if (!$value$plusargs("min_len=%d", min_len)) min_len = 64;
    if (!$value$plusargs("max_len=%d", max_len)) max_len = 256;
    start_all();
    permutation_paths();
    lane0.full_rate = 1;
    lane1.full_rate = 1;
    lane2.full_rate = 1;
    lane0.free_delay_max = 8;
    lane1.free_delay_max = 8;
    lane2.free_delay_max = 8;

    // Enough packets to keep every port loaded past the window
    per_port = 32 * (Window + 4000) / (4 + (min_len + max_len) / 2) + 200;
    for (int i = 0; i < per_port; i++)
      for (int port = 0; port < 3; port++)
        lane_send(port, data_pkt(4'h9, 8 + $urandom_range(3), $urandom_range(max_len, min_len)));
    window_start = cycle + 2000;
    wait (cycle >= window_start + Window);
    for (int port = 0; port < 3; port++) begin
      rate = real'(tx_bytes[port]) / Window;
      $display("throughput: port %0d forwards %0.2f bytes a cycle, %0.1f Gb/s at 450 MHz (%0d packets in %0d cycles)",
               port, rate, rate * 8.0 * 0.45, tx_packets[port], Window);
      check(rate >= 22.2, $sformatf("port %0d forwards %0.2f bytes a cycle, below 22.2 (80 Gb/s)", port,
                                    rate));
    end
    drain(200000);
    check_balance();
  endtask

  //--------------------------------------------------------------------------
  // Header fault campaign: one- and two-bit faults over all 32 header bits

  task automatic test_hec();
    int count;
    int singles;
    int doubles;
    int batch;
    int doubles_at[3];
    int handled[3];
    if (!$value$plusargs("faults=%d", count)) count = 2000;
    watchdog_limit = 60 * longint'(count) + 100000;
    start_all();
    permutation_paths();
    lane0.auto_recovery = 0;
    lane1.auto_recovery = 0;
    lane2.auto_recovery = 0;
    singles = 0;
    doubles = 0;
    batch = 0;
    for (int p = 0; p < 3; p++) begin
      doubles_at[p] = 0;
      handled[p] = 0;
    end
    for (int i = 0; i < count; i++) begin
      bit [31:0] fault;
      int first;
      int second;
      int port;
      port = i % 3;
      first = $urandom_range(31);
      fault = 32'd1 << first;
      if ($urandom_range(1)) begin
        do second = $urandom_range(31); while (second == first);
        fault |= 32'd1 << second;
        doubles++;
        doubles_at[port]++;
      end else singles++;
      lane_send(port, data_pkt(4'($urandom_range(15)), 8 + $urandom_range(3), $urandom_range(28, 1)),
                fault);
      if ($urandom_range(3) == 0)
        lane_send(port, data_pkt(4'h9, 8 + $urandom_range(3), $urandom_range(256, 1)));

      // Every 96 faults: let the traffic settle, then answer the Link
      // Recovery requests so the credits lost with dropped headers come back
      if (++batch == 96 || i == count - 1) begin
        batch = 0;
        wait_delivered(20000);
        while (!lanes_idle()) @(posedge clk);
        repeat (30) @(posedge clk);
        fork
          if (lane0.lr_req_count > handled[0]) lane0.recover();
          if (lane1.lr_req_count > handled[1]) lane1.recover();
          if (lane2.lr_req_count > handled[2]) lane2.recover();
        join
        handled[0] = lane0.lr_req_count;
        handled[1] = lane1.lr_req_count;
        handled[2] = lane2.lr_req_count;
        wait_port_synced(0);
        wait_port_synced(1);
        wait_port_synced(2);
      end
    end
    drain(200000);
    $display("hec: %0d header faults, %0d of one bit and %0d of two bits, %0d Link Recovery requests",
             count, singles, doubles, lane0.lr_req_count + lane1.lr_req_count + lane2.lr_req_count);
    check(lane0.lr_req_count == doubles_at[0] && lane1.lr_req_count == doubles_at[1] &&
          lane2.lr_req_count == doubles_at[2], $sformatf(
          "Link Recovery requests %0d %0d %0d for %0d %0d %0d dropped headers", lane0.lr_req_count,
          lane1.lr_req_count, lane2.lr_req_count, doubles_at[0], doubles_at[1], doubles_at[2]));
    for (int port = 0; port < 3; port++) check_counters(2 * port + 1);
    check_balance();
  endtask

  task automatic run_test(string name);
    case (name)
      "enum": test_enum();
      "ctlroute": test_ctlroute();
      "hotplug": test_hotplug();
      "usb3": test_usb3();
      "usb3_framing": test_usb3_framing();
      "throughput": test_throughput();
      "hec": test_hec();
      default: fail($sformatf("no test called %s", name));
    endcase
  endtask
