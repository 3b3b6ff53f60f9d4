// Top-level tests of the host build

  localparam int Port0 = 1;
  localparam int Port1 = 3;
  localparam int Hia = 5;
  localparam int Usb0 = 6;
  bit [3:0] usb3_kinds[] = '{4'h0, 4'h1, 4'h2, 4'h3, 4'h7, 4'hE, 4'h4};

  task automatic start_all();
    links_up();
    cm.start();
  endtask

  // Read Request for ROUTER_CS_0 through the host interface
  task automatic test_smoke();
    dws_t values;
    cfg_read(SpaceRouter, 0, 0, 1, values);
  endtask

  // Enumeration: basic registers, capability chains, every adapter
  task automatic test_enum();
    dws_t values;
    int next;
    int hops;
    bit seen_tmu;
    bit seen_vsec;
    cfg_read(SpaceRouter, 0, 0, 5, values);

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
    check(hops < 8, "router capability chain does not end");

    // Adapters: basic registers and capabilities
    for (int adp = 0; adp <= model.max_adapter(); adp++) begin
      cfg_read(SpaceAdapter, adp, 0, model.adapter_dws(adp), values);
    end

    // TMU capability takes the HiFi values
    cfg_write1(SpaceRouter, 0, 9, {8'd30, 8'd0, 16'd3125});
    cfg_write1(SpaceRouter, 0, 10, {16'h0, 8'd16, 8'd255});
    cfg_read(SpaceRouter, 0, 8, 3, values);

    // TopologyID, its Valid bit, Configuration Valid, state
    cfg_write1(SpaceRouter, 0, 2, 32'h0000_0000);
    cfg_write1(SpaceRouter, 0, 3, 32'h8000_0000);
    cfg_write1(SpaceRouter, 0, 5, 32'h8000_0000);
    cfg_read(SpaceRouter, 0, 0, 8, values);
  endtask

  // Four paths each way between the ports
  task automatic lane_paths(int credits = 8, int partner_alloc = 16);
    for (int k = 0; k < 4; k++) begin
      path_setup(Port0, 8 + k, Port1, 16 + k, credits, k + 1, 0, 0, partner_alloc);
      path_setup(Port1, 8 + k, Port0, 16 + k, credits, k + 1, 0, 0, partner_alloc);
    end
    repeat (50) @(posedge clk);
  endtask

  task automatic random_traffic(int count, int max_len = 256, int port_mask = 3);
    for (int i = 0; i < count; i++) begin
      int port;
      do port = $urandom_range(1); while (!port_mask[port]);
      lane_send(port, data_pkt(4'($urandom_range(15)), 8 + $urandom_range(3),
                               $urandom_range(max_len, 1)));
    end
  endtask

  // Lane-to-lane traffic, random lengths, transmit backpressure
  task automatic test_lane();
    if ($test$plusargs("aligned")) begin
      lane0.beat_aligned = 1;
      lane1.beat_aligned = 1;
    end
    lane_paths();
    lane0.ready_percent = 70;
    lane1.ready_percent = 60;
    random_traffic(600);
    drain();
    measure_weights();
  endtask

  // Weight 4 against weight 1 into one egress. The egress is held while
  // both queues fill, then released; once the packets already in its
  // output buffer are gone, both flows are backlogged and the order of
  // departures shows the Weights.
  int order_log[$];
  always @(posedge clk) begin
    if (p1_tx_valid && p1_tx_ready && p1_tx_sop && !rst)
      order_log.push_back(p1_tx_data[32*p1_tx_sop_dw+16+:7]);
  end

  task automatic measure_weights();
    int heavy;
    int light;
    int seen;
    lane0.full_rate = 1;
    lane1.ready_percent = 0;

    // The lane paths hold 32 of the 92 dedicated cells of adapter 1, so
    // each flow gets 30 and its last 10 packets wait in the pool
    lane0.send_shared[20] = 1;
    lane0.send_shared[21] = 1;
    path_setup(Port0, 20, Port1, 40, 30, 4, 1, 0, 100);
    path_setup(Port0, 21, Port1, 41, 30, 1, 1, 0, 100);
    repeat (50) @(posedge clk);
    for (int i = 0; i < 40; i++) begin
      lane_send(0, data_pkt(4'h9, 20, 64));
      lane_send(0, data_pkt(4'h9, 21, 64));
    end
    while (!lane0.idle()) @(posedge clk);
    repeat (100) @(posedge clk);
    order_log.delete();
    lane1.ready_percent = 100;
    drain();

    // Skip what the output buffer held (32 beats, at most 11 packets)
    heavy = 0;
    light = 0;
    seen = 0;
    foreach (order_log[i]) begin
      if (order_log[i] inside {40, 41}) begin
        if (seen >= 12 && seen < 52) begin
          if (order_log[i] == 40) heavy++;
          else light++;
        end
        seen++;
      end
    end
    $display("weights: Weight 4 path got %0d and Weight 1 path %0d of 40 departures", heavy, light);
    check(heavy == 32 && light == 8, $sformatf("Weight 4:1 measured as %0d:%0d, expected 32:8",
                                               heavy, light));
    lane0.full_rate = 0;
    lane0.send_shared[20] = 0;
    lane0.send_shared[21] = 0;
  endtask

  // Idle header latency: cycles from the header beat at port 0 receive to
  // the header beat at port 1 transmit, both taken at the sampling edge
  longint rx_sop_at[$];
  longint tx_sop_at[$];
  int tx_sop_dw_at[$];
  always @(posedge clk) begin
    if (!rst && p0_rx_valid && p0_rx_sop) rx_sop_at.push_back(cycle);
    if (!rst && p1_tx_valid && p1_tx_sop && p1_tx_ready) begin
      tx_sop_at.push_back(cycle);
      tx_sop_dw_at.push_back(p1_tx_sop_dw);
    end
  end

  // One packet at a time from an idle router, its header in each receive
  // start DW in turn
  task automatic test_latency();
    int worst;
    int worst_dw;
    lane_paths();
    lane0.full_rate = 1;
    repeat (100) @(posedge clk);
    worst = -1;
    worst_dw = 0;
    for (int dw = 0; dw < 8; dw++) begin
      lane_item item;
      int latency;
      rx_sop_at.delete();
      tx_sop_at.delete();
      tx_sop_dw_at.delete();
      item = new(data_pkt(4'h9, 8, 64));
      item.start_dw = dw;
      lane_send_item(0, item);
      drain();
      if (tx_sop_at.size() != 1 || rx_sop_at.size() != 1) begin
        fail($sformatf("latency: start DW %0d gave %0d headers in and %0d out", dw,
                       rx_sop_at.size(), tx_sop_at.size()));
        continue;
      end
      latency = int'(tx_sop_at[0] - rx_sop_at[0]);
      $display("latency: start DW %0d in, DW %0d out, %0d cycles", dw, tx_sop_dw_at[0], latency);
      check(item.placed_dw == dw, $sformatf("latency: packet placed at DW %0d, asked %0d",
                                            item.placed_dw, dw));
      check(latency <= 14, $sformatf("idle header latency %0d cycles at start DW %0d, above 14",
                                     latency, dw));
      if (latency > worst) begin
        worst = latency;
        worst_dw = dw;
      end
    end
    $display("latency: worst idle lane-to-lane header latency %0d cycles at start DW %0d (target 14)",
             worst, worst_dw);
  endtask

  // USB3 tunnel across port 0, both directions
  task automatic test_usb3();
    ref_pkt item;
    dws_t values;

    // Ingress lane adapter, then the USB3 adapter, then Path Enable and Valid
    path_setup(Port0, 12, Usb0, 8, 8);
    path_setup(Usb0, 8, Port0, 12, 8, 1, 0, 0, 16);
    cfg_write1(SpaceAdapter, Usb0, 9, 32'hC000_0000);
    repeat (20) @(posedge clk);
    check(u0_remote_term === 1'b1, "remote termination not presented after Path Enable and Valid");
    cfg_read(SpaceAdapter, Usb0, 8, 2, values);

    // Link to router: every kind, data packets up to 1,024 bytes, with the
    // link taking items from the router at half rate
    usb0.ready_percent = 50;
    foreach (usb3_kinds[k]) begin
      if (usb3_kinds[k] == 4'h4) item = usb3_data_pkt(16 + 4 * $urandom_range(256, 1));
      else item = random_pkt(usb3_kinds[k], 7'd0, 4 * $urandom_range(5, 1));
      usb3_send(Usb0, item);
    end
    for (int i = 0; i < 20; i++) begin
      item = usb3_data_pkt(20 + $urandom_range(1024, 0));
      usb3_send(Usb0, item);
    end

    // Router to link: tunneled packets from the partner
    for (int i = 0; i < 20; i++) begin
      bytes_t parts[$];
      bit [3:0] pdfs[$];
      item = usb3_data_pkt(20 + $urandom_range(1024, 0));
      usb3_segments(item.data, parts, pdfs);
      foreach (parts[j]) begin
        ref_pkt segment;
        segment = new(pdfs[j], 7'd12, parts[j].size());
        segment.data = parts[j];
        segment.serial = serial++;
        lane_send(0, segment);
      end
      lane_send(0, data_pkt(4'h3, 12, 20));
    end
    drain();

    // Teardown: Path Enable cleared with Valid kept, then the paths
    cfg_write1(SpaceAdapter, Usb0, 9, 32'h4000_0000);
    repeat (20) @(posedge clk);
    check(u0_remote_term === 1'b0, "remote termination kept after Path Enable cleared");
    path_remove(Port0, 12);
    path_remove(Usb0, 8);
  endtask

  // Reset in mid-traffic, then an access in the first cycle after it
  task automatic test_reset();
    ref_pkt control;
    dws_t body;
    dws_t none;
    bit [31:0] id;
    int waited;
    bit found;
    lane_paths();
    random_traffic(200);
    repeat (400) @(posedge clk);

    // Whatever is in flight is lost; the links stay up through the reset
    lane0.send_q.delete();
    lane1.send_q.delete();
    forgive_all();
    while (cm.bus_busy) @(posedge clk);
    reset_watch = 1;
    rst <= 1;
    repeat (6) @(posedge clk);
    model.reset();

    // The first cycle after reset carries a control packet from port 0,
    // which must go up to the host interface unchanged, and a register read
    body = make_ctl(56'h01, req_dw3(SpaceRouter, 0, 0, 1, 0), none);
    control = ctl_pkt(PdfRead, body);
    rst <= 0;
    if ($value$plusargs("reset_delay=%d", waited)) repeat (waited) @(posedge clk);
    fork
      lane0.drive_packet_now(control);
      cm.reg_read(12'h000, id);
    join
    check(id == 32'h4849_4101, $sformatf("ID read in the first cycle after reset is %08h", id));
    if (waited == 0)
      check(first_sop[0] && first_axil[0], $sformatf(
            "first cycle after reset: lane start %0d, AXI4-Lite read address valid %0d",
            first_sop[0], first_axil[0]));
    wait_synced();
    cm.start();
    found = 0;
    waited = 0;
    while (!found && waited < 4000) begin
      @(posedge clk);
      waited++;
      foreach (cm.ctl_rx[i]) begin
        if (cm.ctl_rx[i].differs(control) == "") begin
          found = 1;
          cm.ctl_rx.delete(i);
          break;
        end
      end
    end
    check(found, "control packet sent in the first cycle after reset never reached the host");
    if (!found) begin
      foreach (cm.ctl_rx[i]) $display("reset: host got %s", cm.ctl_rx[i].show());
      $display("reset: host ring took %0d control and %0d data packets", cm.ctl_rx.size(), cm.data_rx.size());
    end

    // Traffic again after reset
    lane_paths();
    random_traffic(100);
    drain();
  endtask

  // Length 00h: 256-byte payloads both ways and to the host
  task automatic test_len256();
    lane_paths();
    path_setup(Port0, 30, Hia, 30, 8);
    for (int i = 0; i < 8; i++) begin
      lane_send(0, data_pkt(4'h9, 8, 256));
      lane_send(1, data_pkt(4'h9, 9, 256));
      lane_send(0, data_pkt(4'h9, 30, 256));
    end
    drain();
  endtask

  // A 256-byte packet directly followed by a 4-byte one
  // A 256-byte packet that starts in DW 6 ends in DW 6 of its ninth beat,
  // and the 4-byte packet behind it starts in DW 7 of that beat
  task automatic test_back2back();
    int paired;
    lane_paths();
    lane0.full_rate = 1;
    paired = 0;
    for (int i = 0; i < 16; i++) begin
      lane_item long_item;
      lane_item short_item;
      while (!lane0.idle() || lane0.tx_credit.credit[8+(i%2)] < 2) @(posedge clk);
      long_item = new(data_pkt(4'h9, 8 + (i % 2), 256));
      long_item.start_dw = 6;
      short_item = new(data_pkt(4'h9, 8 + (i % 2), 4));
      short_item.gap = 0;
      lane_send_item(0, long_item);
      lane_send_item(0, short_item);
      while (!short_item.done) @(posedge clk);
      if (short_item.start_cycle == long_item.start_cycle + 8 && short_item.placed_dw == 7) paired++;
    end
    check(paired == 16, $sformatf("back2back: %0d of 16 short packets started in the end beat of the long one",
                                  paired));

    // Then packed freely, the short packet on another path
    for (int i = 0; i < 16; i++) begin
      lane_send(0, data_pkt(4'h9, 8, 256));
      lane_send(0, data_pkt(4'h9, 9, 4));
    end
    drain();
  endtask

  // 60-DW reads: legal across path entries, refused across a capability end
  task automatic test_read60();
    dws_t values;
    lane_paths();
    cfg_read(SpacePath, Port0, 0, 60, values);
    cfg_read(SpacePath, Port0, 196, 60, values);
    cfg_read(SpacePath, Port0, 200, 60, values);
    cfg_read(SpaceRouter, 0, 12, 60, values);
    cfg_read(SpaceRouter, 0, 8, 8, values);
    cfg_read(SpaceAdapter, Port0, 8, 60, values);
    cfg_read(SpaceAdapter, Port0, 8, 4, values);
    cfg_read(SpaceAdapter, Usb0, 8, 3, values);
    cfg_read(SpaceCounter, Port0, 0, 40, values);
    cfg_read(SpaceRouter, 0, 0, 0, values);
    cfg_read(SpaceRouter, 0, 0, 61, values);
  endtask

  // Path writes under traffic: live Weight change, and a path moved to a
  // new output HopID while the other paths carry traffic
  task automatic test_path_writes();
    dws_t data;
    lane_paths();
    for (int round = 0; round < 3; round++) begin
      for (int i = 0; i < 60; i++)
        lane_send($urandom_range(1), data_pkt(4'h9, 8 + $urandom_range(2), $urandom_range(256, 1)));
      cfg_write1(SpacePath, Port0, 2 * 8 + 1, path_dw1(1, 1 + round, 0, 0));
      cfg_write1(SpacePath, Port1, 2 * 9 + 1, path_dw1(1, 5 + round, 0, 0));

      // Quiesce HopID 11 at its source, then move it
      while (!lane0.idle()) @(posedge clk);
      take_starts();
      foreach (expected[key]) if (key % 128 == 19 || key % 128 == 25 + round - 1)
        for (int i = 0; i < expected[key].size(); i++) expected[key][i].may_drop = 1;
      path_remove(Port0, 11);
      path_setup(Port0, 11, Port1, 25 + round, 8, 2, 0, 0, 16);
      for (int i = 0; i < 40; i++) lane_send(0, data_pkt(4'h9, 8 + $urandom_range(3), $urandom_range(256, 1)));
    end
    drain();
  endtask

  // A downward request and an upward response at the same time
  task automatic test_updown();
    dws_t none;
    dws_t body;
    dws_t data;
    ref_pkt down;
    ref_pkt up;
    int waited;
    bit found;
    cfg_write1(SpaceRouter, 0, 3, 32'h8000_0000);
    for (int round = 0; round < 4; round++) begin
      // Down to the router behind port 0, at depth 1
      body = make_ctl(56'h01, req_dw3(SpaceRouter, 0, 0, 1, round), none);
      down = ctl_pkt(PdfRead, body);
      down.serial = serial++;
      expect_at(Port0, down);

      // Up from that router: its response
      data.delete();
      data.push_back(32'h1234_0000 | round);
      body = make_ctl(56'h01, req_dw3(SpaceRouter, 0, 0, 1, round), data);
      up = ctl_pkt(PdfRead, body);
      fork
        cm.send(down);
        lane0.send(up);
      join
      found = 0;
      waited = 0;
      while (!found && waited < 4000) begin
        @(posedge clk);
        waited++;
        foreach (cm.ctl_rx[i]) begin
          if (cm.ctl_rx[i].differs(up) == "") begin
            found = 1;
            cm.ctl_rx.delete(i);
            break;
          end
        end
      end
      check(found, $sformatf("upward response %0d never reached the host", round));
    end
    drain();

    // A route to a port that is down is refused with a notification
    lane1.take_down();
    model.link_up[Port1] = 0;
    repeat (50) @(posedge clk);
    cfg_read(SpaceRouter, 0, 0, 1, data, 56'h03);
  endtask

  // Write, three reads, then the same register with the same sequence
  // number and new data: the second write is not a duplicate
  task automatic test_dup_write();
    dws_t values;
    dws_t body;
    dws_t data;
    int answers;
    int waited;
    cm.seq = 0;
    cfg_write1(SpaceRouter, 0, 14, 32'hAAAA_0001);
    cfg_read(SpaceRouter, 0, 14, 1, values);
    cfg_read(SpaceRouter, 0, 0, 1, values);
    cfg_read(SpaceRouter, 0, 1, 1, values);
    check(cm.seq == 0, "sequence number did not wrap");
    cfg_write1(SpaceRouter, 0, 14, 32'h5555_0002);
    cfg_read(SpaceRouter, 0, 14, 1, values);

    // A true duplicate is answered twice and written once
    data.push_back(32'h1111_2222);
    body = make_ctl(0, req_dw3(SpaceRouter, 0, 14, 1, 3), data);
    void'(model.control_down(PdfWrite, body, answers, waited));
    cm.send(ctl_pkt(PdfWrite, body));
    cm.send(ctl_pkt(PdfWrite, body));
    answers = 0;
    waited = 0;
    while (answers < 2 && waited < 4000) begin
      @(posedge clk);
      waited++;
      for (int i = 0; i < cm.ctl_rx.size(); i++) begin
        if (cm.ctl_rx[i].pdf == PdfWrite) begin
          answers++;
          cm.ctl_rx.delete(i);
          i--;
        end
      end
    end
    check(answers == 2, $sformatf("duplicate write answered %0d times", answers));
    cm.seq = 0;
    cfg_read(SpaceRouter, 0, 14, 1, values);
  endtask

  // Early and late end of packet: both poisoned and never delivered
  task automatic test_eop();
    lane_paths();
    for (int i = 0; i < 8; i++) begin
      lane_send(0, data_pkt(4'h9, 8, 64));
      lane_send(0, data_pkt(4'h9, 8, 100), 0, -2);
      lane_send(0, data_pkt(4'h9, 8, 64));
      lane_send(0, data_pkt(4'h9, 8, 40), 0, 3);
      lane_send(0, data_pkt(4'h9, 8, 256), 0, -1);
      lane_send(0, data_pkt(4'h9, 8, 12));
    end
    drain();
  endtask

  // One- and two-bit header faults on every header bit, Length included;
  // one fault in 8 flips a HopID bit into another valid path's HopID
  task automatic test_hec();
    int count;
    int doubles;
    int max_len;
    int double_in;
    int companion;
    int length_faults;
    if (!$value$plusargs("faults=%d", count)) count = 1000;
    if (!$value$plusargs("companion=%d", companion)) companion = 1;
    if (!$value$plusargs("max_len=%d", max_len)) max_len = 64;
    if (!$value$plusargs("double_in=%d", double_in)) double_in = 4;
    watchdog_limit = 200000 + 400 * count;
    lane_paths();
    lane0.recovery_cycles = 4;
    doubles = 0;
    length_faults = 0;
    for (int i = 0; i < count; i++) begin
      bit [31:0] fault;
      int first;
      int second;
      first = $urandom_range(31);
      fault = 32'd1 << first;
      if ($urandom_range(double_in - 1) == 0) begin
        do second = $urandom_range(31); while (second == first);
        fault |= 32'd1 << second;
        doubles++;
      end else if ($urandom_range(7) == 0) fault = 32'd1 << 16;
      else if ($urandom_range(7) == 0) begin
        fault = 32'd1 << $urandom_range(15, 8);
        length_faults++;
      end
      lane_send(0, data_pkt(4'h9, 8 + $urandom_range(3), $urandom_range(max_len, 1)), fault);
      if (companion != 0) lane_send(0, data_pkt(4'h9, 8 + $urandom_range(3), $urandom_range(max_len, 1)));
      if (i % 50 == 49) while (!lane0.idle()) @(posedge clk);
    end
    drain(200000);
    $display("hec: %0d faults, %0d of two bits, %0d more in a Length bit alone, %0d Link Recovery requests",
             count, doubles, length_faults, lane0.lr_req_count);
    check(length_faults > 0 || count < 100, "no corrected fault in a Length bit");
    check(lane0.lr_req_count == predicted_drops[Port0][CntHecDropped] && lane1.lr_req_count == 0,
          $sformatf("Link Recovery requests %0d and %0d, the model predicts %0d header drops on port 0",
                    lane0.lr_req_count, lane1.lr_req_count, predicted_drops[Port0][CntHecDropped]));
    if (failures != 0) foreach (lane0.recovery_log[i]) $display("hec: Recovery at cycle %0d", lane0.recovery_log[i]);
  endtask

  // Hot Plug Events: retransmitted until acknowledged, each retired once,
  // none while DHP is set
  task automatic test_notify();
    int copies;
    int first_copy;
    bit [31:0] first;
    bit [31:0] second;

    // Both ports came up: one plug event each, acknowledged as they come
    repeat (1500) @(posedge clk);
    check(cm.hotplug_seen == 2, $sformatf("%0d Hot Plug Events after both ports came up, expected 2",
                                          cm.hotplug_seen));
    foreach (cm.notif_log[i])
      check(cm.notif_log[i][31] == 1'b0 && cm.notif_log[i][30:29] == 2'(i) &&
            cm.notif_log[i][5:0] inside {6'(Port0), 6'(Port1)},
            $sformatf("plug event %0d DW3 %08h", i, cm.notif_log[i]));
    cm.hotplug_seen = 0;
    cm.notif_log.delete();

    cfg_write1(SpaceRouter, 0, 4, 32'h0000_0001);
    cm.ack_notifications = 0;

    // Unplug of port 1, not acknowledged for a while
    first_copy = cm.hotplug_write_cycle.size();
    lane1.take_down();
    model.link_up[Port1] = 0;
    repeat (1200) @(posedge clk);
    copies = cm.hotplug_seen;
    check(copies >= 4, $sformatf("unacknowledged Hot Plug Event sent %0d times in 1,200 cycles with a timeout of 256",
                                 copies));

    // The copies reach memory one timeout apart, give or take the ring's
    // own delay
    for (int i = first_copy + 1; i < cm.hotplug_write_cycle.size(); i++) begin
      longint apart;
      apart = cm.hotplug_write_cycle[i] - cm.hotplug_write_cycle[i-1];
      check(apart >= 256 - 8 && apart <= 256 + 8, $sformatf(
            "copies %0d and %0d of the Hot Plug Event written %0d cycles apart, expected 256",
            i - first_copy - 1, i - first_copy, apart));
    end
    check(cm.notif_log.size() > 0 && cm.notif_log[0][31] == 1'b1 && cm.notif_log[0][5:0] == 6'(Port1),
          $sformatf("first Hot Plug Event DW3 %08h, expected unplug of adapter %0d",
                    cm.notif_log.size() > 0 ? cm.notif_log[0] : 0, Port1));
    first = cm.notif_log[0];
    foreach (cm.notif_log[i])
      check(cm.notif_log[i] == first, $sformatf("copy %0d of the Hot Plug Event reads %08h, first %08h", i, cm.notif_log[i], first));

    // Acknowledge: the copies stop
    cm.ack_notifications = 1;
    repeat (800) @(posedge clk);
    copies = cm.hotplug_seen;
    repeat (1200) @(posedge clk);
    check(cm.hotplug_seen == copies, $sformatf("Hot Plug Event still sent after its acknowledgement (%0d more)",
                                               cm.hotplug_seen - copies));

    // Plug: a new event with the next sequence number
    lane1.bring_up();
    model.link_up[Port1] = 1;
    repeat (1500) @(posedge clk);
    check(cm.hotplug_seen == copies + 1, $sformatf("plug gave %0d Hot Plug Events, expected 1",
                                                   cm.hotplug_seen - copies));
    if (cm.notif_log.size() > 0) begin
      second = cm.notif_log[cm.notif_log.size()-1];
      check(second[31] == 1'b0 && second[5:0] == 6'(Port1) && second[30:29] == first[30:29] + 2'd1,
            $sformatf("plug event DW3 %08h after unplug %08h", second, first));
    end

    // With DHP set an unplug raises nothing
    cfg_write1(SpaceAdapter, Port1, 11, 32'h0000_0002);
    copies = cm.hotplug_seen;
    lane1.take_down();
    model.link_up[Port1] = 0;
    repeat (1500) @(posedge clk);
    check(cm.hotplug_seen == copies, "unplug with DHP set raised a Hot Plug Event");
    lane1.bring_up();
    model.link_up[Port1] = 1;
    repeat (300) @(posedge clk);
  endtask

  // The CM times out and retries a write whose answer is held back, and
  // the router answers the retry without writing again
  task automatic test_retry();
    dws_t values;
    dws_t data;
    dws_t got;
    bit [3:0] got_pdf;
    bit ok;
    int action;
    int out_adp;
    int stale;
    cm.timeout_cycles = 600;
    cm.reg_write(12'h004, 32'h1);
    fork
      begin
        repeat (1500) @(posedge clk);
        cm.reg_write(12'h004, 32'h3);
      end
    join_none
    data.push_back(32'hC0DE_0001);
    void'(model.control_down(PdfWrite, make_ctl(0, req_dw3(SpaceRouter, 0, 14, 1, cm.seq), data), action, out_adp));
    cm.request(PdfWrite, 0, SpaceRouter, 0, 14, 1, data, got, got_pdf, ok);
    check(ok && got_pdf == PdfWrite, "retried write got no Write Response");
    check(cm.retry_count >= 2, $sformatf("the CM retried %0d times", cm.retry_count));
    repeat (500) @(posedge clk);
    stale = 0;
    for (int i = 0; i < cm.ctl_rx.size(); i++) if (cm.ctl_rx[i].pdf == PdfWrite) stale++;
    check(stale == cm.retry_count, $sformatf("%0d more Write Responses for %0d retries", stale, cm.retry_count));
    cm.ctl_rx.delete();
    cm.timeout_cycles = 4000;
    cfg_read(SpaceRouter, 0, 14, 1, values);
  endtask

  // An AXI error on a receive buffer write stops the receive ring; the CM
  // recovers it and requests work again
  task automatic test_axi_err();
    dws_t values;
    dws_t none;
    dws_t got;
    bit [3:0] got_pdf;
    bit ok;
    bit [31:0] value;
    int guard;
    int rx_errors;
    cfg_read(SpaceRouter, 0, 0, 1, values);
    cm.mem.error_lo = cm.RxBufs;
    cm.mem.error_hi = cm.RxBufs + 256 * cm.RxSize - 1;
    cm.retries = 0;
    cm.timeout_cycles = 2000;
    cm.request(PdfRead, 0, SpaceRouter, 0, 1, 1, none, got, got_pdf, ok);
    check(!ok, "a read answered although its receive buffer write failed");
    cm.reg_read(12'h008, value);
    check(value[1] == 1'b1 && value[7:6] == 2'b10 && value[14:12] == 3'd2,
          $sformatf("ERR_STATUS %08h, expected RX_ERR with SLVERR from a buffer write", value));
    rx_errors = 0;
    foreach (cm.int_status_log[i]) rx_errors += cm.int_status_log[i][3];
    check(rx_errors == 1, $sformatf("RX_ERR was set in %0d interrupts, expected 1", rx_errors));

    // Recover: disable, wait for idle, clear the error, resume at CONS
    cm.mem.error_lo = -1;
    cm.mem.error_hi = -1;
    cm.reg_write(12'h004, 32'h1);
    guard = 0;
    do begin
      cm.reg_read(12'h004, value);
      guard++;
    end while (value[9] && guard < 100);
    check(!value[9], "receive ring stays busy after the error");
    cm.reg_write(12'h008, 32'h2);
    cm.reg_read(12'h050, value);
    cm.reg_write(12'h050, value);
    cm.reg_write(12'h004, 32'h3);
    cm.retries = 3;
    cm.timeout_cycles = 4000;
    model.counters[0][CntCtl] = model.counters[0][CntCtl];
    cfg_read(SpaceRouter, 0, 1, 1, values);
  endtask

  // Priority 5 (host interface) before priority 2 (lane) at one egress
  task automatic test_priority();
    int last_hia;
    int first_hia;
    lane_paths();
    path_setup(Hia, 40, Port1, 50, 8, 1, 0, 0, 64);
    path_setup(Port0, 20, Port1, 51, 40, 1, 0, 0, 64);
    lane1.ready_percent = 0;
    repeat (50) @(posedge clk);
    for (int i = 0; i < 40; i++) lane_send(0, data_pkt(4'h9, 20, 64));
    while (!lane0.idle()) @(posedge clk);
    for (int i = 0; i < 8; i++) hia_send(data_pkt(4'h9, 40, 64));
    repeat (1500) @(posedge clk);
    order_log.delete();
    lane1.ready_percent = 100;
    drain();

    // After what the output buffer held (at most 16 packets of two beats),
    // the eight host packets leave together, ahead of the waiting lane packets
    first_hia = -1;
    last_hia = -1;
    foreach (order_log[i]) begin
      if (order_log[i] == 50) begin
        if (first_hia < 0) first_hia = i;
        last_hia = i;
      end
    end
    $display("priority: host packets left at positions %0d to %0d of %0d", first_hia, last_hia,
             order_log.size());
    check(first_hia >= 0 && first_hia <= 16 && last_hia - first_hia == 7, $sformatf(
          "host packets (priority 5) not served ahead of lane packets (priority 2): positions %0d to %0d",
          first_hia, last_hia));
  endtask

  // Throughput: both ports loaded at line rate on a permutation (0 to 1,
  // 1 to 0), four paths each. Payload bytes leaving each port are counted,
  // headers and padding not. Each run parks 0 to 3 packets per port on
  // HopID 12, whose next hop grants nothing, and starts with a few packets
  // of random size, so the cells of the packet stores begin at random
  // parity. The parked packets are released after the window.
  // +sweep=1 measures every size from min_len to max_len in a short window
  // of its own, otherwise one window carries the mix of min_len to max_len.
  task automatic throughput_run(int min_len, int max_len, int window, output real rate[2]);
    ref_rate meter[2];
    longint start_bytes[2];
    int count;
    int warmup;
    warmup = 300;
    lane0.grant(20, 0, 0);
    lane1.grant(20, 0, 0);
    repeat (10) @(posedge clk);
    for (int p = 0; p < 2; p++) begin
      repeat ($urandom_range(3)) lane_send(p, data_pkt(4'h9, 12, $urandom_range(256, 1)));
      repeat ($urandom_range(3)) lane_send(p, data_pkt(4'h9, 8 + $urandom_range(3), $urandom_range(256, 1)));
    end

    // More packets than the window can carry at line rate
    count = (warmup + window) * 32 / (min_len + 4) + 20;
    for (int i = 0; i < count; i++) begin
      lane_send(0, data_pkt(4'h9, 8 + (i % 4), $urandom_range(max_len, min_len)));
      lane_send(1, data_pkt(4'h9, 8 + (i % 4), $urandom_range(max_len, min_len)));
    end
    repeat (warmup) @(posedge clk);
    start_bytes[0] = lane0.payload_bytes;
    start_bytes[1] = lane1.payload_bytes;
    repeat (window) @(posedge clk);
    check(!lane0.idle() && !lane1.idle(), $sformatf(
          "throughput: the offered load of %0d to %0d bytes ran out before the window ended", min_len,
          max_len));
    for (int p = 0; p < 2; p++) begin
      meter[p] = new();
      meter[p].bytes = ((p == 0) ? lane0.payload_bytes : lane1.payload_bytes) - start_bytes[p];
      meter[p].cycles = window;
      rate[p] = meter[p].per_cycle();
      check(rate[p] >= 22.2, $sformatf(
            "throughput: port %0d forwards %0.2f payload bytes per cycle at %0d to %0d bytes, below 22.2",
            p, rate[p], min_len, max_len));
    end
    lane0.send_q.delete();
    lane1.send_q.delete();
    lane0.grant(20, 8, 0);
    lane1.grant(20, 8, 0);
    drain(100000);
  endtask

  task automatic test_throughput();
    int min_len;
    int max_len;
    int window;
    int sweep;
    int rounds;
    real rate[2];
    real worst;
    int worst_len;
    int worst_port;
    if (!$value$plusargs("min_len=%d", min_len)) min_len = 64;
    if (!$value$plusargs("max_len=%d", max_len)) max_len = 256;
    if (!$value$plusargs("sweep=%d", sweep)) sweep = 0;
    if (!$value$plusargs("rounds=%d", rounds)) rounds = 1;
    if (!$value$plusargs("window=%d", window)) window = sweep ? 1000 : 20000;
    watchdog_limit = 400000 + rounds * (sweep ? max_len - min_len + 1 : 1) * (window + 3000);
    lane_paths(20, 64);
    path_setup(Port0, 12, Port1, 20, 8, 1, 0, 0, 0);
    path_setup(Port1, 12, Port0, 20, 8, 1, 0, 0, 0);
    lane0.full_rate = 1;
    lane1.full_rate = 1;
    lane0.gap_percent = 0;
    lane1.gap_percent = 0;
    worst = 1.0e9;
    worst_len = 0;
    worst_port = 0;
    for (int round = 0; round < rounds; round++) begin
      for (int len = min_len; len <= (sweep ? max_len : min_len); len++) begin
        throughput_run(len, sweep ? len : max_len, window, rate);
        for (int p = 0; p < 2; p++) begin
          if (rate[p] < worst) begin
            worst = rate[p];
            worst_len = len;
            worst_port = p;
          end
        end
        if (!sweep)
          for (int p = 0; p < 2; p++)
            $display("throughput: port %0d forwards %0.2f payload bytes per cycle (%0.1f Gb/s at 450 MHz, target 22.2)",
                     p, rate[p], rate[p] * 8.0 * 0.45);
      end
    end
    if (sweep || min_len == max_len)
      $display("throughput: worst %0.2f payload bytes per cycle at %0d bytes on port %0d, over %0d to %0d bytes (target 22.2)",
               worst, worst_len, worst_port, min_len, max_len);
    else
      $display("throughput: worst %0.2f payload bytes per cycle on port %0d, mix of %0d to %0d bytes (target 22.2)",
               worst, worst_port, min_len, max_len);
  endtask

  // Valid cleared and rewritten while old packets sit in the shared pool
  task automatic test_shared_revalid();
    path_setup(Port0, 8, Port1, 16, 2, 1, 1, 0, 64);
    lane0.send_shared[8] = 1;
    lane1.ready_percent = 0;
    repeat (50) @(posedge clk);
    for (int round = 0; round < 3; round++) begin
      for (int i = 0; i < 24; i++) lane_send(0, data_pkt(4'h9, 8, $urandom_range(256, 1)));
      while (!lane0.idle()) @(posedge clk);
      repeat (100) @(posedge clk);

      // Packets still in the router may be flushed, counted as NoPath
      forgive_all();
      path_remove(Port0, 8);
      repeat (300) @(posedge clk);
      path_setup(Port0, 8, Port1, 16, 2 + round, 1, 1, 0, 64);
      lane1.ready_percent = 100;
      for (int i = 0; i < 24; i++) lane_send(0, data_pkt(4'h9, 8, $urandom_range(256, 1)));
      drain();
      lane1.ready_percent = 0;
    end
    lane1.ready_percent = 100;
    repeat (200) @(posedge clk);
  endtask

  // Unplug of port 0 in the middle of a USB3 Start-Middle-End sequence,
  // with a notification outstanding
  task automatic test_unplug_usb3();
    dws_t values;
    dws_t none;
    dws_t got;
    dws_t notice;
    bit [3:0] got_pdf;
    bit ok;
    int action;
    int out_adp;
    int seen_before;
    ref_pkt item;
    bytes_t parts[$];
    bit [3:0] pdfs[$];
    repeat (1000) @(posedge clk);
    cfg_write1(SpaceRouter, 0, 4, 32'h0000_0001);
    path_setup(Port0, 12, Usb0, 8, 8);
    path_setup(Usb0, 8, Port0, 12, 8, 1, 0, 0, 16);
    cfg_write1(SpaceAdapter, Usb0, 9, 32'hC000_0000);

    // An error notification left unacknowledged
    cm.ack_notifications = 0;
    void'(model.control_down(PdfRead, make_ctl(0, req_dw3(SpaceRouter, 0, 15, 2, cm.seq), none), action, out_adp));
    cm.request(PdfRead, 0, SpaceRouter, 0, 15, 2, none, notice, got_pdf, ok);
    check(ok && got_pdf == PdfNotif && notice[2][7:0] == EvAddr, "no EvErrAddr for a read past the router space");
    seen_before = cm.hotplug_seen;

    // Start and Middle of a data packet, then the unplug
    item = usb3_data_pkt(1000);
    usb3_segments(item.data, parts, pdfs);
    for (int j = 0; j < 2; j++) begin
      ref_pkt segment;
      segment = new(pdfs[j], 7'd12, parts[j].size());
      segment.data = parts[j];
      lane_send(0, segment);
    end
    while (!lane0.idle()) @(posedge clk);
    repeat (60) @(posedge clk);
    lane0.take_down();
    model.unplug(Port0);
    u3_open[Usb0] = 0;
    repeat (4) @(posedge clk);
    check(u0_remote_term === 1'b0, "remote termination kept after the USB3 path's link went down");
    repeat (1500) @(posedge clk);
    check(cm.hotplug_seen == seen_before, "Hot Plug Event sent while a notification was outstanding");

    // Acknowledge the notification: the unplug event follows
    cm.ack_notifications = 1;
    cm.acknowledge(notice, 0);
    repeat (1500) @(posedge clk);
    check(cm.hotplug_seen > seen_before && cm.notif_log[cm.notif_log.size()-1][31] == 1'b1 &&
          cm.notif_log[cm.notif_log.size()-1][5:0] == 6'(Port0),
          "no unplug Hot Plug Event for port 0 after the acknowledgement");
    cfg_read(SpacePath, Port0, 24, 2, values);

    // Plug again and carry a whole data packet each way
    lane0.bring_up();
    model.link_up[Port0] = 1;
    wait_synced();
    repeat (200) @(posedge clk);
    path_setup(Port0, 12, Usb0, 8, 8);
    item = usb3_data_pkt(1000);
    usb3_segments(item.data, parts, pdfs);
    foreach (parts[j]) begin
      ref_pkt segment;
      segment = new(pdfs[j], 7'd12, parts[j].size());
      segment.data = parts[j];
      lane_send(0, segment);
    end
    usb3_send(Usb0, usb3_data_pkt(600));
    drain();
    check(u0_remote_term === 1'b1, "remote termination not back after the plug");
  endtask

  // Two ESE paths on one shared credit at the partner: the router must never
  // send both on it
  task automatic test_ese_shared();
    lane1.pool = 1;
    lane1.take_down();
    lane1.bring_up();
    wait_synced();
    path_setup(Port0, 8, Port1, 16, 8, 4, 0, 1, 0);
    path_setup(Port0, 9, Port1, 17, 8, 1, 0, 1, 0);
    lane1.grant(16, 0, 1);
    lane1.grant(17, 0, 1);
    lane1.free_delay_min = 20;
    lane1.free_delay_max = 40;
    repeat (50) @(posedge clk);
    for (int i = 0; i < 200; i++) lane_send(0, data_pkt(4'h9, 8 + (i % 2), $urandom_range(128, 1)));
    drain(60000);
  endtask

  // Link Recovery on port 1 with its egress buffer full, then the credit balance
  task automatic test_recovery();
    lane_paths(20, 32);
    lane1.ready_percent = 0;
    for (int i = 0; i < 60; i++) lane_send(0, data_pkt(4'h9, 8 + (i % 4), $urandom_range(256, 1)));
    while (!lane0.idle()) @(posedge clk);
    repeat (300) @(posedge clk);
    lane1.recover();
    repeat (400) @(posedge clk);
    lane1.ready_percent = 80;
    for (int i = 0; i < 60; i++) lane_send(0, data_pkt(4'h9, 8 + (i % 4), $urandom_range(256, 1)));
    drain();
  endtask

  // Port 0 goes down in the middle of a packet during cut-through
  task automatic test_linkdrop();
    lane_paths();
    lane0.full_rate = 1;
    for (int round = 0; round < 4; round++) begin
      for (int i = 0; i < 20; i++) lane_send(0, data_pkt(4'h9, 8 + (i % 4), 256));
      repeat (40 + 7 * round) @(posedge clk);
      forgive_all();
      lane0.take_down();
      model.unplug(Port0);
      lane0.send_q.delete();
      repeat (200) @(posedge clk);
      lane0.bring_up();
      model.link_up[Port0] = 1;
      wait_synced();
      for (int k = 0; k < 4; k++) path_setup(Port0, 8 + k, Port1, 16 + k, 8, k + 1);
      repeat (50) @(posedge clk);
      for (int i = 0; i < 20; i++) lane_send(0, data_pkt(4'h9, 8 + (i % 4), $urandom_range(256, 1)));
      drain();
    end
  endtask

  // Port 0 goes down in place of the end beat of a 256-byte packet, a beat
  // that also holds the start of the next packet. The cut packet ends at
  // its delivered end, poisoned, and the next one never reaches the wire.
  task automatic test_linkdrop_beat();
    lane_paths();
    lane0.full_rate = 1;
    for (int round = 0; round < 4; round++) begin
      lane_item cut;
      lane_item next;
      for (int i = 0; i < 6; i++) lane_send(0, data_pkt(4'h9, 8 + (i % 4), $urandom_range(256, 1)));
      while (!lane0.idle() || lane0.tx_credit.credit[10] < 1 || lane0.tx_credit.credit[11] < 1)
        @(posedge clk);
      cut = new(data_pkt(4'h9, 10, 256));
      cut.start_dw = $urandom_range(6);
      cut.drop_at_end = 1;
      next = new(data_pkt(4'h9, 11, $urandom_range(256, 28)));
      next.gap = 0;
      lane_send_item(0, cut);
      lane_send_item(0, next);
      while (lane0.link_up) @(posedge clk);
      check(cut.on_wire && !next.on_wire, $sformatf(
            "linkdrop_beat: round %0d, cut packet on the wire %0d, next packet on the wire %0d", round,
            cut.on_wire, next.on_wire));
      forgive_all();
      model.unplug(Port0);
      lane0.send_q.delete();
      repeat (200) @(posedge clk);
      lane0.bring_up();
      model.link_up[Port0] = 1;
      wait_synced();
      for (int k = 0; k < 4; k++) path_setup(Port0, 8 + k, Port1, 16 + k, 8, k + 1);
      repeat (50) @(posedge clk);
      for (int i = 0; i < 20; i++) lane_send(0, data_pkt(4'h9, 8 + (i % 4), $urandom_range(256, 1)));
      drain();
    end
    check(lane0.drop_with_start == 4, $sformatf(
          "linkdrop_beat: %0d of 4 drops took a start in the end beat", lane0.drop_with_start));
  endtask

  // Repeated receive overruns on one path. A packet of 37 to 56 bytes that
  // starts in DW 0 ends in DW 2 to 6 of its second beat, and the packet
  // right behind it starts one cycle inside the two-cycle window. Each
  // overrun returns its credit, so the path keeps its allocation.
  task automatic test_overrun();
    int asked;
    asked = 24;
    lane_paths();
    lane0.full_rate = 1;
    for (int i = 0; i < asked; i++) begin
      lane_item first;
      lane_item second;
      while (!lane0.idle() || lane0.tx_credit.credit[8] < 2) @(posedge clk);
      first = new(data_pkt(4'h9, 8, $urandom_range(56, 37)));
      first.start_dw = 0;
      second = new(data_pkt(4'h9, 8, $urandom_range(256, 37)));
      second.overrun = 1;
      second.gap = 0;
      lane_send_item(0, first);
      lane_send_item(0, second);
    end
    drain();
    check(lane0.overrun_count == asked, $sformatf("overrun: %0d of %0d starts broke the spacing rule",
                                                  lane0.overrun_count, asked));
    repeat (100) @(posedge clk);
    check(lane0.tx_credit.credit[8] == lane0.tx_credit.alloc[8], $sformatf(
          "overrun: HopID 8 has %0d credits of %0d after the overruns", lane0.tx_credit.credit[8],
          lane0.tx_credit.alloc[8]));

    // The path still carries traffic, beyond its allocation
    for (int i = 0; i < 40; i++) lane_send(0, data_pkt(4'h9, 8, $urandom_range(256, 1)));
    drain();
  endtask

  // Random traffic both ways with the spacing rule broken at will, so
  // overruns fall on every size, path and start DW among good packets
  task automatic test_overrun_mix();
    lane_paths();
    lane0.full_rate = 1;
    lane1.full_rate = 1;
    lane0.break_spacing = 1;
    lane1.break_spacing = 1;
    lane0.gap_percent = 30;
    lane1.gap_percent = 30;
    random_traffic(800);
    drain();
    $display("overrun_mix: %0d and %0d overruns of %0d and %0d packets", lane0.overrun_count,
             lane1.overrun_count, lane0.sent_count, lane1.sent_count);
    check(lane0.overrun_count > 0 && lane1.overrun_count > 0, "overrun_mix: a port saw no overrun");
    lane0.break_spacing = 0;
    lane1.break_spacing = 0;
    random_traffic(100);
    drain();
  endtask

  // Early and late ends on one path, whose next hop grants two cells. A
  // poisoned packet that the egress sends or drops must give its debit
  // back, so the packets after them still find credits, and none beyond
  // the grant.
  task automatic test_eop_credit();
    int faulty;
    int counts[8];
    int poisoned;
    path_setup(Port0, 8, Port1, 16, 8, 1, 0, 0, 2);
    repeat (50) @(posedge clk);
    lane0.full_rate = 1;
    faulty = 0;
    for (int i = 0; i < 40; i++) begin
      int delta;
      delta = $urandom_range(3, 1);
      lane_send(0, data_pkt(4'h9, 8, $urandom_range(256, 8)), 0, (i % 2) ? delta : -delta);
      faulty++;
      if (i % 4 == 3) lane_send(0, data_pkt(4'h9, 8, $urandom_range(256, 1)));
    end
    drain();
    for (int i = 0; i < 24; i++) lane_send(0, data_pkt(4'h9, 8, $urandom_range(256, 1)));
    drain();
    poisoned = 0;
    for (int adp = Port0; adp <= Port1; adp += 2) begin
      read_counters(adp, counts);
      poisoned += counts[CntPoisoned];
    end
    check(poisoned == faulty, $sformatf("eop_credit: %0d packets counted Poisoned, %0d sent faulty",
                                        poisoned, faulty));
  endtask

  // One ingress feeding two egresses on credit-limited paths for 20,000 cycles
  task automatic test_contend();
    watchdog_limit = 400000;
    path_setup(Port0, 8, Port1, 16, 8, 1, 0, 0, 2);
    path_setup(Port0, 9, Port1, 17, 8, 1, 0, 0, 2);
    path_setup(Port0, 10, Hia, 20, 8);
    path_setup(Port1, 8, Port0, 16, 8, 1, 0, 0, 2);
    lane1.free_delay_min = 10;
    lane1.free_delay_max = 60;
    lane0.full_rate = 1;
    repeat (50) @(posedge clk);
    while (cycle < 24000) begin
      for (int i = 0; i < 20; i++) lane_send(0, data_pkt(4'h9, 8 + $urandom_range(2), $urandom_range(256, 1)));
      for (int i = 0; i < 4; i++) lane_send(1, data_pkt(4'h9, 8, $urandom_range(256, 1)));
      while (lane0.send_q.size() >= 10) @(posedge clk);
    end
    drain(100000);
  endtask

  // Counter sets: a path with CE counts its enqueued packets in its set,
  // and a write clears a counter
  task automatic test_counters();
    dws_t values;
    int counts[8];
    dws_t data;
    dws_t none;
    bit [3:0] answer_pdf;
    bit ok;
    lane_paths();
    data.push_back(path_dw0(Port1, 16, 8));
    data.push_back(path_dw1(1, 1, 0, 0) | (32'd2 << 12) | (32'd1 << 23));
    cfg_write(SpacePath, Port0, 2 * 8, data);
    data.delete();
    data.push_back(path_dw0(Port1, 17, 8));
    data.push_back(path_dw1(1, 1, 0, 0) | (32'd9 << 12) | (32'd1 << 23));
    cfg_write(SpacePath, Port0, 2 * 9, data);
    repeat (50) @(posedge clk);
    for (int i = 0; i < 30; i++) lane_send(0, data_pkt(4'h9, 8, $urandom_range(256, 1)));
    for (int i = 0; i < 10; i++) lane_send(0, data_pkt(4'h9, 9, $urandom_range(256, 1)));
    // A misconfigured partner sends on a HopID that has no path here
    lane0.ignore_credit[40] = 1;
    for (int i = 0; i < 5; i++) lane_send(0, data_pkt(4'h9, 40, $urandom_range(256, 1)));
    drain();
    cm.request(PdfRead, 0, SpaceCounter, Port0, 8, 32, none, values, answer_pdf, ok);
    check(values.size() == 36, $sformatf("counter sets read back %0d DWs", values.size()));
    if (values.size() == 36) begin
      for (int n = 0; n < 8; n++) begin
        check(values[3+4*n] == ((n == 2) ? 30 : 0) && values[4+4*n] == 0 && values[5+4*n] == 0 &&
              values[6+4*n] == 0, $sformatf("counter set %0d reads %0d %0d %0d %0d", n,
                                            values[3+4*n], values[4+4*n], values[5+4*n], values[6+4*n]));
      end
    end
    read_counters(Port0, counts);
    check(counts[CntNoPath] == 5, $sformatf("NoPath of adapter 1 is %0d, expected 5", counts[CntNoPath]));
    cfg_write1(SpaceCounter, Port0, CntNoPath, 32'h0);
    read_counters(Port0, counts);
    check(counts[CntNoPath] == 0, $sformatf("NoPath reads %0d after a clear", counts[CntNoPath]));
    predicted_drops[Port0][CntNoPath] = 0;
  endtask

  // Lane Disable reaches its pin and Lane State reads Disabled
  task automatic test_lane_disable();
    dws_t values;
    cfg_write1(SpaceAdapter, Port1, 9, 32'h0000_4000);
    repeat (5) @(posedge clk);
    check(p1_lane_disable === 1'b1 && p0_lane_disable === 1'b0, "Lane Disable does not reach p1_lane_disable alone");
    cfg_read(SpaceAdapter, Port1, 8, 4, values);
    cfg_read(SpaceAdapter, Port1 + 1, 8, 4, values);
    cfg_write1(SpaceAdapter, Port1 + 1, 9, 32'h0000_4000);
    cfg_write1(SpaceAdapter, Port1, 9, 32'h0000_0000);
    repeat (5) @(posedge clk);
    check(p1_lane_disable === 1'b0, "Lane Disable kept after it was cleared");
    cfg_read(SpaceAdapter, Port1, 8, 4, values);
    cfg_read(SpaceAdapter, Port1 + 1, 0, 12, values);
  endtask

  // Control packets the router drops and counts: Inter-Domain and Enhanced
  // Notification Acknowledgement packets addressed to it, and a bad CRC
  task automatic test_ctl_drops();
    dws_t values;
    dws_t none;
    dws_t body;
    int counts[8];
    int action;
    int out_adp;
    for (int pdf = 6; pdf <= 8; pdf++) begin
      body = make_ctl(0, 32'h0000_0000, none);
      void'(model.control_down(4'(pdf), body, action, out_adp));
      cm.send(ctl_pkt(4'(pdf), body));
    end
    body = make_ctl(0, req_dw3(SpaceRouter, 0, 0, 1, 2), none);
    body[3] = ~body[3];
    void'(model.control_down(PdfRead, body, action, out_adp));
    cm.send(ctl_pkt(PdfRead, body));
    repeat (2000) @(posedge clk);
    check(cm.ctl_rx.size() == 0, $sformatf("%0d answers to packets that must be dropped", cm.ctl_rx.size()));
    cfg_read(SpaceRouter, 0, 0, 0, values);
    cfg_read(SpaceRouter, 0, 14, 3, values);
    read_counters(0, counts);
    check(counts[CntCtl] == model.counters[0][CntCtl], $sformatf(
          "Ctl counter reads %0d, the model counts %0d", counts[CntCtl], model.counters[0][CntCtl]));
  endtask

  // Everything at once: lane traffic both ways, the host interface in and
  // out, and a USB3 tunnel across port 0, all with backpressure
  task automatic test_mixed();
    watchdog_limit = 400000;
    lane_paths(12, 24);
    path_setup(Port0, 30, Hia, 30, 8);
    path_setup(Hia, 31, Port1, 31, 8, 1, 0, 0, 16);
    path_setup(Port0, 12, Usb0, 8, 8);
    path_setup(Usb0, 8, Port0, 12, 8, 1, 0, 0, 16);
    cfg_write1(SpaceAdapter, Usb0, 9, 32'hC000_0000);
    lane0.ready_percent = 60;
    lane1.ready_percent = 70;
    usb0.ready_percent = 60;
    repeat (50) @(posedge clk);
    for (int round = 0; round < 20; round++) begin
      for (int i = 0; i < 15; i++) lane_send($urandom_range(1), data_pkt(4'($urandom_range(15)), 8 + $urandom_range(3), $urandom_range(256, 1)));
      for (int i = 0; i < 3; i++) lane_send(0, data_pkt(4'h9, 30, $urandom_range(256, 1)));
      for (int i = 0; i < 2; i++) hia_send(data_pkt(4'h9, 31, $urandom_range(256, 1)));
      usb3_send(Usb0, usb3_data_pkt(20 + $urandom_range(1024, 0)));
      usb3_send(Usb0, random_pkt(4'h3, 7'd0, 20));
      begin
        bytes_t parts[$];
        bit [3:0] pdfs[$];
        ref_pkt item;
        item = usb3_data_pkt(20 + $urandom_range(1024, 0));
        usb3_segments(item.data, parts, pdfs);
        foreach (parts[j]) begin
          ref_pkt segment;
          segment = new(pdfs[j], 7'd12, parts[j].size());
          segment.data = parts[j];
          lane_send(0, segment);
        end
      end
      repeat ($urandom_range(400, 100)) @(posedge clk);
    end
    drain(100000);
  endtask

  task automatic run_test(string name);
    case (name)
      "smoke": test_smoke();
      "enum": test_enum();
      "adp_types": test_adp_types();
      "pcie_cap": test_pcie_cap();
      "pcie_traffic": pcie_traffic_one(8, 0, 30, 31);
      "pcie_os": pcie_os_one(8, 0, 30, 31, 6);
      "lane": begin
        balance_enabled = 1;
        test_lane();
      end
      "latency": begin
        balance_enabled = 1;
        test_latency();
      end
      "usb3": test_usb3();
      "reset": test_reset();
      "first_cycle": test_first_cycle();
      "reset_outputs": test_reset_outputs();
      "pcie_first_cycle": test_pcie_first_cycle();
      "path_race": test_path_race();
      "len256": begin
        balance_enabled = 1;
        test_len256();
      end
      "back2back": begin
        balance_enabled = 1;
        test_back2back();
      end
      "read60": test_read60();
      "path_writes": begin
        balance_enabled = 1;
        test_path_writes();
      end
      "updown": test_updown();
      "dup_write": test_dup_write();
      "eop": begin
        balance_enabled = 1;
        test_eop();
      end
      "throughput": begin
        balance_enabled = 1;
        test_throughput();
      end
      "notify": test_notify();
      "mixed": test_mixed();
      "ctl_drops": test_ctl_drops();
      "counters": test_counters();
      "lane_disable": test_lane_disable();
      "ese_shared": test_ese_shared();
      "recovery": begin
        balance_enabled = 1;
        test_recovery();
      end
      "linkdrop": test_linkdrop();
      "linkdrop_beat": begin
        balance_enabled = 1;
        test_linkdrop_beat();
      end
      "overrun": begin
        balance_enabled = 1;
        test_overrun();
      end
      "overrun_mix": begin
        balance_enabled = 1;
        test_overrun_mix();
      end
      "eop_credit": begin
        balance_enabled = 1;
        test_eop_credit();
      end
      "contend": begin
        balance_enabled = 1;
        test_contend();
      end
      "shared_revalid": begin
        balance_enabled = 1;
        test_shared_revalid();
      end
      "unplug_usb3": test_unplug_usb3();
      "retry": test_retry();
      "axi_err": test_axi_err();
      "priority": test_priority();
      "hec": begin
        balance_enabled = 1;
        test_hec();
      end
      "sleep_entry": test_sleep_entry();
      "sleep_cancel": test_sleep_cancel();
      "wake_source": test_wake_source();
      "entry_race": test_entry_race();
      "hpe_entry": test_hpe_entry();
      "version": test_version();
      default: fail($sformatf("no test named %s", name));
    endcase
  endtask
