// PCIe tunnel between the host's root port (host pe0) and the upstream port
// of the dock's switch (device pe0)

  localparam int HostPcie = 8;
  localparam int DevicePcie = 8;
  localparam int PcieDownHop = 11;
  localparam int PcieUpHop = 12;
  localparam bit [4:0] LtssmDetect = 5'h00;
  localparam bit [4:0] LtssmL0 = 5'h10;

  //--------------------------------------------------------------------------
  // Data link layer packets end to end. As for USB3 items, each direction
  // keeps what was sent in order, a packet that comes out whole must be the
  // next one sent or a later one, and a nullified TLP stands for one that
  // the tunnel lost part of. A ref_pkt carries the kind in its pdf.

  ref_pkt pcie_down_sent[$];
  ref_pkt pcie_up_sent[$];
  int pcie_delivered[2] = '{0, 0};
  int pcie_nullified[2] = '{0, 0};
  int pcie_skipped[2] = '{0, 0};
  bit pcie_allow_loss = 0;

  function automatic void pcie_seen(bit down, bit kind, bytes_t data, int len, bit nullify);
    ref_pkt got;
    int match;
    string where;
    where = down ? "device pcie adapter 8" : "host pcie adapter 8";
    if (nullify) begin
      pcie_nullified[down]++;
      if (kind) fail($sformatf("%s: DLLP presented with nullify", where));
      else if (!pcie_allow_loss) fail($sformatf("%s: TLP of %0d bytes nullified", where, len));
      return;
    end
    if (data.size() != len) begin
      fail($sformatf("%s: %s with out_len %0d carries %0d bytes without nullify", where,
                     kind ? "DLLP" : "TLP", len, data.size()));
      return;
    end
    got = new({3'b0, kind}, 7'd0, len);
    got.data = data;
    match = -1;
    for (int i = 0; i < (down ? pcie_down_sent.size() : pcie_up_sent.size()); i++) begin
      ref_pkt sent;
      sent = down ? pcie_down_sent[i] : pcie_up_sent[i];
      if (sent.differs(got) == "") begin
        match = i;
        break;
      end
    end
    if (match < 0) begin
      fail($sformatf("%s: %s of %0d bytes matches nothing sent, so it was cut, spliced or corrupted",
                     where, kind ? "DLLP" : "TLP", len));
      return;
    end
    for (int i = 0; i < match; i++) begin
      ref_pkt skipped;
      skipped = down ? pcie_down_sent.pop_front() : pcie_up_sent.pop_front();
      if (!skipped.may_drop)
        fail($sformatf("%s: %s was never delivered whole, a later packet was", where,
                       skipped.show()));
      pcie_skipped[down]++;
    end
    if (down) void'(pcie_down_sent.pop_front());
    else void'(pcie_up_sent.pop_front());
    pcie_delivered[down]++;
    checks++;
  endfunction

  always @(posedge clk) begin
    while (device_pcie_up.received.size() != 0) begin
      pcie_seen(1, device_pcie_up.received[0].kind, device_pcie_up.received[0].data,
                device_pcie_up.received[0].len, device_pcie_up.received[0].nullify);
      void'(device_pcie_up.received.pop_front());
    end
    while (host_pcie.received.size() != 0) begin
      pcie_seen(0, host_pcie.received[0].kind, host_pcie.received[0].data,
                host_pcie.received[0].len, host_pcie.received[0].nullify);
      void'(host_pcie.received.pop_front());
    end
    if (device_pcie_down.received.size() != 0 || device_pcie_down.os_received.size() != 0) begin
      fail("device pcie adapter 9 got a packet, with no path to it");
      device_pcie_down.received.delete();
      device_pcie_down.os_received.delete();
    end
  end

  function automatic ref_pkt pcie_packet(bit kind, int len);
    ref_pkt packet;
    packet = random_pkt({3'b0, kind}, 7'd0, len);
    packet.may_drop = pcie_allow_loss;
    return packet;
  endfunction

  task automatic pcie_send(bit down, ref_pkt packet);
    if (down) begin
      pcie_down_sent.push_back(packet);
      host_pcie.send(packet.pdf[0], packet.data);
    end else begin
      pcie_up_sent.push_back(packet);
      device_pcie_up.send(packet.pdf[0], packet.data);
    end
  endtask

  // Mostly TLPs of up to 300 bytes, some up to the largest, and a DLLP of 8
  // bytes for every few TLPs
  function automatic ref_pkt random_dll();
    int draw;
    draw = $urandom_range(99);
    if (draw < 20) return pcie_packet(1, 8);
    if (draw < 25) return pcie_packet(1, $urandom_range(252, 1));
    if (draw < 80) return pcie_packet(0, $urandom_range(300, 4));
    return pcie_packet(0, $urandom_range(4128, 301));
  endfunction

  task automatic pcie_traffic(int count);
    for (int i = 0; i < count; i++) begin
      pcie_send(1, random_dll());
      pcie_send(0, random_dll());
    end
  endtask

  function automatic int pcie_outstanding(bit down);
    int count;
    count = 0;
    if (down) foreach (pcie_down_sent[i]) count += !pcie_down_sent[i].may_drop;
    else foreach (pcie_up_sent[i]) count += !pcie_up_sent[i].may_drop;
    return count;
  endfunction

  task automatic pcie_drain(int limit = 100000);
    int waited;
    waited = 0;
    while ((pcie_outstanding(1) != 0 || pcie_outstanding(0) != 0 || !host_pcie.idle() ||
            !device_pcie_up.idle()) && waited < limit) begin
      @(posedge clk);
      waited++;
    end
    repeat (300) @(posedge clk);
    check(pcie_outstanding(1) == 0 && pcie_outstanding(0) == 0, $sformatf(
          "%0d PCIe packets down and %0d up never arrived whole", pcie_outstanding(1),
          pcie_outstanding(0)));
  endtask

  function automatic void pcie_forgive();
    foreach (pcie_down_sent[i]) pcie_down_sent[i].may_drop = 1;
    foreach (pcie_up_sent[i]) pcie_up_sent[i].may_drop = 1;
  endfunction

  //--------------------------------------------------------------------------
  // Port pins and ordered sets

  task automatic port_state(bit device, bit up, bit [4:0] ltssm, bit ei);
    if (device) begin
      device_pcie_up.link_up <= up;
      device_pcie_up.ltssm <= ltssm;
      device_pcie_up.ei_in <= ei;
    end else begin
      host_pcie.link_up <= up;
      host_pcie.ltssm <= ltssm;
      host_pcie.ei_in <= ei;
    end
  endtask

  // TS1, TS2 and EIOS as the 16 bytes of a 128b/130b ordered set
  function automatic bit [127:0] ordered_set(int kind, int number);
    bytes_t set;
    bit [127:0] packed_set;
    for (int i = 0; i < 16; i++) set.push_back(kind == 2 ? 8'h66 : kind == 0 ? 8'h4A : 8'h45);
    if (kind != 2) begin
      set[0] = (kind == 0) ? 8'h1E : 8'h2D;
      set[1] = 8'(number);
      set[2] = 8'h00;
    end
    packed_set = '0;
    for (int i = 0; i < 16; i++) packed_set[32*(i/4)+31-8*(i%4)-:8] = set[i];
    return packed_set;
  endfunction

  bit [127:0] os_down_sent[$];
  bit [127:0] os_up_sent[$];

  task automatic os_send(bit down, bit [127:0] set);
    int waited;
    if (down) begin
      os_down_sent.push_back(set);
      host_pcie.os_in_valid <= 1;
      host_pcie.os_in_data <= set;
      @(posedge clk);
      waited = 0;
      while (!h_pe0_os_in_ready && waited < 2000) begin
        @(posedge clk);
        waited++;
      end
      host_pcie.os_in_valid <= 0;
    end else begin
      os_up_sent.push_back(set);
      device_pcie_up.os_in_valid <= 1;
      device_pcie_up.os_in_data <= set;
      @(posedge clk);
      waited = 0;
      while (!d_pe0_os_in_ready && waited < 2000) begin
        @(posedge clk);
        waited++;
      end
      device_pcie_up.os_in_valid <= 0;
    end
    check(waited < 2000, "ordered set never taken");
  endtask

  // Both ports send TS1 and then TS2 sets, and each must see the other's
  // in order
  task automatic train(int count = 4);
    int waited;
    os_down_sent.delete();
    os_up_sent.delete();
    host_pcie.os_received.delete();
    device_pcie_up.os_received.delete();
    fork
      for (int i = 0; i < count; i++) os_send(1, ordered_set(0, i));
      for (int i = 0; i < count; i++) os_send(0, ordered_set(0, i));
    join
    fork
      for (int i = 0; i < count; i++) os_send(1, ordered_set(1, i));
      for (int i = 0; i < count; i++) os_send(0, ordered_set(1, i));
    join
    waited = 0;
    while ((device_pcie_up.os_received.size() < os_down_sent.size() ||
            host_pcie.os_received.size() < os_up_sent.size()) && waited < 5000) begin
      @(posedge clk);
      waited++;
    end
    check(device_pcie_up.os_received == os_down_sent && host_pcie.os_received == os_up_sent,
          $sformatf("ordered sets: %0d of %0d arrived down and %0d of %0d up, or out of order",
                    device_pcie_up.os_received.size(), os_down_sent.size(),
                    host_pcie.os_received.size(), os_up_sent.size()));
    port_state(0, 1, LtssmL0, 0);
    port_state(1, 1, LtssmL0, 0);
  endtask

  // Wait until a condition on the pins holds, for at most limit cycles
  task automatic wait_pins(string what, int which, bit value, int limit);
    int waited;
    bit now;
    waited = 0;
    do begin
      case (which)
        0: now = d_pe0_perst_n_out;
        1: now = h_pe0_tunnel_up && d_pe0_tunnel_up;
        2: now = h_pe0_ei_out;
        default: now = d_pe0_ei_out;
      endcase
      if (now == value) break;
      @(posedge clk);
      waited++;
    end while (waited < limit);
    check(now == value, $sformatf("%s not seen within %0d cycles", what, limit));
  endtask

  // Path Credits Allocated of the PCIe paths
  int pcie_adapter_cells = 8;
  int pcie_lane_cells = 16;

  // The PCIe path each way, then PE on both adapters. The host adapter is
  // Downstream, so it sends its PERST state and the device's Upstream
  // adapter releases PERST# on PERST Inactive.
  task automatic pcie_setup(bit host_side = 1);
    if (host_side) path_setup(0, HostPcie, 8, HostPort, PcieDownHop, pcie_adapter_cells);
    path_setup(0, HostPort, PcieUpHop, HostPcie, 8, pcie_lane_cells);
    path_setup(1, DevicePort, PcieDownHop, DevicePcie, 8, pcie_lane_cells);
    path_setup(1, DevicePcie, 8, DevicePort, PcieUpHop, pcie_adapter_cells);
    if (host_side) cfg_write1(0, SpaceAdapter, HostPcie, 9, 32'h8000_0000);
    cfg_write1(1, SpaceAdapter, DevicePcie, 9, 32'h8000_0000);
    wait_pins("tunnel_up at both adapters", 1, 1, 100);
    wait_pins("PERST# released at the device", 0, 1, 2000);
  endtask

  // Ports stay in Detect, in electrical idle, until the tunnel is set up,
  // then leave electrical idle and train. Note that the host adapter's own
  // 2h and PERST packet on activation reach the device adapter before its
  // PE is set and are dropped there (NoPath), so the counters are taken as
  // they stand after bring-up.
  int host_base[8];
  int device_base[8];

  task automatic pcie_bring_up();
    pcie_setup();
    port_state(0, 0, 5'h02, 0);
    port_state(1, 0, 5'h02, 0);
    wait_pins("the host's transmitter out of electrical idle at the device", 3, 0, 500);
    wait_pins("the device's transmitter out of electrical idle at the host", 2, 0, 500);
    train();
    read_counters(0, HostPcie, host_base);
    read_counters(1, DevicePcie, device_base);
  endtask

  task automatic pcie_counters_clean(string when);
    int host_values[8];
    int device_values[8];
    bit clean;
    read_counters(0, HostPcie, host_values);
    read_counters(1, DevicePcie, device_values);
    clean = 1;
    foreach (host_values[c])
      if (c inside {CntNoPath, CntFraming, CntLinkDiscard} &&
          (host_values[c] != host_base[c] || device_values[c] != device_base[c]))
        clean = 0;
    check(clean, $sformatf(
          "%s: PCIe adapter counters NoPath, Framing and LinkDiscard went from %0d %0d %0d to %0d %0d %0d at the host and from %0d %0d %0d to %0d %0d %0d at the device",
          when, host_base[CntNoPath], host_base[CntFraming], host_base[CntLinkDiscard],
          host_values[CntNoPath], host_values[CntFraming], host_values[CntLinkDiscard],
          device_base[CntNoPath], device_base[CntFraming], device_base[CntLinkDiscard],
          device_values[CntNoPath], device_values[CntFraming], device_values[CntLinkDiscard]));
  endtask

  //--------------------------------------------------------------------------
  // Tests

  // TLPs, DLLPs and training ordered sets end to end
  task automatic test_pcie();
    pcie_bring_up();
    pcie_traffic(80);
    pcie_drain();
    check(pcie_delivered[1] == 80 && pcie_delivered[0] == 80, $sformatf(
          "%0d PCIe packets delivered down and %0d up, 80 each sent", pcie_delivered[1],
          pcie_delivered[0]));
    pcie_counters_clean("after traffic");
    $display("pcie: %0d packets down and %0d up delivered whole", pcie_delivered[1],
             pcie_delivered[0]);
  endtask

  // Feeders keep one packet queued at each port while on
  bit feed_down = 0;
  bit feed_up = 0;

  task automatic feeder(bit down);
    int index;
    index = 0;
    forever begin
      @(posedge clk);
      if (down ? feed_down && host_pcie.idle() : feed_up && device_pcie_up.idle()) begin
        pcie_send(down, (index % 5 == 4) ? pcie_packet(1, 8) : pcie_packet(0, 278));
        index++;
      end
    end
  endtask

  // PERST# from the platform under full TLP load, then released: the
  // device's port leaves reset, both ports train again and traffic resumes
  task automatic test_perst_load();
    int delivered_before;
    pcie_bring_up();
    fork
      feeder(1);
      feeder(0);
    join_none
    feed_down = 1;
    feed_up = 1;
    repeat (3000) @(posedge clk);
    delivered_before = pcie_delivered[1];
    check(delivered_before > 20, $sformatf("only %0d TLPs down before PERST", delivered_before));

    // PERST# asserted: the switch port goes into reset at once and stops,
    // while the root port keeps its TLPs coming for a while
    pcie_allow_loss = 1;
    pcie_forgive();
    host_pcie.perst_n_in <= 0;
    wait_pins("PERST# asserted at the device", 0, 0, 1000);
    feed_up = 0;
    port_state(1, 0, LtssmDetect, 1);
    repeat (2000) @(posedge clk);
    feed_down = 0;
    port_state(0, 0, LtssmDetect, 1);
    repeat (1000) @(posedge clk);
    check(d_pe0_perst_n_out === 1'b0, "PERST# released at the device while the platform holds it");

    // Released: both ports train again
    host_pcie.perst_n_in <= 1;
    wait_pins("PERST# released at the device", 0, 1, 1500);
    port_state(0, 0, 5'h02, 0);
    port_state(1, 0, 5'h02, 0);
    wait_pins("the host's transmitter out of electrical idle at the device", 3, 0, 500);
    wait_pins("the device's transmitter out of electrical idle at the host", 2, 0, 500);
    train();
    repeat (200) @(posedge clk);

    // Traffic resumes and every packet from here on must arrive
    pcie_allow_loss = 0;
    pcie_traffic(30);
    pcie_drain();
    $display("pcie: %0d and %0d packets delivered, %0d and %0d skipped, %0d and %0d nullified (down, up)",
             pcie_delivered[1], pcie_delivered[0], pcie_skipped[1], pcie_skipped[0],
             pcie_nullified[1], pcie_nullified[0]);
  endtask

  // Segment counts of the TLPs of one round: 2, 3, 1, 2, 4 and 2 segments
  int round_lengths[6] = '{278, 600, 100, 300, 900, 260};

  function automatic int segments_of_tlp(int len);
    return (len + 251) / 252;
  endfunction

  // For each pair of consecutive TLP segments on the cable toward the
  // device, a round of TLPs in which exactly that pair is lost. The TLPs
  // that lose a segment may be nullified or missing, and every other one
  // must arrive whole.
  task automatic test_seg_loss_pairs();
    int total;
    int first_of[6];
    pcie_bring_up();
    total = 0;
    foreach (round_lengths[i]) begin
      first_of[i] = total;
      total += segments_of_tlp(round_lengths[i]);
    end
    for (int pair = 0; pair < total - 1; pair++) begin
      cable.a_to_b.lose_hopid = PcieDownHop;
      cable.a_to_b.lose_pdfs = 16'h0098;
      cable.a_to_b.lose_skip = pair;
      cable.a_to_b.lose_count = 2;
      pcie_allow_loss = 1;
      foreach (round_lengths[i]) begin
        ref_pkt packet;
        int last;
        last = first_of[i] + segments_of_tlp(round_lengths[i]) - 1;
        packet = pcie_packet(0, round_lengths[i]);
        packet.may_drop = (pair <= last && pair + 1 >= first_of[i]);
        pcie_send(1, packet);
      end

      // One more TLP after the round must arrive, which shows the adapter
      // took up again
      pcie_send(1, pcie_packet(0, 278));
      pcie_down_sent[pcie_down_sent.size()-1].may_drop = 0;
      pcie_drain();
      check(cable.a_to_b.lose_count == 0, $sformatf("pair %0d: the losses were not all used",
                                                    pair));
      wait_synced();
    end
    cable.a_to_b.lose_hopid = -1;
    $display("pcie: %0d pairs lost, %0d TLPs delivered whole, %0d nullified, %0d missing",
             total - 1, pcie_delivered[1], pcie_nullified[1], pcie_skipped[1]);
  endtask

  // Cable pulled in the middle of a TLP segment on its way to the device,
  // then plugged again and the tunnel set up anew
  task automatic test_unplug_tlp();
    int seen;
    pcie_bring_up();
    fork
      feeder(1);
      feeder(0);
    join_none
    feed_down = 1;
    feed_up = 1;
    repeat (1000) @(posedge clk);
    seen = cm.notif_log.size();
    pcie_allow_loss = 1;
    pcie_forgive();
    cable.unplug_mid_packet(0, PcieDownHop);
    host_model.unplug(HostPort);
    device_model.reset();
    device_model.link_up[DevicePort] = 0;

    // Upstream loss asserts the device's PERST#, and the tunnel is down
    repeat (20) @(posedge clk);
    check(d_pe0_perst_n_out === 1'b0 && h_pe0_tunnel_up === 1'b0 && d_pe0_tunnel_up === 1'b0,
          "PERST# not asserted at the device or a tunnel still up after the unplug");
    feed_down = 0;
    feed_up = 0;
    port_state(0, 0, LtssmDetect, 1);
    port_state(1, 0, LtssmDetect, 1);
    expect_hotplug(seen, 1);
    repeat (2000) @(posedge clk);

    // Plug again, enumerate the device and set the tunnel up again. The
    // host adapter kept its entry and PE, so its periodic PERST state
    // releases the device.
    seen = cm.notif_log.size();
    cable_plug();
    expect_hotplug(seen, 0);
    enumerate_device();
    pcie_setup(0);
    port_state(0, 0, 5'h02, 0);
    port_state(1, 0, 5'h02, 0);
    wait_pins("the host's transmitter out of electrical idle at the device", 3, 0, 500);
    train();
    pcie_allow_loss = 0;
    pcie_traffic(20);
    pcie_drain();
    $display("pcie: %0d and %0d packets delivered, %0d and %0d skipped, %0d and %0d nullified (down, up)",
             pcie_delivered[1], pcie_delivered[0], pcie_skipped[1], pcie_skipped[0],
             pcie_nullified[1], pcie_nullified[0]);
  endtask
