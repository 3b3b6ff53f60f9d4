// Device tests of PCIe upstream loss and of mixed traffic

  // Cycles of the loss, of the first cycles after it with stores_clear and
  // disconnect_clear high, and of the port's last beat of its TLP
  bit stream_watch = 0;
  longint stream_loss = -1;
  longint stream_stores = -1;
  longint stream_clear = -1;
  longint stream_end = -1;

  always @(posedge clk) begin
    if (!rst && stream_watch) begin
      if (stream_loss < 0 && !p0_link_up) stream_loss = cycle;
      if (stream_loss >= 0 && stream_stores < 0 && dut.u_state_chk.stores_clear === 1'b1)
        stream_stores = cycle;
      if (stream_loss >= 0 && stream_clear < 0 && dut.u_state_chk.disconnect_clear === 1'b1)
        stream_clear = cycle;
      if (stream_loss >= 0 && stream_end < 0 && pe1_in_valid && pe1_in_ready && pe1_in_eop)
        stream_end = cycle;
    end
  end

  // Upstream loss after 10 beats of a 4,000-byte TLP that pe1 sends into
  // adapter 9 at one beat a cycle. The port goes on with the rest back to
  // back, and ports 1 and 2 answer lr_req with Link Recovery 30 cycles
  // after the loss. The adapter holds nothing of the rest it drops, so the
  // stores must read clear while the port still streams.
  task automatic test_pcie_loss_stream();
    int beats;
    start_all();
    pcie_tunnel_open(9, 1, 32, 33);
    lane1.auto_recovery = 0;
    lane2.auto_recovery = 0;
    pcie_from_port(9, Down1, 32, pcie_packet(hu_pcie_ref_pkg::KindTlp, 4000));
    beats = 0;
    while (beats < 10) begin
      @(posedge clk);
      if (pe1_in_valid && pe1_in_ready) beats++;
    end

    // Upstream loss, Recovery on both downstream ports 30 cycles later
    allow_loss_all();
    stream_watch = 1;
    port_down(0);
    model.reset();
    cm_forget();
    forget_counts();
    repeat (30) @(posedge clk);
    fork
      lane1.recover();
      lane2.recover();
    join_none
    repeat (400) @(posedge clk);
    stream_watch = 0;
    forget_expected();
    $display("pcie_loss_stream: upstream loss at cycle %0d, stores_clear from %0d, disconnect_clear from %0d, the port's TLP ended at %0d",
             stream_loss, stream_stores, stream_clear, stream_end);
    check(stream_end >= 0, "pe1 never finished its TLP after the loss");
    check(stream_stores >= 0 && stream_stores - stream_loss <= 300, $sformatf(
          "stores_clear not high within 300 cycles of upstream loss (first high %0d cycles after it)",
          stream_stores < 0 ? -1 : stream_stores - stream_loss));
    check(stream_stores >= 0 && (stream_end < 0 || stream_stores < stream_end), $sformatf(
          "stores_clear first high %0d cycles after upstream loss, not before pe1 finished the rest of its TLP (%0d cycles after it)",
          stream_stores < 0 ? -1 : stream_stores - stream_loss, stream_end - stream_loss));
    check(stream_clear >= 0 && stream_clear - stream_loss <= 300, $sformatf(
          "disconnect_clear not high within 300 cycles of upstream loss (first high %0d cycles after it)",
          stream_clear < 0 ? -1 : stream_clear - stream_loss));

    // Enumerated again, lane traffic between the downstream ports
    lane1.auto_recovery = 1;
    lane2.auto_recovery = 1;
    port_up(0);
    wait_port_synced(1);
    wait_port_synced(2);
    enumerate();
    path_setup(Down1, 8, Down2, 16, 8);
    path_setup(Down2, 8, Down1, 16, 8);
    for (int i = 0; i < 40; i++) lane_send(1 + (i % 2), data_pkt(4'h9, 8, $urandom_range(256, 1)));
    drain();
    check_balance();
  endtask

  // 278-byte TLPs from pe1 into adapter 9, whose entry 8 leads to port 1,
  // while the same egress carries lane packets from port 2, with port 1
  // taking four beats in five
  task automatic test_head_pcie();
    int rounds;
    if (!$value$plusargs("rounds=%d", rounds)) rounds = 40;
    start_all();
    pcie_tunnel_open(9, 1, 32, 33);
    for (int k = 0; k < 2; k++) path_setup(Down2, 8 + k, Down1, 16 + k, 12, 1, 0, 0, 16);
    repeat (50) @(posedge clk);
    lane1.ready_percent = 80;
    for (int round = 0; round < rounds; round++) begin
      for (int i = 0; i < 3; i++)
        pcie_from_port(9, Down1, 32, pcie_packet(hu_pcie_ref_pkg::KindTlp, 278));
      for (int i = 0; i < 4; i++) lane_send(2, data_pkt(4'h9, 8 + (i % 2), $urandom_range(256, 1)));
      repeat ($urandom_range(200, 80)) @(posedge clk);
    end
    drain();
    lane1.ready_percent = 100;
    pcie_tunnel_drain(9);
    check(pcie_port_checked[9] == 0, $sformatf("pe1 got %0d packets, none were sent toward it",
                                               pcie_port_checked[9]));
  endtask

  task automatic run_mix_test(string name);
    case (name)
      "pcie_loss_stream": test_pcie_loss_stream();
      "head_pcie": test_head_pcie();
      default: fail($sformatf("no test called %s", name));
    endcase
  endtask
