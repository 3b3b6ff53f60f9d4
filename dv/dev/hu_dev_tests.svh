// Top-level tests of the device build

  // Control packet types the reference model does not build itself
  localparam bit [3:0] PdfIdomReq = 4'h6;
  localparam bit [3:0] PdfIdomResp = 4'h7;
  localparam bit [3:0] PdfEnhAck = 4'h8;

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
    for (int adp = 0; adp <= model.max_adapter(); adp++) begin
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

    // Lane Disable drives the pin and reads back as Lane State Disabled
    cfg_write1(SpaceAdapter, Down2, 9, 32'h0000_4000);
    repeat (4) @(posedge clk);
    check(p2_lane_disable === 1'b1 && p1_lane_disable === 1'b0 && p0_lane_disable === 1'b0,
          "Lane Disable of adapter 5 not on p2_lane_disable alone");
    cfg_read(SpaceAdapter, Down2, 8, 4, values);
    cfg_read(SpaceAdapter, 6, 8, 4, values);
    cfg_write1(SpaceAdapter, Down2, 9, 32'h0);
    repeat (4) @(posedge clk);
    check(p2_lane_disable === 1'b0, "p2_lane_disable stays high after Lane Disable is cleared");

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
    item = (kind == 4'h4) ? usb3_data_pkt(len) : random_pkt(kind, 7'd0, len);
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
      for (int i = 0; i < 8; i++) usb3_send(usb3_item(4'h4, $urandom_range(1044, 20)));
      foreach (usb3_kinds[k]) begin
        ref_pkt packet;
        packet = data_pkt(usb3_kinds[k], 12, $urandom_range(32, 1));
        lane_send(0, packet);
      end
      foreach (usb3_sizes[i]) usb3_from_lane(0, 12, usb3_item(4'h4, usb3_sizes[i]));
      for (int i = 0; i < 8; i++) usb3_from_lane(0, 12, usb3_item(4'h4, $urandom_range(1044, 20)));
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
  // Four paths per port on a permutation: port p sends to port p+1

  task automatic permutation_paths(int credits = 23, int partner_alloc = 23);
    for (int port = 0; port < 3; port++)
      for (int k = 0; k < 4; k++)
        path_setup(2 * port + 1, 8 + k, 2 * ((port + 1) % 3) + 1, 16 + k, credits, 1, 0, 0,
                   partner_alloc);
    repeat (50) @(posedge clk);
  endtask

  //--------------------------------------------------------------------------
  // Header fault campaign: one- and two-bit faults over all 32 header bits

  task automatic test_hec();
    int count;
    int singles;
    int doubles;
    int batch;
    int length_singles;
    int doubles_at[3];
    int handled[3];
    if (!$value$plusargs("faults=%d", count)) count = 2000;
    watchdog_limit = 60 * longint'(count) + 100000;
    start_all();
    permutation_paths();
    lane0.auto_recovery = 0;
    lane1.auto_recovery = 0;
    lane2.auto_recovery = 0;

    // Packed as tight as the spacing rule allows, so a dropped header is
    // followed at once by a start that only the earlier window governs
    lane0.full_rate = 1;
    lane1.full_rate = 1;
    lane2.full_rate = 1;
    singles = 0;
    doubles = 0;
    length_singles = 0;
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

      // Every eighth fault is one bit of Length, which sets the window
      if (i % 8 == 0) begin
        first = $urandom_range(15, 8);
        length_singles++;
      end
      fault = 32'd1 << first;
      if (i % 8 != 0 && $urandom_range(1)) begin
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
    $display("hec: %0d header faults, %0d of one bit (%0d in Length) and %0d of two bits, %0d Link Recovery requests",
             count, singles, length_singles, doubles,
             lane0.lr_req_count + lane1.lr_req_count + lane2.lr_req_count);
    check(lane0.lr_req_count == doubles_at[0] && lane1.lr_req_count == doubles_at[1] &&
          lane2.lr_req_count == doubles_at[2], $sformatf(
          "Link Recovery requests %0d %0d %0d for %0d %0d %0d dropped headers", lane0.lr_req_count,
          lane1.lr_req_count, lane2.lr_req_count, doubles_at[0], doubles_at[1], doubles_at[2]));
    for (int port = 0; port < 3; port++) check_counters(2 * port + 1);
    check_balance();
  endtask

  //--------------------------------------------------------------------------
  // Upstream disconnect with port 2 held back

  longint loss_at = -1;
  bit loss_armed = 0;
  longint last_beat_after[3];
  int starts_after[3];
  bit open_at_loss[3];
  int unpoisoned_ends[3];
  int u3_beats_after = 0;
  longint remote_term_off = -1;
  longint lr_req_after[3];
  int syncs_after = 0;
  int held_after = 0;
  longint sync_done_after[3];

  // Per port: in a packet, sampled on every accepted beat
  bit tx_open[3];

  function automatic void watch_port(int port, bit crec_valid, bit [25:0] crec, bit lr);
    bit closes;
    bit one_beat;
    if (pin_tx_valid[port] && pin_tx_ready[port]) begin
      closes = ends_open(pin_tx_sop[port], pin_tx_eop[port], pin_tx_sop_dw[port],
                         pin_tx_eop_dw[port]);
      one_beat = pin_tx_sop[port] && pin_tx_eop[port] && !closes;
      if (loss_at >= 0 && cycle > loss_at) begin
        last_beat_after[port] = cycle - loss_at;
        if (closes && open_at_loss[port] && !pin_tx_poison[port] && cycle <= loss_at + 400)
          unpoisoned_ends[port]++;
        if (closes) open_at_loss[port] = 0;
        if (pin_tx_sop[port] && cycle <= loss_at + 400) begin
          starts_after[port]++;
          open_at_loss[port] = !one_beat;
          if (one_beat && !pin_tx_poison[port]) unpoisoned_ends[port]++;
          $display("disconnect: port %0d starts a packet %0d cycles after upstream loss", port,
                   cycle - loss_at);
        end
      end
      if (closes) tx_open[port] = 0;
      if (pin_tx_sop[port]) tx_open[port] = !one_beat;
    end
    if (loss_at >= 0 && cycle > loss_at) begin
      if (lr && lr_req_after[port] < 0) lr_req_after[port] = cycle - loss_at;
      if (crec_valid && crec[25:23] == RecSync) begin
        syncs_after++;
        if (crec[7:0] != 0) held_after++;
      end
      if (crec_valid && crec[25:23] == RecSyncDone && sync_done_after[port] < 0)
        sync_done_after[port] = cycle - loss_at;
    end
  endfunction

  always @(posedge clk) begin
    if (!rst) begin
      if (loss_armed && loss_at < 0 && !p0_link_up) begin
        loss_at = cycle;
        for (int p = 0; p < 3; p++) open_at_loss[p] = tx_open[p];
      end
      watch_port(0, p0_crec_out_valid, p0_crec_out, p0_lr_req);
      watch_port(1, p1_crec_out_valid, p1_crec_out, p1_lr_req);
      watch_port(2, p2_crec_out_valid, p2_crec_out, p2_lr_req);
      if (loss_at >= 0 && cycle > loss_at + 2 && u0_out_valid && u0_out_ready) u3_beats_after++;
      if (loss_at >= 0 && remote_term_off < 0 && !u0_remote_term) remote_term_off = cycle - loss_at;
    end
  end

  function automatic void forget_counts();
    for (int a = 0; a < RefNumAdp; a++) for (int c = 0; c < 8; c++) predicted[a][c] = 0;
    data_in = 0;
    data_out = 0;
    poisoned_predicted = 0;
    control_drops = 0;
  endfunction

  task automatic test_disconnect();
    int budget;
    longint figure;
    dws_t values;
    start_all();
    permutation_paths(20, 20);
    usb3_path();
    for (int p = 0; p < 3; p++) begin
      last_beat_after[p] = 0;
      starts_after[p] = 0;
      unpoisoned_ends[p] = 0;
      lr_req_after[p] = -1;
      sync_done_after[p] = -1;
    end

    // Port 2 holds its ready low while everything heads for it and beyond
    lane2.ready_percent = 0;
    lane1.ready_percent = 50;
    for (int i = 0; i < 150; i++)
      for (int port = 0; port < 3; port++)
        lane_send(port, data_pkt(4'h9, 8 + $urandom_range(3), $urandom_range(256, 1)));
    usb3_from_lane(0, 12, usb3_item(4'h4, 1044), 3);
    repeat (1500) @(posedge clk);

    // Upstream loss
    allow_loss_all();
    lane0.send_q.delete();
    lane1.send_q.delete();
    lane2.send_q.delete();
    while (!lanes_idle()) @(posedge clk);
    loss_armed = 1;
    port_down(0);
    lane2.ready_percent = 100;
    model.reset();
    cm_forget();
    u3_open = 0;
    forget_counts();
    repeat (400) @(posedge clk);
    $display("disconnect: upstream loss at cycle %0d", loss_at);

    figure = 0;
    for (int p = 1; p < 3; p++) if (last_beat_after[p] > figure) figure = last_beat_after[p];
    $display("disconnect: last beat of old traffic %0d cycles after upstream loss, %0d packets started after it",
             figure, starts_after[1] + starts_after[2]);
    $display("disconnect: lr_req on ports 1 and 2 after %0d and %0d cycles, their resync done after %0d and %0d, remote termination off after %0d",
             lr_req_after[1], lr_req_after[2], sync_done_after[1], sync_done_after[2], remote_term_off);
    check(figure <= 300, $sformatf("old traffic leaves %0d cycles after upstream loss", figure));
    check(unpoisoned_ends[1] + unpoisoned_ends[2] == 0, $sformatf(
          "%0d packets half sent at upstream loss or started after it ended without poison",
          unpoisoned_ends[1] + unpoisoned_ends[2]));
    check(u3_beats_after == 0, $sformatf("%0d USB3 beats after upstream loss", u3_beats_after));
    check(remote_term_off >= 0 && remote_term_off <= 2, $sformatf(
          "remote termination withdrawn %0d cycles after upstream loss", remote_term_off));
    check(lr_req_after[1] >= 0 && lr_req_after[2] >= 0, "no lr_req on a downstream port after upstream loss");
    check(sync_done_after[1] >= 0 && sync_done_after[2] >= 0, "downstream ports did not resynchronize");
    check(syncs_after > 0 && held_after == 0, $sformatf(
          "%0d of %0d SYNC records after upstream loss report cells held", held_after, syncs_after));

    // The link returns: no cell held, nothing left configured
    port_up(0);
    check(held_after == 0, "port 0 resync after upstream loss reports cells held");
    enumerate();
    for (int adp = 1; adp < 8; adp += 2) cfg_read(SpacePath, adp, 0, 60, values);
    for (int adp = 1; adp < 8; adp += 2) cfg_read(SpacePath, adp, 60, 60, values);
    cfg_read(SpaceAdapter, Usb, 8, 2, values);

    // New paths between the ports that stayed up carry traffic on resynced credits
    loss_armed = 0;
    for (int k = 0; k < 4; k++) begin
      path_setup(Down1, 8 + k, Down2, 24 + k, 20, 1, 0, 0, 20);
      path_setup(Down2, 8 + k, Down1, 24 + k, 20, 1, 0, 0, 20);
    end
    for (int i = 0; i < 200; i++)
      lane_send(1 + (i % 2), data_pkt(4'h9, 8 + $urandom_range(3), $urandom_range(256, 1)));
    drain();
  endtask

  //--------------------------------------------------------------------------
  // Unplug of port 1 during a Start-Middle-End sequence with a notification
  // outstanding

  task automatic test_unplug_sme();
    int mark;
    int copies;
    dws_t none;
    dws_t values;
    start_all(1);
    usb3_path(1, 12);
    usb3_from_lane(1, 12, usb3_item(4'h4, 600));
    drain();

    // An error notification left unacknowledged
    acks_enabled = 0;
    ctl_down(PdfRead, 56'h0403, none, req_dw3(SpaceRouter, 0, 0, 1, 0));
    loss_at = -1;

    // Start and two Middles of a 1044-byte data packet, then the unplug
    usb3_from_lane(1, 12, usb3_item(4'h4, 1044), 3);
    repeat (300) @(posedge clk);
    mark = hotplug_log.size();
    copies = event_copies;
    remote_term_off = -1;
    port_down(1);
    u3_open = 0;
    predicted[Usb][CntFraming] += 3;
    for (int h = 1; h < 128; h++) model.path_space[Down1][2*h+1][31] = 0;
    repeat (10) @(posedge clk);
    check(u0_remote_term === 1'b0, "remote termination kept after the USB3 path's port was unplugged");

    // The outstanding event is acknowledged late, then the unplug comes
    acks_enabled = 1;
    wait_events(events_new + 1, 4000);
    check(event_copies > copies, "no copy of the outstanding notification");
    check(hotplug_count(Down1, 1, mark) == 1, "no unplug event after the outstanding notification");
    repeat (300) @(posedge clk);
    check_counters(Usb, 2, 3);
    cfg_read(SpacePath, Down1, 24, 2, values);
    cfg_read(SpacePath, Usb, 16, 2, values);

    // Plugged again: a whole data packet passes, so nothing was left behind
    mark = hotplug_log.size();
    port_up(1);
    expect_hotplug(Down1, 0, mark, "plug after the unplug");
    usb3_path(1, 12);
    usb3_from_lane(1, 12, usb3_item(4'h4, 1044));
    usb3_send(usb3_item(4'h4, 700));
    drain();
  endtask

  //--------------------------------------------------------------------------
  // Valid cleared and rewritten while old packets sit in the shared buffer

  task automatic test_revalid();
    dws_t values;
    int old_count;
    int old_delivered;
    start_all();
    lane2.ready_percent = 0;
    lane1.send_shared[8] = 1;
    path_setup(Down1, 8, Down2, 16, 2, 1, 1, 0, 64);
    old_count = 30;
    for (int i = 0; i < old_count; i++) lane_send(1, data_pkt(4'h9, 8, 200));
    repeat (600) @(posedge clk);
    allow_loss_all();

    // Flush, then Valid again with the same entry
    path_remove(Down1, 8);
    repeat (200) @(posedge clk);
    path_setup(Down1, 8, Down2, 16, 2, 1, 1, 0, 64);
    for (int i = 0; i < 10; i++) lane_send(1, data_pkt(4'h9, 8, $urandom_range(256, 1)));
    repeat (300) @(posedge clk);
    lane2.ready_percent = 100;
    drain();
    old_delivered = delivered - 10;
    cfg_read(SpaceCounter, Down1, 0, 8, values);
    check(values.size() == 8 && old_delivered + values[CntNoPath] == old_count, $sformatf(
          "%0d old packets delivered and %0d flushed, %0d sent", old_delivered,
          values.size() ? values[CntNoPath] : 0, old_count));
    check(values.size() == 8 && values[CntOverflow] == 0, "overflow drops on a path within its credits");
    $display("revalid: %0d of %0d old packets delivered, the rest flushed", old_delivered, old_count);
  endtask

  //--------------------------------------------------------------------------
  // Credit cases

  // Poisoned packets at a lane egress: the credit comes back without an ADD
  task automatic test_poison_refund();
    dws_t values;
    int poisoned;
    start_all();
    path_setup(Down1, 8, Down2, 16, 8, 1, 0, 0, 2);
    for (int i = 0; i < 8; i++) begin
      lane_send(1, data_pkt(4'h9, 8, 256), 0, -1);
      lane_send(1, data_pkt(4'h9, 8, 100), 0, -3);
    end
    for (int i = 0; i < 16; i++) lane_send(1, data_pkt(4'h9, 8, $urandom_range(256, 1)));
    drain();
    poisoned = 0;
    for (int adp = 3; adp <= 5; adp += 2) begin
      cfg_read(SpaceCounter, adp, 0, 8, values);
      if (values.size() == 8) poisoned += values[CntPoisoned];
    end
    check(poisoned == 16, $sformatf("%0d packets counted Poisoned, expected 16", poisoned));
    predicted[Down1][CntFraming] = 16;
    check_counters(Down1, 0, 4);
    check_balance();
  endtask

  // Sent past the credits: NoPath and Overflow drops come back at once by HopID
  task automatic lane_force(int port, ref_pkt packet);
    predict(2 * port + 1, packet, 0, 0);
    if (spacing_track[port]) sent_order[port].push_back(last_sent);
    data_in++;
    case (port)
      0: lane0.drive_packet_now(packet);
      1: lane1.drive_packet_now(packet);
      default: lane2.drive_packet_now(packet);
    endcase
  endtask

  task automatic test_drop_return();
    dws_t values;
    int sent;
    start_all();
    path_setup(Down1, 8, Down2, 16, 2, 1, 0, 0, 64);
    lane2.ready_percent = 0;
    repeat (20) @(posedge clk);
    for (int i = 0; i < 6; i++) lane_force(1, data_pkt(4'h9, 40 + i, 64));
    sent = 24;
    for (int i = 0; i < sent; i++) lane_force(1, data_pkt(4'h9, 8, 256));
    allow_loss_all();
    repeat (300) @(posedge clk);
    lane2.ready_percent = 100;
    drain();
    cfg_read(SpaceCounter, Down1, 0, 8, values);
    check(values.size() == 8 && values[CntNoPath] == 6, "NoPath drops not counted");
    check(values.size() == 8 && values[CntOverflow] > 0 && values[CntOverflow] + delivered == sent,
          $sformatf("%0d delivered and %0d overflow drops of %0d sent past the credits", delivered,
                    values.size() ? values[CntOverflow] : 0, sent));
    $display("drop_return: %0d delivered, %0d overflow drops", delivered,
             values.size() ? values[CntOverflow] : 0);
    check_balance();
  endtask

  // Dedicated and shared classes agree at both ends, through a resync with
  // cells held
  int last_held[3][128];
  always @(posedge clk) begin
    if (!rst && p1_crec_out_valid && p1_crec_out[25:23] == RecSync)
      last_held[1][p1_crec_out[22:16]] = p1_crec_out[7:0];
  end

  task automatic test_class_agree();
    dws_t values;
    int held;
    start_all();
    lane2.ready_percent = 0;
    lane1.send_shared[8] = 1;
    path_setup(Down1, 8, Down2, 16, 2, 1, 1, 0, 64);
    for (int i = 0; i < 24; i++) lane_send(1, data_pkt(4'h9, 8, 256));
    repeat (600) @(posedge clk);
    check(lane1.idle(), "partner could not send 24 packets on 2 dedicated and 32 shared credits");
    lane1.recover();
    wait_port_synced(1);
    held = last_held[1][8];
    check(held > 2, $sformatf("resync holds %0d cells for the path, expected more than its 2", held));
    check(lane1.tx_credit.shared == LanePool - (held - 2) && lane1.tx_credit.credit[8] == 2 - held,
          $sformatf("after resync with %0d held: shared %0d, credit %0d", held, lane1.tx_credit.shared,
                    lane1.tx_credit.credit[8]));
    for (int i = 0; i < 8; i++) lane_send(1, data_pkt(4'h9, 8, 256));
    repeat (200) @(posedge clk);
    lane2.ready_percent = 100;
    drain();
    cfg_read(SpaceCounter, Down1, 0, 8, values);
    check(values.size() == 8 && values[CntOverflow] == 0, "overflow drops while the partner kept to its credits");
    check_balance();
  endtask

  // Link Recovery while the router is in the middle of a packet to port 2
  task automatic test_recovery_mid();
    dws_t values;
    start_all();
    for (int k = 0; k < 4; k++) path_setup(Down1, 8 + k, Down2, 16 + k, 20, 1, 0, 0, 20);
    lane2.ready_percent = 40;
    for (int i = 0; i < 300; i++) lane_send(1, data_pkt(4'h9, 8 + $urandom_range(3), $urandom_range(256, 128)));
    allow_loss_all();
    for (int r = 0; r < 12; r++) begin
      repeat ($urandom_range(400, 100)) @(posedge clk);
      lane2.recover();
    end

    // Recoveries that cut into the resynchronization of the one before
    for (int r = 0; r < 4; r++) begin
      repeat ($urandom_range(120, 30)) @(posedge clk);
      lane2.recover();
    end
    drain(100000);
    for (int i = 0; i < 4; i++) lane_send(1, data_pkt(4'h9, 8 + i, 64));
    drain();
    cfg_read(SpaceCounter, Down2, 0, 8, values);
    $display("recovery_mid: %0d recoveries, %0d packets cut, %0d lost, LinkDiscard %0d", lane2.recoveries,
             lane2.partial_count, missing_allowed, values.size() ? values[CntLinkDiscard] : 0);
    check(values.size() == 8 && values[CntLinkDiscard] == missing_allowed &&
          lane2.partial_count == missing_allowed, "packets cut by Link Recovery not all counted as LinkDiscard");
    check(lane2.partial_count > 0, "no packet was cut by Link Recovery");
    check_balance();
  endtask

  //--------------------------------------------------------------------------
  // Reset in mid-traffic, then a control packet in the first cycle after it

  task automatic test_reset();
    dws_t body;
    dws_t none;
    dws_t want;
    ref_pkt control;
    int action;
    int out_adp;
    int waited;
    bit found;
    start_all();
    permutation_paths();
    for (int i = 0; i < 300; i++)
      lane_send(i % 3, data_pkt(4'h9, 8 + $urandom_range(3), $urandom_range(256, 1)));
    repeat (400) @(posedge clk);

    // Whatever is in flight is lost; the links stay up through the reset
    allow_loss_all();
    lane0.send_q.delete();
    lane1.send_q.delete();
    lane2.send_q.delete();
    while (!lanes_idle()) @(posedge clk);
    reset_watch = 1;
    rst <= 1;
    repeat (6) @(posedge clk);
    model.reset();
    cm_forget();
    forget_counts();
    forget_expected();
    ctl_rx.delete();
    body = make_ctl(0, req_dw3(SpaceRouter, 0, 0, 2, 0), none);
    want = model.control_down(PdfRead, body, action, out_adp);
    control = ctl_pkt(PdfRead, body);
    rst <= 0;
    lane0.drive_packet_now(control);
    @(negedge clk);
    check(first_sop[0], "the Read Request did not start in the first cycle after reset");
    found = 0;
    waited = 0;
    while (!found && waited < 3000) begin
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
    check(found, "Read Request in the first cycle after reset got no matching response");

    // Credits resynchronize on links that stayed up; traffic again
    wait_port_synced(0);
    wait_port_synced(1);
    wait_port_synced(2);
    enumerate();
    permutation_paths();
    for (int i = 0; i < 150; i++)
      lane_send(i % 3, data_pkt(4'h9, 8 + $urandom_range(3), $urandom_range(256, 1)));
    drain();
    check_balance();
  endtask

  //--------------------------------------------------------------------------
  // Idle lane-to-lane header latency

  longint rx_sop_at[3][$];
  longint tx_sop_at[3][$];
  always @(posedge clk) begin
    if (!rst) begin
      if (p0_rx_valid && p0_rx_sop) rx_sop_at[0].push_back(cycle);
      if (p1_rx_valid && p1_rx_sop) rx_sop_at[1].push_back(cycle);
      if (p2_rx_valid && p2_rx_sop) rx_sop_at[2].push_back(cycle);
      if (p0_tx_valid && p0_tx_sop && p0_tx_ready) tx_sop_at[0].push_back(cycle);
      if (p1_tx_valid && p1_tx_sop && p1_tx_ready) tx_sop_at[1].push_back(cycle);
      if (p2_tx_valid && p2_tx_sop && p2_tx_ready) tx_sop_at[2].push_back(cycle);
    end
  end

  // One 64-byte packet at a time, at every receive start DW of every port
  task automatic test_latency();
    int latency;
    int worst;
    start_all();
    permutation_paths();
    repeat (200) @(posedge clk);
    worst = 0;
    for (int port = 0; port < 3; port++) begin
      int next;
      next = (port + 1) % 3;
      for (int start_dw = 0; start_dw < 8; start_dw++) begin
        lane_item item;
        rx_sop_at[port].delete();
        tx_sop_at[next].delete();
        item = new(data_pkt(4'h9, 8, 64));
        item.start_dw = start_dw;
        lane_send_item(port, item);
        drain();
        if (rx_sop_at[port].size() != 1 || tx_sop_at[next].size() < 1) begin
          fail($sformatf("latency: %0d headers into port %0d and %0d out of port %0d",
                         rx_sop_at[port].size(), port, tx_sop_at[next].size(), next));
          continue;
        end
        latency = int'(tx_sop_at[next][0] - rx_sop_at[port][0]);
        if (latency > worst) worst = latency;
        $display("latency: port %0d to port %0d, start DW %0d, idle header latency %0d cycles", port,
                 next, start_dw, latency);
        check(latency <= 14, $sformatf(
              "port %0d to port %0d, start DW %0d: idle header latency %0d cycles, above 14", port,
              next, start_dw, latency));
      end
    end
    $display("latency: worst idle header latency %0d cycles (target 14)", worst);
  endtask

  // A 256-byte packet directly followed by a 4-byte one
  task automatic test_back2back();
    start_all();
    permutation_paths();
    lane1.full_rate = 1;
    for (int i = 0; i < 24; i++) begin
      lane_send(1, data_pkt(4'h9, 8 + (i % 2), 256));
      lane_send(1, data_pkt(4'h9, 8 + (i % 2), 4));
    end
    for (int i = 0; i < 24; i++) begin
      lane_send(1, data_pkt(4'h9, 8, 256));
      lane_send(1, data_pkt(4'h9, 9, 4));
    end
    drain();
    check_balance();
  endtask

  //--------------------------------------------------------------------------
  // Sleep and wake

  task automatic raw_read(int space, int adp, int addr, int size, output dws_t data);
    dws_t none;
    dws_t answer;
    bit [3:0] answer_pdf;
    bit ok;
    request(PdfRead, own_route(), space, adp, addr, size, none, answer, answer_pdf, ok);
    data.delete();
    if (ok && answer_pdf == PdfRead) for (int i = 3; i < answer.size() - 1; i++) data.push_back(answer[i]);
    check(ok && answer_pdf == PdfRead, $sformatf("read of space %0d DW %0h not answered", space, addr));
  endtask

  task automatic test_sleep();
    dws_t values;
    start_all();
    permutation_paths();
    for (int i = 0; i < 60; i++)
      lane_send(i % 3, data_pkt(4'h9, 8 + $urandom_range(3), $urandom_range(256, 1)));
    drain();

    // Sleep with every store empty: state 3, Sleep Ready and the pin
    cfg_write1(SpaceRouter, 0, 5, 32'h8000_0001);
    repeat (50) @(posedge clk);
    raw_read(SpaceRouter, 0, 6, 1, values);
    check(values.size() == 1 && values[0][5:4] == 3 && values[0][0] == 1, $sformatf(
          "ROUTER_CS_6 reads %08h in Sleep, expected state 3 and Sleep Ready", values.size() ? values[0] : 0));
    check(sleep_ready === 1'b1, "sleep_ready low in Sleep");

    // The datapath keeps running in Sleep
    for (int i = 0; i < 30; i++)
      lane_send(i % 3, data_pkt(4'h9, 8 + $urandom_range(3), $urandom_range(256, 1)));
    drain();

    // Wake: Sleep, Configuration Valid and TopologyID Valid clear, paths kept
    @(posedge clk);
    wake <= 1;
    @(posedge clk);
    wake <= 0;
    repeat (20) @(posedge clk);
    model.router_space[5] = 32'h0;
    model.router_space[3][31] = 0;
    check(sleep_ready === 1'b0, "sleep_ready high after wake");
    cfg_read(SpaceRouter, 0, 0, 8, values);
    check(values.size() == 8 && values[6][5:4] == 1, "router not Uninitialized Plugged after wake");
    cfg_read(SpacePath, Down1, 16, 8, values);
    for (int i = 0; i < 30; i++)
      lane_send(i % 3, data_pkt(4'h9, 8 + $urandom_range(3), $urandom_range(256, 1)));
    drain();
    enumerate();
    check_balance();
  endtask

  //--------------------------------------------------------------------------
  // Counter sets of a path with CE and a Counter ID

  task automatic test_counter_sets();
    dws_t data;
    dws_t values;
    int delivered_before;
    int set_packets;
    int overflow;
    start_all();

    // Port 1 HopID 8 counts in set 2, HopID 9 has Counter ID 8 and counts nothing
    lane2.grant(16, 64, 0);
    lane2.grant(17, 64, 0);
    data.push_back(path_dw0(Down2, 16, 2));
    data.push_back(path_dw1(1, 1, 0, 0) | (32'd2 << 12) | (32'd1 << 23));
    data.push_back(path_dw0(Down2, 17, 4));
    data.push_back(path_dw1(1, 1, 0, 0) | (32'd8 << 12) | (32'd1 << 23));
    cfg_write(SpacePath, Down1, 16, data);

    // Packets, poisoned packets, then overflow past the credits
    for (int i = 0; i < 10; i++) lane_send(1, data_pkt(4'h9, 8, $urandom_range(256, 1)));
    for (int i = 0; i < 3; i++) lane_send(1, data_pkt(4'h9, 8, 64), 0, -2);
    for (int i = 0; i < 5; i++) lane_send(1, data_pkt(4'h9, 9, 64));
    drain();
    lane2.ready_percent = 0;
    repeat (20) @(posedge clk);
    delivered_before = delivered;
    for (int i = 0; i < 20; i++) lane_force(1, data_pkt(4'h9, 8, 256));
    allow_loss_all();
    repeat (300) @(posedge clk);
    lane2.ready_percent = 100;
    drain();
    cfg_read(SpaceCounter, Down1, 0, 40, values);
    if (values.size() != 40) return;
    overflow = values[CntOverflow];
    set_packets = 10 + 3 + (delivered - delivered_before);
    $display("counter_sets: set 2 reads packets %0d drops %0d poisoned %0d, Overflow %0d",
             values[8+8], values[8+9], values[8+10], overflow);
    check(overflow > 0, "no overflow drops for the counter set");
    check(values[8+8] == set_packets && values[8+9] == overflow && values[8+10] == 3 &&
          values[8+11] == 0, $sformatf("set 2 reads %0d %0d %0d %0d, expected %0d %0d 3 0",
                                       values[8+8], values[8+9], values[8+10], values[8+11],
                                       set_packets, overflow));
    for (int n = 0; n < 8; n++)
      if (n != 2)
        check(values[8+4*n] == 0 && values[9+4*n] == 0 && values[10+4*n] == 0, $sformatf(
              "set %0d counts for a path that does not select it", n));
    cfg_write1(SpaceCounter, Down1, 8 + 8, 32'h1234);
    cfg_read(SpaceCounter, Down1, 8 + 8, 1, values);
    check(values.size() == 1 && values[0] == 0, "set counter not cleared by a write");
  endtask

  //--------------------------------------------------------------------------
  // Random mix: every port loaded with backpressure, corrected headers,
  // framing faults and configuration reads between the packets

  task automatic test_mix();
    int count;
    dws_t values;
    if (!$value$plusargs("packets=%d", count)) count = 1500;
    start_all();
    permutation_paths(12, 12);
    for (int k = 0; k < 4; k++) begin
      path_setup(Up, 20 + k, Down2, 40 + k, 8, 1 + k, 1, 1, 8, 1);
      path_setup(Down2, 20 + k, Down1, 40 + k, 8, 4 - k, 1, 0, 8);
    end
    lane0.ready_percent = $urandom_range(100, 40);
    lane1.ready_percent = $urandom_range(100, 40);
    lane2.ready_percent = $urandom_range(100, 40);
    lane0.send_shared[20] = 1;
    lane0.send_shared[21] = 1;
    for (int i = 0; i < count; i++) begin
      int port;
      int hopid;
      bit [31:0] fault;
      int dw_delta;
      port = $urandom_range(2);
      hopid = (port != 1 && $urandom_range(1)) ? 20 + $urandom_range(3) : 8 + $urandom_range(3);
      fault = ($urandom_range(15) == 0) ? 32'd1 << $urandom_range(31) : 0;
      dw_delta = ($urandom_range(31) == 0) ? -1 : 0;
      lane_send(port, data_pkt(4'($urandom_range(15)), hopid, $urandom_range(256, 1)), fault, dw_delta);
      if (i % 100 == 99) cfg_read(SpaceCounter, 2 * $urandom_range(2) + 1, 0, 8, values);
    end
    drain(200000);
    for (int port = 0; port < 3; port++) check_counters(2 * port + 1);
    check_balance();
  endtask

  // Valid cleared at this hop while the partner keeps sending on it and on
  // a second path that shares the pool: the drops come back by HopID and the
  // second path never stalls
  task automatic test_valid_clear_live();
    start_all();
    path_setup(Down1, 8, Down2, 16, 4, 1, 1, 0, 64);
    path_setup(Down1, 9, Down2, 17, 4, 1, 1, 0, 64);
    lane1.send_shared[8] = 1;
    lane1.send_shared[9] = 1;
    lane2.ready_percent = 50;
    for (int i = 0; i < 200; i++) lane_send(1, data_pkt(4'h9, 8 + (i % 2), $urandom_range(256, 1)));
    repeat (300) @(posedge clk);
    allow_loss_all();
    path_remove(Down1, 8);
    for (int i = 0; i < 200; i++) lane_send(1, data_pkt(4'h9, 8 + (i % 2), $urandom_range(256, 1)));
    drain(100000);
    check_balance();
  endtask

  // A path revalidated with a smaller allocation while its packets are in
  // flight; drops are counted and no credit is lost
  task automatic test_revalid_shrink();
    start_all();
    lane2.ready_percent = 20;
    lane1.send_shared[8] = 1;
    path_setup(Down1, 8, Down2, 16, 20, 1, 1, 0, 64);
    path_setup(Down1, 10, Down2, 18, 8, 1, 1, 0, 64);
    lane1.send_shared[10] = 1;
    for (int i = 0; i < 120; i++) lane_send(1, data_pkt(4'h9, (i % 3 == 0) ? 10 : 8, $urandom_range(256, 64)));
    repeat (200) @(posedge clk);
    allow_loss_all();
    path_remove(Down1, 8);
    path_setup(Down1, 8, Down2, 16, 3, 1, 1, 0, 64);
    for (int i = 0; i < 60; i++) lane_send(1, data_pkt(4'h9, (i % 3 == 0) ? 10 : 8, $urandom_range(256, 64)));
    repeat (400) @(posedge clk);
    lane2.ready_percent = 100;
    drain(100000);
    check_balance();
  endtask

  // More poisoned segments than the tunnel has credits, then whole packets
  task automatic test_usb3_poison();
    start_all();
    usb3_path();
    repeat (20) @(posedge clk);
    for (int i = 0; i < 24; i++) begin
      ref_pkt segment;
      segment = data_pkt(4'h4, 12, 16);
      lane_send(0, segment, 0, -1);
    end
    u3_open = 0;
    for (int i = 0; i < 6; i++) usb3_from_lane(0, 12, usb3_item(4'h4, $urandom_range(1044, 20)));
    drain();
    check_counters(Up, 0, 4);

    // Each poisoned segment ends at the lane buffer (Poisoned) or at the
    // reassembly (Framing), depending on how far cut-through got
    begin
      dws_t lane_counts;
      dws_t usb_counts;
      cfg_read(SpaceCounter, Up, 0, 8, lane_counts);
      cfg_read(SpaceCounter, Usb, 0, 8, usb_counts);
      if (lane_counts.size() == 8 && usb_counts.size() == 8)
        check(lane_counts[CntPoisoned] + usb_counts[CntFraming] == 24, $sformatf(
              "24 poisoned segments end as %0d Poisoned at adapter 1 and %0d Framing at adapter 7",
              lane_counts[CntPoisoned], usb_counts[CntFraming]));
    end
  endtask

  task automatic run_test(string name);
    case (name)
      "enum": test_enum();
      "adp_types": begin
        port_up(0);
        test_adp_types();
      end
      "pcie_cap": begin
        port_up(0);
        test_pcie_cap();
      end
      "pcie_traffic": begin
        start_all();
        pcie_traffic_one(8, 0, 30, 31);
        pcie_traffic_one(9, 1, 32, 33);
      end
      "pcie_os": begin
        start_all();
        pcie_os_one(8, 0, 30, 31, 6);
        pcie_os_one(9, 1, 32, 33, 6);
      end
      "ctlroute": test_ctlroute();
      "hotplug": test_hotplug();
      "usb3": test_usb3();
      "usb3_framing": test_usb3_framing();
      "throughput": test_throughput();
      "hec": test_hec();
      "disconnect": test_disconnect();
      "unplug_sme": test_unplug_sme();
      "revalid": test_revalid();
      "poison_refund": test_poison_refund();
      "drop_return": test_drop_return();
      "class_agree": test_class_agree();
      "recovery_mid": test_recovery_mid();
      "reset": test_reset();
      "first_cycle": test_first_cycle();
      "reset_outputs": test_reset_outputs();
      "pcie_first_cycle": test_pcie_first_cycle();
      "loss_first": test_loss_first();
      "reset_loss": test_reset_loss();
      "path_race": test_path_race();
      "latency": test_latency();
      "back2back": test_back2back();
      "sleep": test_sleep();
      "counter_sets": test_counter_sets();
      "mix": test_mix();
      "valid_clear_live": test_valid_clear_live();
      "revalid_shrink": test_revalid_shrink();
      "usb3_poison": test_usb3_poison();
      "dev_enum": test_dev_enum();
      "dev_loss": test_dev_loss();
      "dev_sleep": test_dev_sleep();
      "loss_target": test_loss_target();
      "loss_clear_two_partners": test_loss_clear_two_partners();
      "reset_loss_streaming": test_reset_loss_streaming();
      "sleep_busy": test_sleep_busy();
      "sleep_cancel": test_sleep_cancel();
      "sleep_loss": test_sleep_loss();
      "wake_access": test_wake_access();
      "wake_source": test_wake_source();
      "loss_unplug": test_loss_unplug();
      "pca_lower": test_pca_lower();
      "walk_reads": test_walk_reads();
      "shared_output": test_shared_output();
      "walk_writes": test_walk_writes();
      "stray_load": test_stray_load();
      "takeover": test_takeover();
      "entry_race": test_entry_race();
      "hpe_entry": test_hpe_entry();
      "version": test_version();
      "size_sweep": test_size_sweep();
      "back2back_beat": test_back2back_beat();
      "link_drop_beat": test_link_drop_beat();
      "overrun_repeat": test_overrun_repeat();
      "end_stream": test_end_stream();
      "discard_merge", "discard_loss": run_count_test(name);
      "first_record", "rewrite_load", "pca_drop", "ese_recovery", "pca_reuse", "remove_reuse",
          "cut_wait", "cut_release_recovery":
      run_rewrite_test(name);
      "pcie_loss_stream", "head_pcie": run_mix_test(name);
      default: run_adapter_test(name);
    endcase
  endtask
