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

  function automatic bit mix_test_named(string name);
    return name inside {"hia_pad"};
  endfunction

  task automatic run_mix_test(string name);
    case (name)
      "hia_pad": test_hia_pad();
      default: fail($sformatf("no test named %s", name));
    endcase
  endtask
