// Device tests of LinkDiscard counting at an unplugged or lost port

  // Probe inside the RTL, a constant in the gate-level run
  int probe_p1_tx_count;
`ifndef HU_GATE_NETLIST
  assign probe_p1_tx_count = int'(dut.u_core.g_port[1].u_lane_tx.count);
`else
  assign probe_p1_tx_count = 0;
`endif

  // Four paths from port 0 to port 1, whose partner stops taking beats so
  // that port 1's egress buffer fills with one-beat packets and the rest
  // queue at port 0
  task automatic fill_port1(int count, int len);
    for (int h = 0; h < 4; h++) path_setup(Up, 8 + h, Down1, 16 + h, 23, 1, 0, 0, 64);
    lane1.ready_percent = 0;
    for (int i = 0; i < count; i++) lane_send(0, data_pkt(4'h9, 8 + (i % 4), len));
    repeat (1500) @(posedge clk);
  endtask

  // Unplugging port 1 discards the egress buffer at the lane egress and the
  // queued packets at the crossbar, both counting LinkDiscard at adapter 3 in
  // the same cycles. Every packet sent must be delivered or counted once.
  task automatic test_discard_merge();
    dws_t start_counts;
    dws_t end_counts;
    dws_t ingress;
    int count;
    int len;
    int held;
    int discarded;
    int ingress_drops;
    if (!$value$plusargs("count=%d", count)) count = 120;
    if (!$value$plusargs("len=%d", len)) len = 4;
    start_all();
    cfg_read(SpaceCounter, Down1, 0, 8, start_counts);
    fill_port1(count, len);
    held = probe_p1_tx_count;
    check(held >= 20, $sformatf("port 1 egress holds only %0d beats before the unplug", held));

    allow_loss_all();
    port_down(1);
    repeat (2000) @(posedge clk);
    cfg_read(SpaceCounter, Down1, 0, 8, end_counts);
    cfg_read(SpaceCounter, Up, 0, 8, ingress);
    if (start_counts.size() == 8 && end_counts.size() == 8 && ingress.size() == 8) begin
      discarded = (end_counts[CntLinkDiscard] - start_counts[CntLinkDiscard]) +
          (end_counts[CntPoisoned] - start_counts[CntPoisoned]);
      ingress_drops = counted_drops(ingress);
      $display("discard_merge: %0d sent, %0d delivered, %0d discarded at adapter 3, %0d dropped at adapter 1",
               count, lane1.received_count, discarded, ingress_drops);
      check(discarded + ingress_drops + lane1.received_count == count, $sformatf(
            "%0d packets sent toward port 1, %0d delivered, %0d counted as dropped", count,
            lane1.received_count, discarded + ingress_drops));
    end else begin
      check(0, "counter read of adapter 1 or 3 did not complete");
    end
    lane1.ready_percent = 100;
    forget_expected();
  endtask

  // The same load, with upstream loss +gap cycles after the unplug, while
  // LinkDiscard counts are still owed. Upstream loss clears every counter,
  // and nothing reaches adapter 3 after it.
  task automatic test_discard_loss();
    dws_t values;
    int gap;
    if (!$value$plusargs("gap=%d", gap)) gap = 4;
    start_all();
    fill_port1(120, 4);

    allow_loss_all();
    fork
      port_down(1);
      begin
        repeat (gap) @(posedge clk);
        port_down(0);
      end
    join
    model.reset();
    cm_forget();
    forget_counts();
    lane1.ready_percent = 100;
    repeat (300) @(posedge clk);

    port_up(0);
    enumerate();
    cfg_read(SpaceCounter, Down1, 0, 8, values);
    if (values.size() == 8) begin
      $display("discard_loss: upstream loss %0d cycles after the unplug, adapter 3 reads LinkDiscard %0d Poisoned %0d",
               gap, values[CntLinkDiscard], values[CntPoisoned]);
      check(values[CntLinkDiscard] == 0 && values[CntPoisoned] == 0, $sformatf(
            "adapter 3 counts %0d LinkDiscard and %0d Poisoned after upstream loss",
            values[CntLinkDiscard], values[CntPoisoned]));
    end else begin
      check(0, "counter read of adapter 3 after enumeration did not complete");
    end
    forget_expected();
  endtask

  task automatic run_count_test(string name);
    case (name)
      "discard_merge": test_discard_merge();
      "discard_loss": test_discard_loss();
      default: fail($sformatf("no test called %s", name));
    endcase
  endtask
