// Device tests of credits at link up and of path rewrites under load

  // Upstream loss, then port 0 up again with the partner's SHARED_SET offset
  // cycles after the first cycle in which p0_link_up is high. The partner
  // holds HopID 50 at allocation 2 and keeps every cell it gets, so the
  // router may send exactly two of four packets until a SET raises it.
  task automatic first_record_round(int offset, int hopid);
    int held;
    int want;
    int got;
    allow_loss_all();
    port_down(0);
    repeat (2) @(posedge clk);
    model.reset();
    cm_forget();
    forget_counts();
    repeat (400) @(posedge clk);
    forget_expected();

    lane0.grant(50, 2, 0);
    lane0.free_delay_min = 1000000;
    lane0.free_delay_max = 1000000;
    lane0.bring_up_at(offset);
    model.link_up[Up] = 1;
    wait_port_synced(0);
    wait_port_synced(1);
    wait_port_synced(2);
    enumerate();
    path_setup(Down1, hopid, Up, 50, 8, 1, 0, 0, 2);
    repeat (50) @(posedge clk);

    held = lane0.rx_occ[50];
    for (int i = 0; i < 4; i++) lane_send(1, data_pkt(4'h9, hopid, 64));
    repeat (800) @(posedge clk);
    want = lane0.rx_alloc[50] - held;
    got = lane0.rx_occ[50] - held;
    $display("first_record: SHARED_SET %0d cycles after link up, %0d of 4 packets left port 0 on an allocation of %0d",
             offset, got, lane0.rx_alloc[50]);
    check(got == want, $sformatf(
          "SHARED_SET %0d cycles after link up: %0d packets left port 0, the partner's allocation lets %0d",
          offset, got, want));

    // A raised allocation lets the other two go
    lane0.grant(50, 4, 0);
    repeat (400) @(posedge clk);
    got = lane0.rx_occ[50] - held;
    check(got == 4, $sformatf(
          "SHARED_SET %0d cycles after link up: %0d of 4 packets left port 0 after SET(50, 4)",
          offset, got));

    // Cells back
    lane0.free_delay_min = 4;
    lane0.free_delay_max = 12;
    lane0.free_all_now();
    drain();
    check_balance();
  endtask

  task automatic test_first_record();
    int offset;
    start_all();
    if ($value$plusargs("offset=%d", offset)) first_record_round(offset, 20);
    else for (int k = 0; k < 4; k++) first_record_round(k, 20 + k);
  endtask

  task automatic run_rewrite_test(string name);
    case (name)
      "first_record": test_first_record();
      default: fail($sformatf("no test called %s", name));
    endcase
  endtask
