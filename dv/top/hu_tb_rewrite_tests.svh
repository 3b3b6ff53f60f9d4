// Host tests of credits at link up and of path rewrites under load

  // The partner holds HopID 50 at allocation 2 and keeps every cell it
  // gets, so the router may send exactly two of four packets until a SET
  // raises the allocation. SHARED_SET comes offset cycles after the first
  // cycle in which p0_link_up is high.
  task automatic first_record_round(int offset, int hopid);
    int held;
    int want;
    int got;
    forgive_all();
    lane0.take_down();
    model.unplug(Port0);
    repeat (300) @(posedge clk);
    lane0.grant(50, 2, 0);
    lane0.free_delay_min = 1000000;
    lane0.free_delay_max = 1000000;
    lane0.bring_up_at(offset);
    model.link_up[Port0] = 1;
    wait_synced();
    path_setup(Port1, hopid, Port0, 50, 8, 1, 0, 0, 2);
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
    path_remove(Port1, hopid);
    repeat (50) @(posedge clk);
  endtask

  task automatic test_first_record();
    int offset;
    if ($value$plusargs("offset=%d", offset)) first_record_round(offset, 20);
    else for (int k = 0; k < 4; k++) first_record_round(k, 20 + k);
  endtask

  function automatic bit rewrite_test_named(string name);
    return name inside {"first_record"};
  endfunction

  task automatic run_rewrite_test(string name);
    case (name)
      "first_record": begin
        balance_enabled = 1;
        test_first_record();
      end
      default: fail($sformatf("no test named %s", name));
    endcase
  endtask
