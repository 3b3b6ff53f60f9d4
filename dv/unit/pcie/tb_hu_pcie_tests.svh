// Tests of tb_hu_pcie

// Lengths of every DW count, every byte count up to 600, and odd counts
// around each segment boundary
function automatic void tlp_lengths(ref int lengths[$]);
  for (int n = 4; n <= MaxTlpBytes; n += 4) lengths.push_back(n);
  for (int n = 1; n < 600; n++) if (n % 4 != 0) lengths.push_back(n);
  for (int k = 3; k <= 16; k++) begin
    for (int d = -3; d <= 3; d++) begin
      if ((SegBytes * k + d) % 4 != 0 && SegBytes * k + d <= MaxTlpBytes)
        lengths.push_back(SegBytes * k + d);
    end
  end
  lengths.shuffle();
endfunction

// Cut-through: with the port at full rate and the store always ready, the
// 3h of a largest TLP is taken before the TLP's last beat
task automatic cut_through_tx();
  int saved_gap;
  int saved_ready;
  int started;
  saved_gap = gap_pct;
  saved_ready = enq_ready_pct;
  gap_pct = 0;
  enq_ready_pct = 100;
  wait_idle("before the cut-through check");
  started = cycle;
  port_send(tlp(MaxTlpBytes));
  check(last_3h_cycle > started && last_3h_cycle + 1 < cycle, $sformatf(
        "3h taken in cycle %0d, TLP sent from cycle %0d to %0d", last_3h_cycle, started, cycle));
  gap_pct = saved_gap;
  enq_ready_pct = saved_ready;
  wait_idle("cut-through check");
endtask

// and on the way out, the TLP starts at the port before its last 4h is sent
task automatic cut_through_rx();
  tun_pkt_t segs[$];
  int started;
  wait_idle("before the cut-through check");
  far.packet(tlp(MaxTlpBytes), segs);
  started = cycle;
  foreach (segs[i]) begin
    if (i == segs.size() - 1) begin
      check(out_sop_cycle > started, $sformatf(
            "TLP not started at the port before its last segment (cycle %0d)", cycle));
    end
    xbar_send(segs[i]);
  end
  wait_idle("cut-through check");
endtask

task automatic test_lengths_tx();
  int lengths[$];
  cut_through_tx();
  tlp_lengths(lengths);
  foreach (lengths[i]) begin
    port_send(tlp(lengths[i]));
    if (i % 16 == 0) port_send(dllp($urandom_range(MaxDllpBytes, 1)));
  end
  for (int n = 1; n <= MaxDllpBytes; n++) port_send(dllp(n));
  wait_idle("lengths_tx");
endtask

task automatic test_lengths_rx();
  int lengths[$];
  cut_through_rx();
  tlp_lengths(lengths);
  foreach (lengths[i]) begin
    rx_send(tlp(lengths[i]));
    if (i % 16 == 0) rx_send(dllp($urandom_range(MaxDllpBytes, 1)));
  end
  for (int n = 1; n <= MaxDllpBytes; n++) rx_send(dllp(n));
  wait_idle("lengths_rx");
endtask

// A nullified TLP whose end falls in each segment, at a random place and at
// the segment's last byte. One that ends in segment 0 is dropped whole.
task automatic test_nullify_tx();
  for (int k = 0; k <= 16; k++) begin
    for (int pick = 0; pick < 3; pick++) begin
      port_pkt_t p;
      int n;
      unique case (pick)
        0: n = SegBytes * k + $urandom_range(SegBytes, 1);
        1: n = SegBytes * k + SegBytes;
        default: n = SegBytes * k + 1;
      endcase
      if (n > MaxTlpBytes) n = MaxTlpBytes;
      p = tlp(n);
      p.nullify = 1'b1;
      port_send(p);
      port_send(tlp($urandom_range(600, 1)));
    end
  end
  wait_idle("nullify_tx");
endtask

// A 7h in place of each segment after the first of a largest TLP
task automatic test_nullify_rx();
  for (int k = 1; k <= 16; k++) begin
    tun_pkt_t segs[$];
    bit [3:0] tag;
    far.packet(tlp(MaxTlpBytes), segs);
    tag = first_dw(segs[0].data) >> 24;
    for (int i = 0; i < k; i++) xbar_send(segs[i]);
    xbar_send(tun(PdfEdb, seg_dw(tag, k)));
    rx_send(tlp($urandom_range(600, 1)));
  end
  wait_idle("nullify_rx");
endtask

// Framing faults from the port, each followed by a good packet
task automatic test_bad_tx();
  port_pkt_t p;
  int framing;
  int bad;
  framing = tx.count[CntFraming];
  bad = 0;

  // lengths the tunnel cannot carry
  p = tlp(8);
  p.len = 0;
  port_send(p);
  bad++;
  p = tlp(MaxTlpBytes + 4);
  port_send(p);
  bad++;
  p = tlp(MaxTlpBytes + 1);
  port_send(p);
  bad++;
  p = dllp(MaxDllpBytes + 1);
  port_send(p);
  bad++;
  port_send(tlp(100));

  // a TLP that ends early, its end in each segment
  for (int k = 0; k <= 16; k++) begin
    p = tlp(MaxTlpBytes);
    p.data = random_bytes(SegBytes * k + $urandom_range(SegBytes - 1, 1));
    port_send(p);
    bad++;
    port_send(dllp(8));
  end

  // a TLP that runs past its length, its length ending in each segment
  for (int k = 0; k <= 15; k++) begin
    p = tlp(SegBytes * k + $urandom_range(SegBytes, 1));
    p.data = random_bytes(p.len + $urandom_range(70, 1));
    port_send(p);
    bad++;
    port_send(tlp(64));
  end

  // and one that runs past a length that ends a beat
  p = tlp(512);
  p.data = random_bytes(544);
  port_send(p);
  bad++;

  // a new start before the end: the TLP ends at its last byte taken
  p = tlp(1000);
  begin
    port_pkt_t taken;
    taken = p;
    taken.data = p.data[0:319];
    tx.packet(taken, data_q);
    expected_items += 2;
    port_drive(p, 0, 9);
  end
  bad++;
  port_send(tlp(100));

  // beats outside a packet, one count each
  for (int i = 0; i < 3; i++) begin
    pcie.in_valid = 1'b1;
    pcie.in_sop = 1'b0;
    pcie.in_eop = (i == 2);
    pcie.in_data = {8{$urandom}};
    @(negedge clk);
    while (!port_took) @(negedge clk);
    tx.count[CntFraming]++;
    bad++;
  end
  port_idle();
  port_send(tlp(100));

  // DLLPs that end early or run past
  p = dllp(8);
  p.data = random_bytes(4);
  port_send(p);
  bad++;
  p = dllp(8);
  p.data = random_bytes(40);
  port_send(p);
  bad++;
  port_send(dllp(8));
  wait_idle("bad_tx");
  check(tx.count[CntFraming] == framing + bad, "bad_tx: the model counted a different number");
endtask

// Each receive error, followed by a good packet that must come through
task automatic test_errors_rx();
  tun_pkt_t segs[$];
  tun_pkt_t t;
  bit [3:0] tag;
  int framing;

  // 4h and 7h with no TLP open
  segs.delete();
  far.packet(tlp(700), segs);
  xbar_send(segs[1]);
  xbar_send(segs[2]);
  xbar_send(tun(PdfEdb, seg_dw(4'h3, 1)));
  rx_send(tlp(40));
  wait_idle("4h and 7h with no TLP open");

  // 4h and 7h of the wrong tag or index: the open TLP ends with nullify
  for (int pick = 0; pick < 4; pick++) begin
    segs.delete();
    far.packet(tlp(900), segs);
    tag = first_dw(segs[0].data) >> 24;
    xbar_send(segs[0]);
    unique case (pick)
      0: begin
        t = segs[1];
        t.data[0] = t.data[0] ^ 8'h01;  // tag + 1 in bits 27:24
        xbar_send(t);
      end
      1: xbar_send(segs[2]);
      2: xbar_send(tun(PdfEdb, seg_dw(tag + 4'h1, 1)));
      default: xbar_send(tun(PdfEdb, seg_dw(tag, 2)));
    endcase
    rx_send(dllp(8));
    rx_send(tlp(300));
    wait_idle($sformatf("segment that does not follow, case %0d", pick));
  end

  // 3h while a TLP is open: the new one opens and completes
  segs.delete();
  far.packet(tlp(1000), segs);
  xbar_send(segs[0]);
  xbar_send(segs[1]);
  rx_send(tlp(200));
  rx_send(tlp(600));
  wait_idle("3h while a TLP is open");

  // a 3h of a DLLP while a TLP is open
  segs.delete();
  far.packet(tlp(1000), segs);
  xbar_send(segs[0]);
  rx_send(dllp(8));
  wait_idle("DLLP while a TLP is open");

  // the last segment runs past the length
  segs.delete();
  far.packet(tlp(300), segs);
  xbar_send(segs[0]);
  t = segs[1];
  for (int i = 0; i < 60; i++) t.data.push_back(8'($urandom));
  xbar_send(t);
  rx_send(tlp(64));
  wait_idle("segment past the length");

  // poisoned segment, first and in the middle
  for (int pos = 1; pos <= 2; pos++) begin
    segs.delete();
    far.packet(tlp(1000), segs);
    for (int i = 0; i < pos; i++) xbar_send(segs[i]);
    t = segs[pos];
    t.poison = 1'b1;
    xbar_send(t);
    rx_send(tlp(90));
    wait_idle($sformatf("poisoned segment %0d", pos));
  end

  // poisoned DLLP: dropped whole
  segs.delete();
  far.packet(dllp(8), segs);
  t = segs[0];
  t.poison = 1'b1;
  xbar_send(t);
  rx_send(dllp(8));
  wait_idle("poisoned DLLP");

  // short segments: a 3h and a 4h that carry fewer bytes than they should
  for (int pos = 0; pos <= 1; pos++) begin
    segs.delete();
    far.packet(tlp(1000), segs);
    for (int i = 0; i < pos; i++) xbar_send(segs[i]);
    t = segs[pos];
    t.data = t.data[0:103];
    xbar_send(t);
    rx_send(tlp(20));
    wait_idle($sformatf("short segment %0d", pos));
  end

  // short DLLP
  segs.delete();
  far.packet(dllp(20), segs);
  t = segs[0];
  t.data = t.data[0:15];
  xbar_send(t);
  rx_send(dllp(12));
  wait_idle("short DLLP");

  // two lost segments in a row never join two TLPs: 4h(A) and 3h(B) lost
  begin
    tun_pkt_t a[$];
    tun_pkt_t b[$];
    far.packet(tlp(278), a);
    far.packet(tlp(278), b);
    xbar_send(a[0]);
    xbar_send(b[1]);
    rx_send(tlp(278));
    wait_idle("lost 4h and 3h");
  end

  // a poisoned 3h opens its TLP, which ends with nullify at once
  segs.delete();
  far.packet(tlp(600), segs);
  t = segs[0];
  t.poison = 1'b1;
  xbar_send(t);
  xbar_send(segs[1]);
  rx_send(tlp(50));
  wait_idle("poisoned 3h");

  // a poisoned 7h of the open TLP
  segs.delete();
  far.packet(tlp(600), segs);
  tag = first_dw(segs[0].data) >> 24;
  xbar_send(segs[0]);
  t = tun(PdfEdb, seg_dw(tag, 1));
  t.poison = 1'b1;
  xbar_send(t);
  rx_send(dllp(8));
  wait_idle("poisoned 7h");

  // a poisoned 3h while a TLP is open ends the open one and its own
  segs.delete();
  far.packet(tlp(700), segs);
  xbar_send(segs[0]);
  segs.delete();
  far.packet(tlp(500), segs);
  t = segs[0];
  t.poison = 1'b1;
  xbar_send(t);
  rx_send(dllp(8));
  wait_idle("poisoned 3h with a TLP open");

  // a 7h of the wrong Length is dropped, and the TLP it named goes on
  segs.delete();
  far.packet(tlp(600), segs);
  tag = first_dw(segs[0].data) >> 24;
  xbar_send(segs[0]);
  t = tun(PdfEdb, seg_dw(tag, 1));
  push_dw(t.data, 32'h0);
  xbar_send(t);
  xbar_send(segs[1]);
  xbar_send(segs[2]);
  rx_send(dllp(8));
  wait_idle("7h of the wrong Length");

  // poisoned and wrong Length link control is not acted on
  t = ord_set({$urandom, $urandom, $urandom, $urandom});
  t.poison = 1'b1;
  xbar_send(t);
  t = far.ei(!rx.ei);
  t.poison = 1'b1;
  xbar_send(t);
  t = ord_set({$urandom, $urandom, $urandom, $urandom});
  t.data = t.data[0:11];
  xbar_send(t);
  t = far.ei(!rx.ei);
  push_dw(t.data, 32'h0);
  xbar_send(t);
  rx_send(dllp(8));
  wait_idle("link control poisoned or of the wrong Length");

  // PDFs outside the table
  xbar_send(tun(4'h0, 32'h0));
  xbar_send(tun(4'h8, 32'h1234_5678));
  xbar_send(tun(4'hF, 32'h0));
  rx_send(dllp(8));
  wait_idle("PDF outside the table");

  // Pre-Header Lengths out of range, the first with a TLP open
  segs.delete();
  far.packet(tlp(900), segs);
  xbar_send(segs[0]);
  xbar_send(segment(PdfTlp, pre_header(KindTlp, 4'h2, 0), random_bytes(40), 0, 40));
  xbar_send(segment(PdfTlp, pre_header(KindTlp, 4'h2, MaxTlpBytes + 1), random_bytes(252), 0,
                    252));
  xbar_send(segment(PdfTlp, pre_header(KindDllp, 4'h0, MaxDllpBytes + 48), random_bytes(100), 0,
                    100));
  rx_send(tlp(77));
  wait_idle("Pre-Header Length out of range");

  // PERST packets at a Downstream adapter are dropped as Framing
  if (!Upstream) begin
    framing = rx.count[CntFraming];
    xbar_send(far.perst(1'b1));
    xbar_send(far.perst(1'b0));
    rx_send(tlp(30));
    wait_idle("PERST at a Downstream adapter");
    check(rx.count[CntFraming] == framing + 2, "PERST packets not counted by the model");
  end
  check(rx.count[CntFraming] >= 24 && rx.count[CntPoisoned] >= 8,
        "errors_rx: the model counted fewer errors than the test made");
endtask

// The next packet right behind a nullified TLP, in each direction
task automatic test_dllp_after_nullify();
  port_pkt_t p;
  tun_pkt_t segs[$];
  bit [3:0] tag;
  for (int round = 0; round < 8; round++) begin
    // transmit: a 7h, then a TLP dropped whole, each with a DLLP behind it
    p = tlp(SegBytes * (1 + round) + 13);
    p.nullify = 1'b1;
    port_send(p);
    port_send(dllp(8));
    p = tlp(32 * (1 + round) - round);
    p.nullify = 1'b1;
    port_send(p);
    port_send(dllp(8));
    port_send(tlp(100));

    // receive: an EDB and a nullify for a bad index, each with a DLLP behind
    segs.delete();
    far.packet(tlp(SegBytes * (2 + round) + 5), segs);
    tag = first_dw(segs[0].data) >> 24;
    for (int i = 0; i <= round; i++) xbar_send(segs[i]);
    xbar_send(tun(PdfEdb, seg_dw(tag, round + 1)));
    rx_send(dllp(8));
    segs.delete();
    far.packet(tlp(700), segs);
    xbar_send(segs[0]);
    xbar_send(segs[2]);
    rx_send(dllp(8));
    rx_send(tlp(64));
  end
  wait_idle("dllp_after_nullify");
endtask

// PE cleared, then the path removed, in the middle of a TLP in each
// direction, and the output adapter's link lost in the middle of a receive
// TLP. Transmit: the 3h that left stays out, and the rest is taken
// and dropped without a count, since the TLP began while active. Receive: the open TLP ends with nullify, and its
// later segments find no TLP open.
task automatic test_cut();
  for (int cause = 0; cause < 2; cause++) begin
    port_pkt_t p;
    tun_pkt_t segs[$];
    int queued;

    // transmit
    p = tlp(1000);
    queued = data_q.size();
    tx.packet(p, data_q);
    while (data_q.size() > queued + 1) void'(data_q.pop_back());
    expected_items++;
    port_drive(p, 0, 8);
    wait_idle($sformatf("transmit cut %0d, first segment", cause), 0);
    if (cause == 0) set_pe(1'b0);
    else set_entry_valid(1'b0);
    port_drive(p, 9);
    os_send({$urandom, $urandom, $urandom, $urandom});
    ei_in_set(1'b1);
    ei_in_set(1'b0);
    wait_idle($sformatf("transmit cut %0d, rest dropped", cause));
    if (cause == 0) set_pe(1'b1);
    else set_entry_valid(1'b1);
    if (Upstream && cause == 0) xbar_send(far.perst(1'b0));
    port_send(tlp(400));
    port_send(dllp(8));
    wait_idle($sformatf("transmit cut %0d, after", cause));

    // receive
    far.packet(tlp(1000), segs);
    xbar_send(segs[0]);
    xbar_send(segs[1]);
    wait_idle($sformatf("receive cut %0d, two segments", cause));
    if (cause == 0) begin
      set_pe(1'b0);
      xbar_send(segs[2]);
    end else begin
      set_entry_valid(1'b0);
    end
    wait_idle($sformatf("receive cut %0d, ended", cause));
    if (cause == 0) set_pe(1'b1);
    else set_entry_valid(1'b1);
    if (Upstream && cause == 0) xbar_send(far.perst(1'b0));
    for (int i = (cause == 0) ? 3 : 2; i < segs.size(); i++) xbar_send(segs[i]);
    rx_send(tlp(333));
    rx_send(dllp(8));
    wait_idle($sformatf("receive cut %0d, after", cause));
  end

  // receive only, as the transmit side does not look at the output link
  begin
    tun_pkt_t segs[$];
    far.packet(tlp(900), segs);
    xbar_send(segs[0]);
    wait_idle("output link lost, one segment");
    set_out_link(1'b0);
    wait_idle("output link lost, ended");
    set_out_link(1'b1);
    xbar_send(segs[1]);
    xbar_send(segs[2]);
    rx_send(tlp(123));
    wait_idle("output link lost, after");
  end
endtask

// Link down, and at an Upstream adapter PERST# asserted: data is dropped
// and counted, link control is still acted on in order. Either one ends an
// open TLP.
task automatic test_link_down();
  int discard;
  for (int cause = 0; cause < (Upstream ? 2 : 1); cause++) begin
    tun_pkt_t segs[$];
    far.packet(tlp(800), segs);
    xbar_send(segs[0]);
    xbar_send(segs[1]);
    wait_idle($sformatf("link_down cause %0d, TLP open", cause));
    discard = rx.count[CntLinkDiscard];
    if (cause == 0) set_link_up(1'b0);
    else xbar_send(far.perst(1'b1));
    xbar_send(segs[2]);
    for (int i = 0; i < 6; i++) begin
      rx_send(tlp($urandom_range(900, 1)));
      rx_send(dllp(8));
      xbar_send(ord_set({$urandom, $urandom, $urandom, $urandom}));
      xbar_send(far.ei(i % 2 == 0));
    end
    xbar_send(far.perst(1'b1));
    xbar_send(far.perst(1'b0));
    if (cause == 0) xbar_send(far.perst(1'b1));
    wait_idle($sformatf("link_down cause %0d", cause));
    check(rx.count[CntLinkDiscard] >= discard + 14, "link_down: the model dropped too little");
    if (cause == 0) set_link_up(1'b1);
    if (Upstream) xbar_send(far.perst(1'b0));
    xbar_send(segs[3]);
    for (int i = 0; i < 4; i++) begin
      rx_send(tlp($urandom_range(900, 1)));
      rx_send(dllp(8));
    end
    wait_idle($sformatf("link_down cause %0d, after", cause));
  end
endtask

// PERST in both roles
task automatic test_perst();
  int nopath;
  if (!Upstream) begin
    perst_exact = 1'b1;
    repeat (5 * PerstPeriod) @(negedge clk);
    pcie.perst_n_in = 1'b0;
    repeat (3 * PerstPeriod) @(negedge clk);
    ctl.rst = 1'b1;
    repeat (PerstPeriod / 2) @(negedge clk);
    pcie.perst_n_in = 1'b1;
    repeat (2 * PerstPeriod) @(negedge clk);
    ctl.rst = 1'b0;
    repeat (2 * PerstPeriod + 100) @(negedge clk);
    for (int i = 0; i < 6; i++) begin
      pcie.perst_n_in = !pcie.perst_n_in;
      repeat (40 + 100 * i) @(negedge clk);
    end
    pcie.perst_n_in = 1'b1;
    repeat (PerstPeriod) @(negedge clk);
    // Sleep changes nothing here
    set_sleep(1'b1);
    repeat (3 * PerstPeriod) @(negedge clk);
    set_sleep(1'b0);
    // nothing while not active, and the state again once active
    set_pe(1'b0);
    repeat (3 * PerstPeriod) @(negedge clk);
    set_pe(1'b1);
    repeat (2 * PerstPeriod) @(negedge clk);
    set_entry_valid(1'b0);
    pcie.perst_n_in = 1'b0;
    repeat (3 * PerstPeriod) @(negedge clk);
    set_entry_valid(1'b1);
    repeat (2 * PerstPeriod) @(negedge clk);
    pcie.perst_n_in = 1'b1;
    repeat (2 * PerstPeriod) @(negedge clk);
    // repeats under traffic
    perst_exact = 1'b0;
    for (int i = 0; i < 60; i++) begin
      port_send(tlp($urandom_range(4128, 1)));
      if (i % 20 == 0) ctl.rst = !ctl.rst;
    end
    ctl.rst = 1'b0;
    wait_idle("perst");
    check(perst_changes >= 14, $sformatf("perst: %0d changes sent", perst_changes));
    check(perst_repeats >= 20, $sformatf("perst: %0d repeats", perst_repeats));
  end else begin
    // a 5h asserts and a 6h releases, the input is ignored
    for (int i = 0; i < 4; i++) begin
      xbar_send(far.perst(1'b1));
      pcie.perst_n_in = $urandom_range(1);
      repeat (50) @(negedge clk);
      xbar_send(far.perst(1'b1));
      xbar_send(far.perst(1'b0));
      repeat (50) @(negedge clk);
      xbar_send(far.perst(1'b0));
    end
    // PE clear asserts, and a 6h while PE is clear changes nothing
    wait_idle("perst 5h and 6h");
    set_pe(1'b0);
    nopath = rx.count[CntNoPath];
    xbar_send(far.perst(1'b0));
    wait_idle("perst PE clear");
    check(rx.count[CntNoPath] == nopath + 1, "perst: 6h with PE clear not dropped by the model");
    set_pe(1'b1);
    repeat (100) @(negedge clk);
    xbar_send(far.perst(1'b0));
    // Sleep asserts, a 6h in Sleep does nothing, and one after it releases
    wait_idle("perst before sleep");
    set_sleep(1'b1);
    repeat (10) @(negedge clk);
    xbar_send(far.perst(1'b0));
    wait_idle("perst in sleep");
    set_sleep(1'b0);
    repeat (10) @(negedge clk);
    xbar_send(far.perst(1'b0));
    // RST reads PERST# and cannot be written
    ctl.rst = 1'b1;
    repeat (20) @(negedge clk);
    ctl.rst = 1'b0;
    wait_idle("perst");
    pcie.perst_n_in = 1'b1;
  end
endtask

// Ordered sets and electrical idle both ways, beside TLP traffic
task automatic test_os_ei();
  fork
    for (int i = 0; i < 200; i++) begin
      unique case ($urandom_range(3))
        0: os_send({$urandom, $urandom, $urandom, $urandom});
        1: ei_in_set(!pcie.ei_in);
        2: port_send(tlp($urandom_range(700, 1)));
        default: begin
          pcie.ltssm = 5'($urandom);
          repeat (SettleCycles + 2) @(negedge clk);
        end
      endcase
    end
    for (int i = 0; i < 200; i++) begin
      unique case ($urandom_range(2))
        0: xbar_send(ord_set({$urandom, $urandom, $urandom, $urandom}));
        1: xbar_send(far.ei($urandom_range(1)));
        default: rx_send(tlp($urandom_range(700, 1)));
      endcase
    end
  join
  wait_idle("os_ei");
endtask

// Random mix both ways at once, with the store and the crossbar holding back
task automatic test_random();
  int count;
  count = 600;
  void'($value$plusargs("count=%d", count));
  fork
    for (int i = 0; i < count; i++) begin
      port_pkt_t p;
      int pick;
      pick = $urandom_range(99);
      if (pick < 10) p = dllp($urandom_range(MaxDllpBytes, 1));
      else if (pick < 20) p = tlp($urandom_range(MaxTlpBytes, 1));
      else p = tlp($urandom_range(400, 1));
      if (p.kind == KindTlp && $urandom_range(19) == 0) p.nullify = 1'b1;
      port_send(p);
      if ($urandom_range(15) == 0) os_send({$urandom, $urandom, $urandom, $urandom});
      if ($urandom_range(31) == 0) ei_in_set(!pcie.ei_in);
    end
    begin
      int gap;
      // A 278-byte TLP takes ten cycles for its nine beats on the way to the
      // port, so a run of them at full rate fills the output buffer and
      // holds the crossbar whatever the random streams do
      gap = xbar_gap_pct;
      xbar_gap_pct = 0;
      for (int i = 0; i < 40; i++) rx_send(tlp(278));
      xbar_gap_pct = gap;

      for (int i = 0; i < count; i++) begin
        port_pkt_t p;
        int pick;
        pick = $urandom_range(99);
        if (pick < 10) p = dllp($urandom_range(MaxDllpBytes, 1));
        else if (pick < 20) p = tlp($urandom_range(MaxTlpBytes, 1));
        else p = tlp($urandom_range(400, 1));
        if (p.kind == KindTlp && $urandom_range(19) == 0) p.nullify = 1'b1;
        rx_send(p);
        if ($urandom_range(15) == 0) xbar_send(ord_set({$urandom, $urandom, $urandom, $urandom}));
        if ($urandom_range(31) == 0) xbar_send(far.ei($urandom_range(1)));
      end
    end
  join

  // Two-beat TLPs back to back fill the output buffer whatever its size,
  // since the port spends a cycle after every packet longer than a beat
  repeat (4 * RoomBeats) rx_send(tlp($urandom_range(2 * BeatBytes - 4, BeatBytes + 1)));
  wait_idle("random");
  $display("random: the crossbar waited %0d cycles for room, least room left %0d of %0d beats",
           room_waits, room_low, RoomBeats);
  check(store_full_seen, "random: the store never held the port back");
  check(room_empty_seen, "random: the crossbar never ran out of room");
endtask

// 278-byte TLPs and an 8-byte DLLP per four, both ways at full rate, with
// data link layer bytes per cycle measured over 20,000 cycles
task automatic test_throughput();
  bit running;
  int tx_start;
  int rx_start;
  real tx_rate;
  real rx_rate;
  enq_ready_pct = 100;
  gap_pct = 0;
  xbar_gap_pct = 0;
  running = 1'b1;
  fork
    while (running) begin
      for (int i = 0; i < 4; i++) port_send(tlp(278));
      port_send(dllp(8));
    end
    while (running) begin
      for (int i = 0; i < 4; i++) rx_send(tlp(278));
      rx_send(dllp(8));
    end
    begin
      repeat (2000) @(negedge clk);
      tx_start = enq_bytes;
      rx_start = out_bytes;
      repeat (ThroughputWindow) @(negedge clk);
      tx_rate = real'(enq_bytes - tx_start) / ThroughputWindow;
      rx_rate = real'(out_bytes - rx_start) / ThroughputWindow;
      running = 1'b0;
    end
  join
  wait_idle("throughput");
  $display("throughput: transmit %0.2f, receive %0.2f bytes per cycle over %0d cycles (target %0.1f)",
           tx_rate, rx_rate, ThroughputWindow, ThroughputTarget);
  check(tx_rate >= ThroughputTarget, $sformatf("transmit throughput %0.2f bytes per cycle", tx_rate));
  check(rx_rate >= ThroughputTarget, $sformatf("receive throughput %0.2f bytes per cycle", rx_rate));
endtask

// Upstream loss in the middle of a receive TLP, with PE cleared by the same
// clear as the capability does
task automatic test_clear();
  tun_pkt_t segs[$];
  far.packet(tlp(2000), segs);
  xbar_send(segs[0]);
  xbar_send(segs[1]);
  xbar_send(segs[2]);
  wait_idle("clear, three segments in");
  clear = 1'b1;
  ctl.pe = 1'b0;
  rx.clear();
  tx.tag = '0;
  foreach (tx.count[i]) tx.count[i] = 0;
  foreach (rx.count[i]) rx.count[i] = 0;
  foreach (cnt_seen[i]) cnt_seen[i] = 0;
  @(negedge clk);
  clear = 1'b0;

  // settled by the fourth cycle after the loss
  repeat (3) @(negedge clk);
  check(pcie.perst_n_out === !Upstream && pcie.ei_out === 1'b1 && pcie.tunnel_up === 1'b0,
        $sformatf("clear: perst_n_out %0b ei_out %0b tunnel_up %0b four cycles later",
                  pcie.perst_n_out, pcie.ei_out, pcie.tunnel_up));
  repeat (SettleCycles) @(negedge clk);
  wait_idle("clear, ended");
  set_pe(1'b1);
  if (Upstream) xbar_send(far.perst(1'b0));
  for (int i = 3; i < segs.size(); i++) xbar_send(segs[i]);
  rx_send(tlp(500));
  port_send(tlp(500));
  port_send(dllp(8));
  wait_idle("clear, after");
endtask

// Reset in the middle of traffic both ways, then traffic again
task automatic test_reset();
  bit stop;
  stop = 1'b0;
  enq_ready_pct = 60;
  fork
    begin
      fork
        while (!stop) port_send(tlp($urandom_range(2000, 1)));
        while (!stop) rx_send(tlp($urandom_range(2000, 1)));
      join_none
      repeat (3000) @(negedge clk);
      disable fork;
    end
  join
  stop = 1'b1;
  rst = 1'b1;
  port_idle();
  port_busy = 1'b0;
  pcie.os_in_valid = 1'b0;
  egr.valid = 1'b0;
  egr.sop = 1'b0;
  egr.eop = 1'b0;
  expected_items -= data_q.size() + link_q.size() + ei_tx_q.size() + rx_pending();
  data_q.delete();
  link_q.delete();
  ei_tx_q.delete();
  tx = new();
  rx = new(Upstream);
  far = new();
  foreach (cnt_seen[i]) cnt_seen[i] = 0;
  enq_seen = 0;
  enq_sets = 0;
  repeat (3) @(negedge clk);
  ctl.pe = 1'b0;
  rst = 1'b0;
  repeat (4) @(negedge clk);
  set_link_up(1'b1);
  set_pe(1'b1);
  if (Upstream) xbar_send(far.perst(1'b0));
  enq_ready_pct = 100;
  for (int i = 0; i < 20; i++) begin
    port_send(tlp($urandom_range(2000, 1)));
    rx_send(tlp($urandom_range(2000, 1)));
  end
  wait_idle("reset, after");
endtask

// A packet from the port and one from the crossbar in the first cycle after
// reset. PE is clear, so both are taken and dropped as NoPath.
task automatic test_first();
  rst = 1'b0;
  fork
    port_send(dllp(8));
    xbar_send(far.perst(1'b0));
  join
  wait_idle("first cycle after reset");
  check(tx.count[CntNoPath] == 1 && rx.count[CntNoPath] == 1, "first: model counts wrong");
  set_link_up(1'b1);
  set_pe(1'b1);
  if (Upstream) xbar_send(far.perst(1'b0));
  port_send(tlp(77));
  rx_send(tlp(77));
  wait_idle("first, after");
endtask

// PE cleared or entry 8 made invalid while a TLP's first segment still
// waits in the adapter, with the store holding an ordered set and a DLLP.
// Nothing of that TLP leaves, and the next TLP carries the tag it would
// have used. Then the same with the 3h dropped and the adapter active again
// before the rest of the TLP arrives.
task automatic deactivate(input int cause, input bit enable);
  if (cause == 0) set_pe(enable);
  else set_entry_valid(enable);
  if (enable && Upstream && cause == 0) xbar_send(far.perst(1'b0));
endtask

task automatic test_tag_hold();
  for (int cause = 0; cause < 2; cause++) begin
    port_pkt_t p;
    int queued;

    // first segment waiting behind a full output
    port_send(tlp(300));
    wait_idle($sformatf("tag_hold %0d, before", cause));
    enq_ready_pct = 0;
    os_send({$urandom, $urandom, $urandom, $urandom});
    port_send(dllp(8));
    p = tlp(400);
    queued = data_q.size();
    port_send(p);
    repeat (20) @(negedge clk);
    tx.withdraw(data_q, queued);
    expected_items -= 2;
    deactivate(cause, 1'b0);
    enq_ready_pct = 100;
    wait_idle($sformatf("tag_hold %0d, TLP dropped in the adapter", cause));
    deactivate(cause, 1'b1);
    port_send(tlp(300));
    port_send(tlp(100));
    wait_idle($sformatf("tag_hold %0d, after", cause));

    // 3h dropped, the rest taken while active again
    enq_ready_pct = 0;
    os_send({$urandom, $urandom, $urandom, $urandom});
    port_send(dllp(8));
    p = tlp(700);
    queued = data_q.size();
    tx.packet(p, data_q);
    tx.withdraw(data_q, queued);
    port_drive(p, 0, 7);
    repeat (20) @(negedge clk);
    deactivate(cause, 1'b0);
    enq_ready_pct = 100;
    // PE clear at an Upstream adapter asserts PERST#, which ends the TLP
    wait_idle($sformatf("tag_hold %0d, 3h dropped", cause), (Upstream && cause == 0) ? 1 : 0);
    deactivate(cause, 1'b1);
    port_drive(p, 8);
    port_send(tlp(500));
    wait_idle($sformatf("tag_hold %0d, rest of the TLP", cause));
  end
endtask

// An unbroken stream of ordered sets from the port while TLPs wait for the
// store. In the middle of the run a segment is always waiting, so control
// packets and segments must leave one for one.
task automatic test_os_stream();
  bit running;
  int first;
  int last;
  int control;
  int segments;
  int repeats;
  running = 1'b1;
  gap_pct = 0;
  fork
    while (running) os_send({$urandom, $urandom, $urandom, $urandom});
    begin
      for (int i = 0; i < 60; i++) begin
        if (i == 10) first = enq_order.size();
        if (i == 50) last = enq_order.size();
        port_send(tlp(278));
      end
      running = 1'b0;
    end
  join
  wait_idle("os_stream");
  control  = 0;
  segments = 0;
  repeats  = 0;
  for (int i = first; i < last; i++) begin
    if (enq_order[i]) control++;
    else segments++;
    if (i > first && enq_order[i] == enq_order[i-1]) repeats++;
  end
  $display("os_stream: %0d control packets and %0d segments in the window, %0d pairs of one kind",
           control, segments, repeats);
  check(segments >= 60, $sformatf("os_stream: only %0d segments in the window", segments));
  check(repeats == 0 && control - segments <= 1 && segments - control <= 1, $sformatf(
        "os_stream: %0d control packets, %0d segments, %0d pairs of one kind in a row",
        control,
        segments,
        repeats
        ));
endtask

// A TLP of 253 to 256 bytes, or one that ends early in that range, whose end
// is flagged in the beat that also holds byte 251. Nothing of it may leave,
// and the next TLP keeps the tag. Expected values are written here from the
// rules for TLPs that end badly, not taken from the model.
task automatic test_nullify_seg0_beat();
  for (int n = 253; n <= 256; n++) begin
    for (int how = 0; how < 2; how++) begin
      port_pkt_t p;
      p = tlp(n);
      if (how == 0) begin
        p.nullify = 1'b1;
      end else begin
        p.len = 600;
        tx.count[CntFraming]++;
      end
      port_drive(p);
      port_send(tlp(100));
      wait_idle($sformatf("nullify_seg0_beat %0d bytes, %s", n, (how == 0) ? "nullified" :
                          "early end"));
    end
  end
endtask

// A DLLP 3h of the wrong Length while a TLP is open. The open TLP ends with
// nullify and the DLLP is dropped, with one Framing count for the packet.
task automatic test_dllp_short_open();
  tun_pkt_t segs[$];
  tun_pkt_t dllp_segs[$];
  tun_pkt_t t;
  far.packet(tlp(1000), segs);
  xbar_send(segs[0]);
  far.packet(dllp(20), dllp_segs);
  t = dllp_segs[0];
  t.data = t.data[0:15];
  xbar_send(t);
  rx_send(tlp(50));
  wait_idle("short DLLP with a TLP open");
endtask

// Upstream loss while the port is in the middle of a TLP, after which the
// port sends nothing more, as a port put into reset by PERST# does. The
// adapter holds nothing of that TLP, so it must read empty well within the
// 300 cycles that the disconnect target allows.
task automatic test_clear_port_mid();
  port_pkt_t p;
  int waited;
  p = tlp(1000);
  port_drive(p, 0, 3);
  repeat (5) @(negedge clk);
  clear = 1'b1;
  ctl.pe = 1'b0;
  rx.clear();
  tx.tag = '0;
  foreach (tx.count[i]) tx.count[i] = 0;
  foreach (rx.count[i]) rx.count[i] = 0;
  foreach (cnt_seen[i]) cnt_seen[i] = 0;
  @(negedge clk);
  clear = 1'b0;
  waited = 0;
  while (!empty && waited < 300) begin
    @(negedge clk);
    waited++;
  end
  check(empty, "empty still low 300 cycles after the loss, with the port silent");

  // the port out of reset starts a new TLP, which ends the old one
  set_pe(1'b1);
  if (Upstream) xbar_send(far.perst(1'b0));
  port_send(tlp(300));
  wait_idle("clear with the port in the middle of a TLP, after");
endtask

// Both halves count NoPath in every cycle for longer than the backlog
// holds: PE clear, one-beat DLLPs back to back from the port and one-beat
// packets back to back from the crossbar. No count may be lost, and the port
// must see its ready fall while the backlog is full.
task automatic test_count_backlog();
  int held;
  held = 0;
  set_pe(1'b0);
  fork
    for (int i = 0; i < 400; i++) port_send(dllp(8));
    for (int i = 0; i < 400; i++) xbar_send(far.ei(i[0]));
    begin
      repeat (900) begin
        @(negedge clk);
        if (pcie.in_valid && !pcie.in_ready) held++;
      end
    end
  join_any
  wait fork;
  check(held > 0, "count_backlog: the port was never held");

  // the backlog drains at one count a cycle
  repeat (300) @(negedge clk);
  wait_idle("count_backlog");
  set_pe(1'b1);
endtask

// The port stops inside a packet because its link goes down or, at an
// Upstream adapter, a 5h asserts PERST#. The stop comes after the first
// beat, after 8, 16 or 63 beats, or in the cycle of the last beat, and in
// two cases the port goes on with the rest of the packet from that cycle.
// The model gives what leaves, and the adapter must read empty with the
// port silent. PERST# from the platform at a Downstream adapter does not
// stop the port, so there the packet goes out whole. A new TLP and a DLLP
// follow once the link is back or PERST# released.
task automatic test_port_stop();
  int lengths[6] = '{1000, 1000, 1000, 1000, MaxTlpBytes, 200};
  int beats[6] = '{1, 8, 16, 31, 63, 3};
  bit rest[6] = '{1'b0, 1'b1, 1'b0, 1'b1, 1'b0, 1'b0};
  for (int cause = 0; cause < 2; cause++) begin
    for (int i = 0; i < 6; i++) begin
      port_pkt_t p;
      string name;
      bit stops;
      int queued;
      name = $sformatf("port_stop %s after %0d beats of %0d", (cause == 0) ? "link down" : "PERST#",
                       beats[i], lengths[i]);
      p = (i == 5) ? dllp(lengths[i]) : tlp(lengths[i]);
      stops = (cause == 0) || Upstream;
      queued = data_q.size();
      if (stops) tx.taken(p, beats[i] * BeatBytes, data_q);
      else tx.packet(p, data_q);
      expected_items += data_q.size() - queued;
      port_drive(p, 0, beats[i] - 1);

      if (cause == 0) begin
        pcie.link_up = 1'b0;
        rx.set_link_up(1'b0);
        follow_port_stop();
      end else if (Upstream) begin
        xbar_send(far.perst(1'b1));
        while (pcie.perst_n_out !== 1'b0) @(negedge clk);
      end else begin
        pcie.perst_n_in = 1'b0;
      end
      if (rest[i] || !stops) port_drive(p, beats[i]);
      wait_idle(name, tx.idle() ? 1 : 0);

      if (cause == 0) begin
        set_link_up(1'b1);
      end else if (Upstream) begin
        xbar_send(far.perst(1'b0));
        while (pcie.perst_n_out !== 1'b1) @(negedge clk);
      end else begin
        pcie.perst_n_in = 1'b1;
      end
      port_send(tlp($urandom_range(600, 1)));
      port_send(dllp(8));
      wait_idle($sformatf("%s, next TLP", name));
    end
  end
endtask

// Upstream loss, then link down, seven beats into a 4,000-byte TLP that the
// port goes on streaming back to back. Whenever the model expects nothing
// more and the rest is only being dropped, empty must be high within
// Drain cycles and stay high while the port streams. The cut of a link down
// leaves a dropped segment of up to MaxIntBeats beats, which the adapter
// discards at a beat per cycle.
task automatic test_clear_port_stream();
  localparam int Drain = int'(SettleCycles + MaxIntBeats);
  gap_pct = 0;
  for (int cause = 0; cause < 2; cause++) begin
    port_pkt_t p;
    string name;
    int quiet;
    int busy_cycles;
    int seen;
    name = (cause == 0) ? "clear_port_stream loss" : "clear_port_stream link down";
    p = tlp(4000);
    if (cause == 1) tx.taken(p, 7 * BeatBytes, data_q);
    quiet = 0;
    busy_cycles = 0;
    seen = 0;
    fork
      port_drive(p);
      begin
        int taken;
        taken = 0;
        while (taken < 7) begin
          @(posedge clk);
          if (pcie.in_valid && pcie.in_ready) taken++;
        end
        @(negedge clk);
        if (cause == 0) begin
          clear = 1'b1;
          ctl.pe = 1'b0;
          rx.clear();
          tx.tag = '0;
          foreach (tx.count[i]) tx.count[i] = 0;
          foreach (rx.count[i]) rx.count[i] = 0;
          foreach (cnt_seen[i]) cnt_seen[i] = 0;
          @(negedge clk);
          clear = 1'b0;
        end else begin
          pcie.link_up = 1'b0;
          rx.set_link_up(1'b0);
          follow_port_stop();
        end

        // the model holds nothing while the rest streams
        while (port_busy) begin
          @(negedge clk);
          seen++;
          if (tx.idle() && data_q.size() == 0 && link_q.size() == 0 && ei_tx_q.size() == 0
              && rx_pending() == 0 && !enq.valid && !pcie.out_valid)
            quiet++;
          else quiet = 0;
          if (quiet > Drain && !empty) busy_cycles++;
        end
      end
    join
    check(seen > 100, $sformatf("%s: the port streamed the rest for only %0d cycles", name, seen));
    check(busy_cycles == 0, $sformatf(
          "%s: empty low in %0d of %0d cycles while the port streamed a rest being dropped",
          name, busy_cycles, seen));

    if (cause == 0) begin
      set_pe(1'b1);
      if (Upstream) xbar_send(far.perst(1'b0));
    end else begin
      set_link_up(1'b1);
    end
    port_send(tlp(300));
    port_send(dllp(8));
    wait_idle($sformatf("%s, next TLP", name));
  end
endtask
