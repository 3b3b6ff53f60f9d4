// Packed lane stream tests of the device build: throughput, latency, framing and overruns

  //--------------------------------------------------------------------------
  // Partner controls by port

  function automatic int lane_backlog(int port);
    case (port)
      0: return lane0.send_q.size();
      1: return lane1.send_q.size();
      default: return lane2.send_q.size();
    endcase
  endfunction

  function automatic void lane_full_rate(int port, bit on);
    case (port)
      0: lane0.full_rate = on;
      1: lane1.full_rate = on;
      default: lane2.full_rate = on;
    endcase
  endfunction

  function automatic void lane_gaps(int port, int percent, int most);
    case (port)
      0: begin
        lane0.gap_percent = percent;
        lane0.gap_dws_max = most;
      end
      1: begin
        lane1.gap_percent = percent;
        lane1.gap_dws_max = most;
      end
      default: begin
        lane2.gap_percent = percent;
        lane2.gap_dws_max = most;
      end
    endcase
  endfunction

  function automatic void lane_free_delay(int port, int low, int high);
    case (port)
      0: begin
        lane0.free_delay_min = low;
        lane0.free_delay_max = high;
      end
      1: begin
        lane1.free_delay_min = low;
        lane1.free_delay_max = high;
      end
      default: begin
        lane2.free_delay_min = low;
        lane2.free_delay_max = high;
      end
    endcase
  endfunction

  function automatic bit every_start_dw(int port);
    for (int d = 0; d < 8; d++) begin
      case (port)
        0: if (lane0.start_dw_seen[d] == 0) return 0;
        1: if (lane1.start_dw_seen[d] == 0) return 0;
        default: if (lane2.start_dw_seen[d] == 0) return 0;
      endcase
    end
    return 1;
  endfunction

  //--------------------------------------------------------------------------
  // Payload bytes leaving each USB4 port over a window

  longint window_start = -1;
  int window_length = 0;
  longint tx_bytes[3];
  longint tx_packets[3];

  always @(posedge clk) begin
    if (!rst && window_start >= 0 && cycle >= window_start && cycle < window_start + window_length)
      for (int p = 0; p < 3; p++)
        if (pin_tx_valid[p] && pin_tx_ready[p] && pin_tx_sop[p]) begin
          tx_bytes[p] += length_of(tx_header(p));
          tx_packets[p]++;
        end
  end

  // Count over the next length cycles, then give the worst port
  task automatic measure(int length, output real worst, output int worst_port);
    for (int p = 0; p < 3; p++) begin
      tx_bytes[p]   = 0;
      tx_packets[p] = 0;
    end
    window_length = length;
    window_start = cycle + 1;
    wait (cycle >= window_start + length);
    window_start = -1;
    worst = 1.0e9;
    worst_port = 0;
    for (int p = 0; p < 3; p++) begin
      real rate;
      rate = real'(tx_bytes[p]) / length;
      if (rate < worst) begin
        worst = rate;
        worst_port = p;
      end
    end
  endtask

  // Every port keeps a few packets queued at its partner, of payloads from
  // feed_min to feed_max bytes on the four load paths
  bit feeding = 0;
  int feed_min = 64;
  int feed_max = 256;

  task automatic feed(int port);
    while (feeding) begin
      if (lane_backlog(port) < 6)
        lane_send(port, data_pkt(4'h9, 8 + $urandom_range(3), $urandom_range(feed_max, feed_min)));
      else @(posedge clk);
    end
  endtask

  task automatic start_feeding();
    feeding = 1;
    fork
      feed(0);
      feed(1);
      feed(2);
    join_none
  endtask

  task automatic stop_feeding();
    feeding = 0;
    @(posedge clk);
  endtask

  // Cells of random parity: a few packets on a parked path of each port
  // hold cells at random places in the store for the whole run. The
  // partner grants the parked flow no credit, so it never leaves.
  localparam int ParkHop = 30;
  int parked[3];

  task automatic park_paths();
    for (int port = 0; port < 3; port++) begin
      path_setup(2 * port + 1, ParkHop, 2 * ((port + 1) % 3) + 1, ParkHop, 8, 1, 0, 0, 0);
      parked[port] = 0;
    end
  endtask

  // Parked packets go out between load packets at random places
  task automatic park_packets();
    for (int port = 0; port < 3; port++) begin
      int count;
      count = $urandom_range(7, 1);
      for (int i = 0; i < count; i++) begin
        repeat ($urandom_range(6)) lane_send(port, data_pkt(4'h9, 8 + $urandom_range(3), 64));
        lane_send(port, data_pkt(4'h9, ParkHop, $urandom_range(256, 64)));
        parked[port]++;
      end
    end
  endtask

  // Removal flushes the parked packets, each counted as NoPath
  task automatic unpark();
    foreach (expected[key])
      if (key % 128 == ParkHop)
        for (int i = 0; i < expected[key].size(); i++) expected[key][i].may_drop = 1;
    for (int port = 0; port < 3; port++) begin
      path_remove(2 * port + 1, ParkHop);
      predicted[2*port+1][CntNoPath] += parked[port];
    end
    repeat (100) @(posedge clk);
  endtask

  task automatic load_setup();
    start_all();
    permutation_paths(21, 23);
    park_paths();

    // Gaps of up to four DWs vary the start DWs. At the sizes that the
    // spacing rule limits (69 bytes is the tightest) they fit in the idle
    // DWs the rule leaves, so they cost no cycle there.
    for (int port = 0; port < 3; port++) begin
      lane_full_rate(port, 1);
      lane_gaps(port, 30, 4);
      lane_free_delay(port, 4, 8);
    end
    park_packets();
  endtask

  task automatic load_finish();
    stop_feeding();
    unpark();
    drain(200000);
    for (int port = 0; port < 3; port++) check_counters(2 * port + 1);
    check_balance();
  endtask

  // 64 to 256-byte mix over 20,000 cycles (+min_len, +max_len to narrow it)
  task automatic test_throughput();
    real worst;
    int worst_port;
    if (!$value$plusargs("min_len=%d", feed_min)) feed_min = 64;
    if (!$value$plusargs("max_len=%d", feed_max)) feed_max = 256;
    load_setup();
    start_feeding();
    repeat (2000) @(posedge clk);
    measure(20000, worst, worst_port);
    for (int port = 0; port < 3; port++) begin
      real rate;
      rate = real'(tx_bytes[port]) / 20000;
      $display("throughput: port %0d forwards %0.2f payload bytes a cycle, %0.1f Gb/s at 450 MHz (%0d packets in 20000 cycles)",
               port, rate, rate * 8.0 * 0.45, tx_packets[port]);
      check(rate >= 22.2, $sformatf("port %0d forwards %0.2f payload bytes a cycle, below 22.2", port,
                                    rate));
    end
    $display("throughput: %0d to %0d-byte payloads, worst port %0d at %0.2f payload bytes a cycle",
             feed_min, feed_max, worst_port, worst);
    check(every_start_dw(0) && every_start_dw(1) && every_start_dw(2),
          "a receive start DW was never used under load");
    load_finish();
  endtask

  // One short run at every payload size from +min_len to +max_len
  task automatic test_size_sweep();
    int low;
    int high;
    int length;
    int worst_size;
    int worst_port;
    real worst_rate;
    if (!$value$plusargs("min_len=%d", low)) low = 64;
    if (!$value$plusargs("max_len=%d", high)) high = 256;
    if (!$value$plusargs("window=%d", length)) length = 1200;
    watchdog_limit = 60000 + longint'(high - low + 1) * (length + 1000);
    load_setup();
    worst_rate = 1.0e9;
    worst_size = low;
    worst_port = 0;
    for (int size = low; size <= high; size++) begin
      real rate;
      int port;
      feed_min = size;
      feed_max = size;
      if (size == low) start_feeding();
      repeat (400) @(posedge clk);
      measure(length, rate, port);
      $display("size_sweep: %0d-byte payloads, %0.2f %0.2f %0.2f payload bytes a cycle on ports 0 to 2",
               size, real'(tx_bytes[0]) / length, real'(tx_bytes[1]) / length,
               real'(tx_bytes[2]) / length);
      check(rate >= 22.2, $sformatf("%0d-byte payloads: port %0d forwards %0.2f bytes a cycle, below 22.2",
                                    size, port, rate));
      if (rate < worst_rate) begin
        worst_rate = rate;
        worst_size = size;
        worst_port = port;
      end
    end
    $display("size_sweep: worst size %0d bytes, port %0d at %0.2f payload bytes a cycle", worst_size,
             worst_port, worst_rate);
    load_finish();
  endtask

  //--------------------------------------------------------------------------
  // A 256-byte packet whose end shares its beat with the start of a 4-byte one

  task automatic test_back2back_beat();
    int pairs;
    start_all();
    permutation_paths();
    lane1.full_rate = 1;
    pairs = 48;
    for (int i = 0; i < pairs; i++) begin
      lane_item big;
      lane_item tiny;
      big = new(data_pkt(4'h9, 8 + (i % 2), 256));
      big.start_dw = $urandom_range(6);
      tiny = new(data_pkt(4'h9, 8 + (i / 2) % 2, 4));
      tiny.start_dw = 7;
      lane_send_item(1, big);
      lane_send_item(1, tiny);
    end
    drain();
    $display("back2back_beat: %0d beats ended a 256-byte packet and started a 4-byte one",
             end_256_start_4[1]);
    check(end_256_start_4[1] == pairs, $sformatf(
          "%0d beats at port 1 ended a 256-byte packet and started a 4-byte one, expected %0d",
          end_256_start_4[1], pairs));
    check_counters(Down1);
    check_balance();
  endtask

  //--------------------------------------------------------------------------
  // Link drop at a beat that holds one packet's end and the next one's start

  // Receive side: port 1 drops in place of the end beat of a 256-byte
  // packet, which takes the start of a 64-byte packet with it. The first is
  // poisoned at its delivered end, the second never arrives.
  task automatic rx_drop_beat();
    lane_item big;
    lane_item follower;
    ref_pkt follower_out;
    dws_t values;
    int mark;
    for (int k = 0; k < 2; k++) path_setup(Down1, 8 + k, Down2, 16 + k, 8, 1, 0, 0, 16);
    for (int i = 0; i < 20; i++) lane_send(1, data_pkt(4'h9, 8 + i % 2, $urandom_range(256, 1)));
    drain();

    big = new(data_pkt(4'h9, 8, 256));
    big.start_dw = $urandom_range(6);
    big.drop_at_end = 1;
    follower = new(data_pkt(4'h9, 9, 64));
    follower.gap = 0;
    follower.report = 1;
    lane1.full_rate = 1;
    mark = hotplug_log.size();
    lane_send_item(1, big, 1);
    lane_send_item(1, follower);
    follower_out = last_sent.out;
    while (!follower.done) @(posedge clk);

    // The router sees an unplug of port 1
    model.link_up[Down1] = 0;
    for (int h = 1; h < 128; h++) model.path_space[Down1][2*h+1][31] = 0;
    check(lane1.drop_with_start == 1 && lane1.lost.size() == 1 && lane1.lost[0] == follower,
          $sformatf("the link drop took %0d starts with it, expected the 64-byte follower",
                    lane1.drop_with_start));
    if (lane1.lost.size() == 1 && lane1.lost[0] == follower) begin
      drop_expected(follower_out, Down2);
      data_in--;
    end
    expect_hotplug(Down1, 1, mark, "link drop in a shared beat");
    repeat (300) @(posedge clk);

    // The cut packet is counted once as Framing, and ends once: poisoned at
    // either buffer, or flushed by the unplug walk
    cfg_read(SpaceCounter, Down1, 0, 8, values);
    check(values.size() == 8 && values[CntFraming] == 1, $sformatf(
          "Framing at adapter 3 is %0d after the cut, expected 1", values.size() ? values[CntFraming] : 0));
    begin
      dws_t egress;
      cfg_read(SpaceCounter, Down2, 0, 8, egress);
      if (values.size() == 8 && egress.size() == 8)
        check(values[CntPoisoned] + egress[CntPoisoned] + values[CntNoPath] == 1, $sformatf(
              "cut packet ends as %0d Poisoned at adapter 3, %0d at adapter 5 and %0d NoPath, expected one in all",
              values[CntPoisoned], egress[CntPoisoned], values[CntNoPath]));
    end

    // Plugged again, the same paths carry traffic
    mark = hotplug_log.size();
    port_up(1);
    expect_hotplug(Down1, 0, mark, "plug after the link drop");
    for (int k = 0; k < 2; k++) path_setup(Down1, 8 + k, Down2, 16 + k, 8, 1, 0, 0, 16);
    for (int i = 0; i < 40; i++) lane_send(1, data_pkt(4'h9, 8 + i % 2, $urandom_range(256, 1)));
    drain();
    check_balance();
  endtask

  // Transmit side: port 2 drops while a beat that ends one packet and starts
  // the next waits on ready. Both packets, and all that waits behind them,
  // are discarded and counted as LinkDiscard.
  task automatic tx_drop_beat();
    dws_t values;
    bit waiting;
    int mark;
    int lost;
    for (int k = 0; k < 4; k++) path_setup(Down1, 8 + k, Down2, 16 + k, 16, 1, 0, 0, 16);
    lane1.full_rate = 1;
    for (int i = 0; i < 400; i++) lane_send(1, data_pkt(4'h9, 8 + $urandom_range(3), $urandom_range(120, 1)));

    // Ready comes and goes until a shared beat is held
    waiting = 0;
    for (int tries = 0; tries < 300 && !waiting; tries++) begin
      lane2.ready_percent = 100;
      repeat ($urandom_range(6, 1)) @(negedge clk);
      lane2.ready_percent = 0;
      repeat (2) @(negedge clk);
      waiting = p2_tx_valid && !p2_tx_ready && p2_tx_sop &&
          ends_open(p2_tx_sop, p2_tx_eop, p2_tx_sop_dw, p2_tx_eop_dw);
    end
    check(waiting, "no beat with an end and a start could be held waiting on port 2");
    allow_loss_all();
    mark = hotplug_log.size();
    lane2.link_down_now(lane2.cycle);
    model.link_up[Down2] = 0;
    for (int h = 1; h < 128; h++) model.path_space[Down2][2*h+1][31] = 0;
    expect_hotplug(Down2, 1, mark, "link drop at a shared transmit beat");

    // Port 1 sends the rest of its queue into the discarding egress
    while (!lanes_idle()) @(posedge clk);
    repeat (400) @(posedge clk);

    // Everything that did not arrive is counted at the port that dropped
    cfg_read(SpaceCounter, Down2, 0, 8, values);
    lost = missing_allowed + waiting_allowed();
    $display("tx_drop_beat: %0d packets lost at the link drop, LinkDiscard %0d, %0d cut at the partner",
             lost, values.size() ? values[CntLinkDiscard] : 0, lane2.partial_count);
    check(values.size() == 8 && values[CntLinkDiscard] == lost, $sformatf(
          "LinkDiscard at adapter 5 is %0d, %0d packets were lost",
          values.size() ? values[CntLinkDiscard] : 0, lost));
    check(lane2.partial_count == 1, $sformatf("%0d packets cut at the partner, expected 1",
                                              lane2.partial_count));

    mark = hotplug_log.size();
    lane2.ready_percent = 100;
    port_up(2);
    expect_hotplug(Down2, 0, mark, "plug after the link drop");
    for (int i = 0; i < 60; i++) lane_send(1, data_pkt(4'h9, 8 + $urandom_range(3), $urandom_range(256, 1)));
    drain();
    check_balance();
  endtask

  task automatic test_link_drop_beat();
    string side;
    if (!$value$plusargs("side=%s", side)) side = "rx";
    start_all();
    if (side == "tx") tx_drop_beat();
    else rx_drop_beat();
  endtask

  //--------------------------------------------------------------------------
  // Repeated receive overruns on one path

  // A 40-byte payload is 11 DWs and two internal beats. Started in DW 0, it
  // ends in DW 2 of the next beat, where a packet that ignores the rule
  // starts inside its window. HopID 8 has four cells, so a credit lost per
  // overrun would stop it after four.
  task automatic test_overrun_repeat();
    dws_t values;
    int count;
    if (!$value$plusargs("overruns=%d", count)) count = 40;
    start_all();
    path_setup(Down1, 8, Down2, 16, 4, 1, 0, 0, 32);
    path_setup(Down1, 9, Down2, 17, 8, 1, 0, 0, 32);
    spacing_track[1] = 1;
    lane1.full_rate = 1;
    lane1.gap_percent = 0;
    for (int i = 0; i < count; i++) begin
      lane_item first;
      lane_item second;
      first = new(data_pkt(4'h9, 8 + i % 2, 40));
      first.start_dw = 0;
      second = new(data_pkt(4'h9, 8, 40));
      second.overrun = 1;
      second.gap = 0;
      lane_send_item(1, first);
      lane_send_item(1, second);

      // Credits home between pairs, so that no start waits for one and
      // slips out of the window
      while (!lane1.idle()) @(posedge clk);
      repeat (40) @(posedge clk);

      // A control packet up to the CM overruns too and returns no credit.
      // It is five DWs long, so the packet ahead is 44 bytes and ends in DW 3,
      // which keeps the control packet from ending in a beat with an end.
      if (i % 10 == 9) begin
        ref_pkt control;
        lane_item up;
        dws_t none;
        first = new(data_pkt(4'h9, 9, 44));
        first.start_dw = 0;
        lane_send_item(1, first);
        control = ctl_pkt(PdfNotif, make_ctl(56'h0203, $urandom, none));
        control.serial = serial++;
        up = new(control);
        up.overrun = 1;
        up.gap = 0;
        lane_send_item(1, up);
        wait_delivered();
      end
    end
    drain();
    $display("overrun_repeat: %0d overruns at the router's pins, %0d by the partner's count",
             overruns_seen[1], lane1.overrun_count);
    check(overruns_seen[1] == count + count / 10 && lane1.overrun_count == overruns_seen[1],
          $sformatf("%0d overruns at the pins and %0d by the partner, %0d sent", overruns_seen[1],
                    lane1.overrun_count, count + count / 10));
    check_counters(Down1, 0, 4);
    check_counters(Down1, CntRxOverrun, CntRxOverrun);

    // Every credit is home, and the path carries traffic at its allocation
    repeat (200) @(posedge clk);
    check(lane1.tx_credit.credit[8] == 4 && lane1.tx_credit.credit[9] == 8, $sformatf(
          "partner holds credits %0d and %0d of HopIDs 8 and 9 after the overruns, expected 4 and 8",
          lane1.tx_credit.credit[8], lane1.tx_credit.credit[9]));
    for (int i = 0; i < 60; i++) lane_send(1, data_pkt(4'h9, 8, $urandom_range(256, 1)));
    drain();
    cfg_read(SpaceCounter, Down1, 0, 8, values);
    check(values.size() == 8 && values[CntOverflow] == 0, "overflow drops on a path kept within its credits");
    check_balance();
  endtask

  //--------------------------------------------------------------------------
  // Early and late ends on one path, then the credits of the next hop

  // Every packet that ends off its Length is poisoned and refunded at the
  // egress. With the partner of port 2 holding every cell it gets, the
  // router must then send exactly the partner's allocation and no more.
  task automatic test_end_stream();
    dws_t values;
    dws_t egress;
    int bad;
    int arrived;
    int alloc;
    alloc = 4;
    start_all();
    path_setup(Down1, 8, Down2, 16, 8, 1, 0, 0, alloc);
    lane1.full_rate = 1;
    bad = 0;
    for (int i = 0; i < 120; i++) begin
      int delta;
      delta = 0;
      if ($urandom_range(1)) begin
        delta = $urandom_range(1) ? -$urandom_range(3, 1) : $urandom_range(3, 1);
        bad++;
      end
      lane_send(1, data_pkt(4'h9, 8, $urandom_range(256, 64)), 0, delta);
    end
    drain();
    cfg_read(SpaceCounter, Down1, 0, 8, values);
    cfg_read(SpaceCounter, Down2, 0, 8, egress);
    if (values.size() == 8 && egress.size() == 8)
      check(values[CntPoisoned] + egress[CntPoisoned] == bad, $sformatf(
            "%0d packets ended off their Length, counted Poisoned %0d at adapter 3 and %0d at adapter 5",
            bad, values[CntPoisoned], egress[CntPoisoned]));
    check(lane2.poisoned_count + (values.size() == 8 ? values[CntPoisoned] : 0) == bad, $sformatf(
          "%0d sent poisoned and %0d discarded at the ingress buffer, %0d ended off their Length",
          lane2.poisoned_count, values.size() == 8 ? values[CntPoisoned] : 0, bad));
    check_counters(Down1, 0, 4);

    // The partner of port 2 keeps every cell; twice its allocation is sent
    repeat (100) @(posedge clk);
    lane2.free_delay_min = 1000000;
    lane2.free_delay_max = 1000000;
    arrived = lane2.received_count;
    for (int i = 0; i < 2 * alloc; i++) lane_send(1, data_pkt(4'h9, 8, 64));
    repeat (1500) @(posedge clk);
    check(lane2.received_count - arrived == alloc && lane2.rx_occ[16] == alloc, $sformatf(
          "with the partner holding its cells, %0d packets arrived on an allocation of %0d",
          lane2.received_count - arrived, alloc));

    // Cells back: the rest follows
    lane2.free_delay_min = 4;
    lane2.free_delay_max = 12;
    foreach (lane2.free_at[i]) lane2.free_at[i] = cycle;
    for (int i = 0; i < 20; i++) lane_send(1, data_pkt(4'h9, 8, $urandom_range(256, 1)));
    drain();
    check_balance();
  endtask
