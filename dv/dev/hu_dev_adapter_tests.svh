// Device tests of the configuration, control and USB3 units under loss and load

  // Probes inside the RTL. A netlist has none of these signals, so the
  // gate-level run, which runs none of these tests, sees constants.
  logic probe_skid_full;
  logic [127:0] probe_p1_valid;
  logic probe_tx_framing;
  logic probe_rx_framing;
  logic probe_tx_nopath;
  logic probe_rx_inactive;
  logic [7:0] probe_framing_owed;
`ifndef HU_GATE_NETLIST
  assign probe_skid_full = dut.u_core.u_cfg.skid_full_q;
  assign probe_p1_valid = dut.u_core.g_port[1].u_path_tab.valid_q;
  assign probe_tx_framing = dut.u_usb3_0.tx_drop_framing;
  assign probe_rx_framing = dut.u_usb3_0.rx_drop_framing;
  assign probe_tx_nopath = dut.u_usb3_0.tx_drop_nopath;
  assign probe_rx_inactive = dut.u_usb3_0.rx_drop_inactive;
  assign probe_framing_owed = dut.u_usb3_0.u_rsm.framing_owed;
`else
  assign probe_skid_full = 1'b0;
  assign probe_p1_valid = '0;
  assign probe_tx_framing = 1'b0;
  assign probe_rx_framing = 1'b0;
  assign probe_tx_nopath = 1'b0;
  assign probe_rx_inactive = 1'b0;
  assign probe_framing_owed = '0;
`endif

  // A path DW held back by an unplug walk must not be written after upstream loss
  task automatic test_loss_skid();
    dws_t data;
    int hop;
    bit held;
    bit became_valid;
    if (!$value$plusargs("hop=%d", hop)) hop = 40;
    start_all();
    repeat (50) @(posedge clk);
    data.push_back(path_dw1(1, 2, 0, 0));
    post_request(PdfWrite, SpacePath, Down1, 2 * hop + 1, 1, data);
    port_down(1);

    // the DW must reach the unit while the walk holds the table
    held = 0;
    for (int i = 0; i < 400 && !held; i++) begin
      @(posedge clk);
      held = (probe_skid_full === 1'b1);
    end
    check(held, "the path write never waited for the unplug walk");

    allow_loss_all();
    arm_loss_watch();
    port_down(0);
    model.reset();
    became_valid = 0;
    repeat (200) begin
      @(posedge clk);
      if (probe_p1_valid[hop] !== 1'b0) became_valid = 1;
    end
    check(!became_valid, $sformatf("HopID %0d of adapter 3 became valid after upstream loss", hop));
    posted.delete();
    loss_watch = 0;
  endtask

  // Framing from both directions of the USB3 adapter at once. The link sends
  // items of an undefined kind while port 0 sends a 41-segment partial packet
  // cut off by a new Start, then stray Ends.
  int u3_framing_both = 0;
  int u3_nopath_both = 0;
  always @(posedge clk) begin
    if (!rst && probe_tx_framing && probe_rx_framing) u3_framing_both++;
    if (!rst && probe_tx_nopath && probe_rx_inactive) u3_nopath_both++;
  end

  task automatic test_u3_framing_both();
    dws_t counts_before;
    dws_t counts_after;
    int bad;
    int middles;
    int ends;
    int expected;
    ref_pkt start;
    if (!$value$plusargs("bad=%d", bad)) bad = 300;
    if (!$value$plusargs("mids=%d", middles)) middles = 40;
    if (!$value$plusargs("ends=%d", ends)) ends = 20;
    start_all();
    usb3_path();
    repeat (50) @(posedge clk);
    cfg_read(SpaceCounter, Usb, 0, 8, counts_before);

    for (int i = 0; i < bad; i++) usb.send(usb3_item(4'h9, 8));
    for (int j = 0; j <= middles; j++) lane_send(0, data_pkt((j == 0) ? 4'h4 : 4'h5, 12, 16));
    // The first End completes this Start as a 260-byte data packet, so its
    // DPH gives a Data Length of 240
    start = data_pkt(4'h4, 12, 256);
    start.data[6] = 8'd240;
    start.data[7] = 8'd0;
    lane_send(0, start);
    for (int i = 0; i < ends; i++) lane_send(0, data_pkt(4'h6, 12, 4));
    repeat (3000) @(posedge clk);
    cfg_read(SpaceCounter, Usb, 0, 8, counts_after);

    // One per bad item, one per discarded segment, and one per End except
    // the first, which completes the packet of the second Start
    expected = bad + (middles + 1) + ((ends > 0) ? ends - 1 : 0);
    $display("u3_framing_both: Framing rose by %0d, expected %0d, %0d cycles with both directions",
             counts_after[3] - counts_before[3], expected, u3_framing_both);
    check(u3_framing_both > 0, "the two directions never counted Framing in one cycle");
    check(counts_after[3] - counts_before[3] == expected, "Framing at the USB3 adapter lost counts");
    forget_expected();
  endtask

  // NoPath from both directions while both paths exist with Path Enable and
  // Valid clear
  task automatic test_u3_nopath_both();
    dws_t counts_before;
    dws_t counts_after;
    int count;
    if (!$value$plusargs("count=%d", count)) count = 100;
    start_all();
    path_setup(1, 12, Usb, 8, 16);
    path_setup(Usb, 8, 1, 12, 8, 1, 0, 0, 32);
    repeat (50) @(posedge clk);
    cfg_read(SpaceCounter, Usb, 0, 8, counts_before);

    for (int i = 0; i < count; i++) begin
      usb.send(usb3_item(4'h3, 8));
      lane_send(0, data_pkt(4'h3, 12, 8));
    end
    repeat (3000) @(posedge clk);
    cfg_read(SpaceCounter, Usb, 0, 8, counts_after);

    $display("u3_nopath_both: NoPath rose by %0d, expected %0d, %0d cycles with both directions",
             counts_after[2] - counts_before[2], 2 * count, u3_nopath_both);
    check(u3_nopath_both > 0, "the two directions never counted NoPath in one cycle");
    check(counts_after[2] - counts_before[2] == 2 * count, "NoPath at the USB3 adapter lost counts");
    forget_expected();
  endtask

  // Framing counts still owed by the USB3 reassembly at upstream loss must
  // not reach the counters, which the loss clears
  task automatic test_u3_owed_loss();
    dws_t values;
    int owed_at_loss;
    start_all();
    usb3_path();
    repeat (50) @(posedge clk);
    for (int j = 0; j <= 40; j++) lane_send(0, data_pkt((j == 0) ? 4'h4 : 4'h5, 12, 16));
    lane_send(0, data_pkt(4'h4, 12, 256));
    while (probe_framing_owed < 8'd25) @(posedge clk);
    owed_at_loss = probe_framing_owed;

    allow_loss_all();
    port_down(0);
    model.reset();
    cm_forget();
    u3_open = 0;
    forget_counts();
    repeat (300) @(posedge clk);
    port_up(0);
    enumerate();

    cfg_read(SpaceCounter, Usb, 0, 8, values);
    $display("u3_owed_loss: %0d Framing counts owed at the loss, adapter 7 Framing reads %0d after it",
             owed_at_loss, values.size() == 8 ? values[3] : -1);
    check(values.size() == 8 && values[3] == 0, "Framing counted after upstream loss for events before it");
    forget_expected();
  endtask

  // The USB3 adapter's own path (entry 8 of adapter 7) with CE set and
  // Counter ID 0 counts every segment it sends in set 0 of adapter 7
  task automatic test_u3_set();
    dws_t values;
    dws_t data;
    int count;
    if (!$value$plusargs("count=%d", count)) count = 20;
    start_all();
    path_setup(1, 12, Usb, 8, 16);
    lane0.grant(12, 32, 0);
    data.push_back(path_dw0(1, 12, 8));
    data.push_back(path_dw1(1, 1, 0, 0) | 32'h0080_0000);
    cfg_write(SpacePath, Usb, 2 * 8, data);
    cfg_write1(SpaceAdapter, Usb, 9, 32'hC000_0000);
    repeat (20) @(posedge clk);

    for (int i = 0; i < count; i++) usb3_send(usb3_item(4'h3, 20));
    drain();

    cfg_read(SpaceCounter, Usb, 8, 4, values);
    $display("u3_set: set 0 of adapter 7 reads packets %0d, drops %0d, poisoned %0d after %0d items",
             values[0], values[1], values[2], count);
    check(values[0] == count && values[1] == 0 && values[2] == 0,
          "set 0 of adapter 7 does not count the segments of its path");
  endtask

  // A Write Request on the upstream lane that runs one DW past its Length is
  // cut and poisoned by the ingress with its CRC intact. It must not be
  // executed or answered, and counts once as Poisoned (+long makes it 60 DWs
  // of path space, long enough to start at the control unit before its end).
  task automatic test_ctl_poison();
    dws_t body;
    dws_t data;
    dws_t values;
    dws_t up_before;
    dws_t up_after;
    dws_t ctl_before;
    dws_t ctl_after;
    lane_item item;
    bit [31:0] dw3;
    bit long_request;
    int answers;
    long_request = $test$plusargs("long");
    start_all();
    cfg_read(SpaceCounter, Up, 0, 8, up_before);
    cfg_read(SpaceCounter, 0, 0, 8, ctl_before);

    if (long_request) begin
      for (int h = 10; h < 40; h++) begin
        data.push_back(path_dw0(Down2, h, 0));
        data.push_back(path_dw1(0, 7, 0, 0));
      end
      dw3 = req_dw3(SpacePath, Down1, 20, 60, 3);
    end else begin
      data.push_back(32'h5A5A_1234);
      dw3 = req_dw3(SpaceRouter, 0, 14, 1, 3);
    end
    body = make_ctl(own_route(), dw3, data);
    item = new(ctl_pkt(PdfWrite, body), 0, 1);
    lane0.send_item(item);
    repeat (400) @(posedge clk);

    answers = 0;
    foreach (ctl_rx[i]) if (ctl_rx[i].pdf == PdfWrite) answers++;
    ctl_rx.delete();
    if (long_request) raw_read(SpacePath, Down1, 21, 1, values);
    else raw_read(SpaceRouter, 0, 14, 1, values);
    cfg_read(SpaceCounter, Up, 0, 8, up_after);
    cfg_read(SpaceCounter, 0, 0, 8, ctl_after);

    $display("ctl_poison: answered %0d times, target DW %08h, Poisoned +%0d at adapter 1 and +%0d at adapter 0, Ctl +%0d",
             answers, values.size() ? values[0] : 32'hx, up_after[5] - up_before[5],
             ctl_after[5] - ctl_before[5], ctl_after[7] - ctl_before[7]);
    check(answers == 0, "a poisoned Write Request was answered");
    if (long_request) check(values.size() == 1 && values[0][3:0] != 4'd7, "a poisoned Write Request was executed");
    else check(values.size() == 1 && values[0] != 32'h5A5A_1234, "a poisoned Write Request was executed");
    check((up_after[5] - up_before[5]) + (ctl_after[5] - ctl_before[5]) == 1,
          "a poisoned control packet is not counted exactly once as Poisoned");
    check(ctl_after[7] == ctl_before[7], "a poisoned control packet was counted as Ctl");
  endtask

  // Control packets going up fill the control unit while the upstream
  // partner holds tx_ready low. A packet from the CM to the router below
  // port 1 must still leave on port 1. The packets held in the flood may be
  // dropped, as a router is free to drop control packets it cannot pass on.
  longint ctl_down_seen = -1;
  bit [31:0] ctl_down_dw3 = 32'h1234_5677;
  always @(posedge clk) begin
    if (!rst && p1_tx_valid && p1_tx_ready && p1_tx_sop && ctl_down_seen < 0) begin
      for (int k = 0; k < 5; k++) begin
        if (k == p1_tx_sop_dw && p1_tx_data[32*k+22-:7] == 7'd0 &&
            p1_tx_data[32*(k+3)+:32] == ctl_down_dw3)
          ctl_down_seen = cycle;
      end
    end
  end

  // One control packet from the CM, predicted by the model
  function automatic ref_pkt ctl_predicted(bit [55:0] route, bit [31:0] dw3, output int out_adp);
    dws_t none;
    dws_t body;
    ref_pkt packet;
    int action;
    body = make_ctl(route, dw3, none);
    void'(model.control_down(4'h6, body, action, out_adp));
    packet = ctl_pkt(4'h6, body);
    packet.serial = serial++;
    if (action == 2) expect_at(out_adp, packet);
    else out_adp = -1;
    return packet;
  endfunction

  task automatic test_ctl_hol_up();
    dws_t none;
    ref_pkt packet;
    int ups;
    int out_adp;
    longint sent_at;
    if (!$value$plusargs("ups=%d", ups)) ups = 80;
    start_all();
    lane0.ready_percent = 0;
    for (int i = 0; i < ups; i++) begin
      packet = ctl_pkt(4'h6, make_ctl(56'h0, 32'(i), none));
      packet.serial = serial++;
      lane_send(1, packet);
      repeat (20) @(posedge clk);
    end
    allow_loss_all();
    repeat (200) @(posedge clk);

    packet = ctl_predicted(56'h0303, ctl_down_dw3, out_adp);
    check(out_adp == Down1, "the model does not forward route 0303h to port 1");
    sent_at = cycle;
    cm_send(packet);
    repeat (1000) @(posedge clk);
    $display("ctl_hol_up: %0d control packets held going up, the one going down sent at cycle %0d %s",
             ups, sent_at, (ctl_down_seen >= 0) ? $sformatf("left port 1 at cycle %0d", ctl_down_seen) :
             "has not left port 1 after 1,000 cycles");
    check(ctl_down_seen >= 0, "a control packet going down waits behind ones going up");

    lane0.ready_percent = 100;
    drain();
  endtask

  // The partner of port 1 holds tx_ready low with its link up while the CM
  // sends control packets toward it. A local Read Request must still be
  // answered, so that the CM can manage this router.
  task automatic test_ctl_hol_down();
    dws_t none;
    dws_t answer;
    ref_pkt packet;
    bit [3:0] answer_pdf;
    bit ok;
    int downs;
    int out_adp;
    if (!$value$plusargs("downs=%d", downs)) downs = 80;
    start_all();
    lane1.ready_percent = 0;
    for (int i = 0; i < downs; i++) begin
      packet = ctl_predicted(56'h0303, 32'(i), out_adp);
      cm_send(packet);
      repeat (20) @(posedge clk);
    end
    check(out_adp == Down1, "the model does not forward route 0303h to port 1");
    allow_loss_all();
    repeat (200) @(posedge clk);

    request(PdfRead, own_route(), SpaceRouter, 0, 0, 1, none, answer, answer_pdf, ok);
    $display("ctl_hol_down: after %0d control packets toward a stalled port 1, a Read Request of ROUTER_CS_0 is %s",
             downs, ok ? "answered" : "not answered after every retry");
    check(ok, "the control unit stops answering while one downstream partner holds tx_ready low");

    lane1.ready_percent = 100;
    drain();
  endtask

  task automatic run_adapter_test(string name);
    case (name)
      "loss_skid": test_loss_skid();
      "u3_framing_both": test_u3_framing_both();
      "u3_nopath_both": test_u3_nopath_both();
      "u3_owed_loss": test_u3_owed_loss();
      "u3_set": test_u3_set();
      "ctl_poison": test_ctl_poison();
      "ctl_hol_up": test_ctl_hol_up();
      "ctl_hol_down": test_ctl_hol_down();
      default: fail($sformatf("no test called %s", name));
    endcase
  endtask
