// Host tests of the transmit ring's buffer bytes and of mixed traffic

  // Every transmit buffer filled with A5h, so bytes past LENGTH in the
  // buffer's last AXI beat are nonzero. On the lane they must read as idle
  // DWs and padding of zero, which the port model checks on every beat.
  task automatic test_hia_pad();
    dws_t none;
    dws_t body;
    int errors_before;
    int lengths[] = '{13, 1, 2, 3, 5, 14, 15, 17, 30, 31, 33, 61, 100, 255};
    for (int k = 0; k < cm.TxSize; k++)
      for (int i = 0; i < 256; i++) cm.mem.poke(cm.TxBufs + 256 * k + i, 8'hA5);
    cfg_write1(SpaceRouter, 0, 3, 32'h8000_0000);
    path_setup(Hia, 40, Port0, 50, 8);
    repeat (50) @(posedge clk);
    errors_before = lane0.errors;

    // Read Requests of LENGTH 16 down to the router behind port 0
    for (int round = 0; round < 4; round++) begin
      ref_pkt down;
      body = make_ctl(56'h01, req_dw3(SpaceRouter, 0, round, 1, round), none);
      down = ctl_pkt(PdfRead, body);
      down.serial = serial++;
      expect_at(Port0, down);
      cm.send(down);
    end
    drain();

    // Data packets whose LENGTH leaves padding in the last payload DW
    foreach (lengths[i]) hia_send(data_pkt(4'h9, 40, lengths[i]));
    drain();
    $display("hia_pad: port 0 took %0d packets with %0d transmit errors", lane0.received_count,
             lane0.errors - errors_before);
    check(lane0.errors == errors_before, $sformatf(
          "port 0: %0d transmit errors (idle DWs or padding not zero) on packets from buffers holding A5h past LENGTH",
          lane0.errors - errors_before));
  endtask

  // 278-byte TLPs from pe0 into adapter 8, whose entry 8 leads to port 0,
  // while the same egress carries a USB3 tunnel from adapter 6 and lane
  // packets from port 1, with port 0 taking two beats in three
  task automatic test_head_pcie();
    int rounds;
    int ready;
    int tlps;
    if (!$value$plusargs("rounds=%d", rounds)) rounds = 40;
    watchdog_limit = 400000;
    pcie_tunnel_open(8, 0, 30, 31);
    path_setup(Port0, 12, Usb0, 8, 8);
    path_setup(Usb0, 8, Port0, 12, 8, 1, 0, 0, 16);
    cfg_write1(SpaceAdapter, Usb0, 9, 32'hC000_0000);
    for (int k = 0; k < 2; k++) path_setup(Port1, 8 + k, Port0, 16 + k, 12, 1, 0, 0, 16);
    if (!$value$plusargs("ready=%d", ready)) ready = 80;
    if (!$value$plusargs("tlps=%d", tlps)) tlps = 3;
    repeat (50) @(posedge clk);
    lane0.ready_percent = ready;
    for (int round = 0; round < rounds; round++) begin
      for (int i = 0; i < tlps; i++)
        pcie_from_port(8, Port0, 30, pcie_packet(hu_pcie_ref_pkg::KindTlp, 278));
      usb3_send(Usb0, usb3_data_pkt($urandom_range(1044, 20)));
      for (int i = 0; i < 4; i++) lane_send(1, data_pkt(4'h9, 8 + (i % 2), $urandom_range(256, 1)));
      repeat ($urandom_range(200, 80)) @(posedge clk);
    end
    drain(100000);
    lane0.ready_percent = 100;
    pcie_tunnel_drain(8);
    check(pcie_port_checked[8] == 0, $sformatf("pe0 got %0d packets, none were sent toward it",
                                               pcie_port_checked[8]));
  endtask

  // USB3 data items of 17 to 1,044 bytes into adapter 6 toward port 0
  // while the host interface adapter sends packets to the same lane. The
  // host packets are whole beats long, so that they have no bytes past
  // LENGTH in their buffer's last beat.
  task automatic test_head_usb3();
    int rounds;
    int ready;
    int burst;
    int longest;
    if (!$value$plusargs("rounds=%d", rounds)) rounds = 60;
    if (!$value$plusargs("ready=%d", ready)) ready = 50;
    if (!$value$plusargs("burst=%d", burst)) burst = 6;
    if (!$value$plusargs("longest=%d", longest)) longest = 1044;
    watchdog_limit = 400000;
    path_setup(Port0, 12, Usb0, 8, 8);
    path_setup(Usb0, 8, Port0, 12, 8, 1, 0, 0, 16);
    cfg_write1(SpaceAdapter, Usb0, 9, 32'hC000_0000);
    path_setup(Hia, 40, Port0, 50, 8, 1, 0, 0, 16);
    repeat (50) @(posedge clk);
    lane0.ready_percent = ready;
    for (int round = 0; round < rounds; round++) begin
      for (int i = 0; i < burst; i++) usb3_send(Usb0, usb3_data_pkt($urandom_range(longest, 17)));
      for (int i = 0; i < burst; i++) hia_send(data_pkt(4'h9, 40, 32 * $urandom_range(8, 1)));
      while (usb0.send_q.size() > burst) @(posedge clk);
    end
    drain(100000);
    lane0.ready_percent = 100;
  endtask

  // Control packets down to both ports and local requests through the
  // transmit ring, while both ports send control packets up
  int head_ups_found = 0;

  task automatic head_ctl_up(int port, int count, ref ref_pkt ups[$]);
    dws_t data;
    dws_t body;
    ref_pkt up;
    for (int i = 0; i < count; i++) begin
      data.delete();
      data.push_back(32'hC0DE_0000 | (port << 12) | i);
      body = make_ctl(56'(2 * port + 1), req_dw3(SpaceRouter, 0, 256 + i, 1, i), data);
      up = ctl_pkt(PdfRead, body);
      ups.push_back(up);
      if (port == 0) lane0.send(up);
      else lane1.send(up);
      repeat ($urandom_range(80, 40)) @(posedge clk);
    end
  endtask

  task automatic test_head_ctl();
    ref_pkt ups[$];
    dws_t values;
    dws_t none;
    int count;
    int waited;
    if (!$value$plusargs("count=%d", count)) count = 60;
    watchdog_limit = 400000;
    cfg_write1(SpaceRouter, 0, 3, 32'h8000_0000);
    lane0.ready_percent = 70;
    lane1.ready_percent = 70;
    fork
      head_ctl_up(0, count, ups);
      head_ctl_up(1, count, ups);
      for (int i = 0; i < count; i++) begin
        for (int port = 0; port < 2; port++) begin
          ref_pkt down;
          dws_t body;
          body = make_ctl(56'(2 * port + 1), req_dw3(SpaceRouter, 0, i % 16, 1, i), none);
          down = ctl_pkt(PdfRead, body);
          down.serial = serial++;
          expect_at(2 * port + 1, down);
          cm.send(down);
        end
        repeat ($urandom_range(60, 30)) @(posedge clk);
      end
      for (int i = 0; i < count; i++) cfg_read(SpaceRouter, 0, i % 16, 1, values);
    join
    drain(40000);

    // Every packet from below reaches the host unchanged, once
    waited = 0;
    while (ups.size() != 0 && waited < 4000) begin
      @(posedge clk);
      waited++;
      for (int i = 0; i < ups.size(); i++) begin
        int hit;
        hit = -1;
        foreach (cm.ctl_rx[j]) if (cm.ctl_rx[j].differs(ups[i]) == "") hit = j;
        if (hit >= 0) begin
          cm.ctl_rx.delete(hit);
          ups.delete(i);
          head_ups_found++;
          i--;
        end
      end
    end
    $display("head_ctl: %0d of %0d control packets from the ports reached the host", head_ups_found,
             2 * count);
    check(ups.size() == 0 && head_ups_found == 2 * count, $sformatf(
          "%0d control packets from the ports never reached the host", ups.size()));
    lane0.ready_percent = 100;
    lane1.ready_percent = 100;
  endtask

  // An error notification left unacknowledged, so it is sent again, then a
  // reset of exactly one cycle. After it the router numbers its events
  // from 0 again (the two plug events first), and a new notification is
  // retransmitted until it is acknowledged.
  task automatic notif_reset_round(int extra);
    dws_t values;
    int copies;
    int quiet;
    int plugs;
    int waited;
    bit [1:0] next_seq;
    bit [31:0] dw3;
    cfg_write1(SpaceRouter, 0, 4, 32'h1);
    for (int i = 0; i < extra; i++) cfg_read(SpaceRouter, 0, 15, 2, values);
    cm.ack_notifications = 0;
    copies = cm.notif_copies;
    cfg_read(SpaceRouter, 0, 15, 2, values);
    repeat (700) @(posedge clk);
    check(cm.notif_copies > copies, "an unacknowledged notification was not sent again");

    // Reset for one cycle, with the host bus quiet
    quiet = 0;
    while (quiet < 8) begin
      @(posedge clk);
      quiet = (cm.bus_busy || !cm.tx_idle() || m_axi_arvalid || m_axi_rvalid || m_axi_awvalid ||
               m_axi_wvalid || m_axi_bvalid) ? 0 : quiet + 1;
    end
    forgive_all();
    rst <= 1;
    @(posedge clk);
    rst <= 0;
    model.reset();
    cm.ack_q.delete();
    cm.forget(56'h0);
    cm.ack_notifications = 1;
    plugs = cm.hotplug_seen;
    wait_synced();
    cm.start();

    // Both ports count as plugged after the reset, so their Hot Plug Events
    // take the first numbers
    waited = 0;
    while (cm.hotplug_seen < plugs + 2 && waited < 3000) begin
      @(posedge clk);
      waited++;
    end
    check(cm.hotplug_seen == plugs + 2, $sformatf("%0d Hot Plug Events after the reset, expected 2",
                                                  cm.hotplug_seen - plugs));
    repeat (300) @(posedge clk);

    // A new notification with the next number, sent again until acknowledged
    cfg_write1(SpaceRouter, 0, 4, 32'h1);
    cm.ack_notifications = 0;
    copies = cm.notif_copies;
    next_seq = cm.events.expected(56'h0);
    cfg_read(SpaceRouter, 0, 15, 2, values);
    dw3 = cm.event_log.size() != 0 ? cm.event_log[cm.event_log.size()-1].dw3 : 32'hFFFF_FFFF;
    check(dw3[31:30] == next_seq && dw3[7:0] == EvAddr, $sformatf(
          "first notification after the reset has DW3 %08h, expected EvErrAddr with sequence number %0d",
          dw3, next_seq));
    repeat (700) @(posedge clk);
    check(cm.notif_copies > copies, "the notification after the reset was not sent again");
    cm.ack_notifications = 1;
    repeat (800) @(posedge clk);
    copies = cm.notif_copies;
    repeat (800) @(posedge clk);
    check(cm.notif_copies == copies, $sformatf(
          "the notification was sent %0d more times after its acknowledgement", cm.notif_copies - copies));
    cfg_read(SpaceRouter, 0, 0, 1, values);
  endtask

  // Each round leaves the event number at another value at the reset. The
  // plug events of the bring-up are acknowledged before the first round
  // stops acknowledging, because an event still outstanding would hold back
  // the error notification behind it.
  task automatic test_notif_reset();
    int waited;
    waited = 0;
    while ((cm.hotplug_events < 2 || cm.ack_q.size() != 0) && waited < 3000) begin
      @(posedge clk);
      waited++;
    end
    check(cm.hotplug_events == 2 && cm.ack_q.size() == 0, $sformatf(
          "%0d Hot Plug Events after the bring-up, expected 2, %0d not acknowledged",
          cm.hotplug_events, cm.ack_q.size()));
    for (int extra = 0; extra < 4; extra++) notif_reset_round(extra);
  endtask

  function automatic bit mix_test_named(string name);
    return name inside {"hia_pad", "head_pcie", "head_usb3", "head_ctl", "notif_reset"};
  endfunction

  task automatic run_mix_test(string name);
    case (name)
      "hia_pad": test_hia_pad();
      "head_pcie": begin
        balance_enabled = 1;
        test_head_pcie();
      end
      "head_usb3": begin
        balance_enabled = 1;
        test_head_usb3();
      end
      "head_ctl": test_head_ctl();
      "notif_reset": test_notif_reset();
      default: fail($sformatf("no test named %s", name));
    endcase
  endtask
