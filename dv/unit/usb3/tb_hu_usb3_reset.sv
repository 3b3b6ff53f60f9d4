// Remote termination of the USB3 adapter across resets of every length
module tb_hu_usb3_reset;
  import hu_pkg::*;
  import hu_own_pkg::*;
  import hu_build_pkg::*;

  localparam int unsigned Adp = 6;
  localparam int unsigned PathOutAdp = 3;
  localparam int unsigned PathOutHopId = 12;
  localparam int unsigned Watchdog = 200_000;

  // The output follows a change of path activity within this many cycles.
  localparam int unsigned FollowCycles = 2;

  // The path entry comes back through a lookup after reset, so allow a few
  // cycles more before the output must rise again.
  localparam int unsigned RiseCycles = 16;

  logic clk = 1'b0;
  logic rst = 1'b1;
  logic clear = 1'b0;
  adp_ctl_t ctl;
  logic [NumAdp-1:0] adp_up;
  logic remote_term;
  logic empty;

  hu_u3_if from_link ();
  hu_u3_if to_link ();
  hu_lookup_if lookup ();
  hu_enq_if enq ();
  hu_egr_if egr ();
  hu_cnt_if cnt ();

  hu_usb3 #(
      .Build(BuildHost),
      .Adp  (Adp)
  ) dut (
      .clk        (clk),
      .rst        (rst),
      .clear      (clear),
      .from_link  (from_link),
      .to_link    (to_link),
      .lookup     (lookup),
      .enq        (enq),
      .egr        (egr),
      .ctl        (ctl),
      .adp_up     (adp_up),
      .remote_term(remote_term),
      .empty      (empty),
      .cnt        (cnt)
  );

  always #1 clk = !clk;

  int unsigned checks = 0;
  int unsigned errors = 0;
  int unsigned cycle = 0;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > Watchdog) $fatal(1, "watchdog: no finish after %0d cycles", cycle);
  end

  task automatic check(input bit ok, input string what);
    checks++;
    if (!ok) begin
      errors++;
      $error("%s", what);
    end
  endtask

  // Path table stand-in: the entry at HopID 8
  path_entry_t path_entry;

  always_ff @(posedge clk) begin
    lookup.valid <= lookup.req;
    lookup.entry <= (lookup.hopid == Usb3OutHopId) ? path_entry : '0;
  end

  // Idle streams
  initial begin
    from_link.valid = 1'b0;
    from_link.sop = 1'b0;
    from_link.eop = 1'b0;
    from_link.kind = '0;
    from_link.data = '0;
    from_link.bytes = '0;
    egr.valid = 1'b0;
    egr.sop = 1'b0;
    egr.eop = 1'b0;
    egr.data = '0;
    egr.desc = '0;
    egr.poison = 1'b0;
    egr.debit_valid = 1'b0;
    egr.debit_hopid = '0;
    egr.refund_valid = 1'b0;
    egr.refund_hopid = '0;
  end

  always_ff @(posedge clk) begin
    to_link.ready <= !rst;
    enq.ready <= !rst;
  end

  // Remote Termination is a configuration-space field with reset value 0,
  // so it reads 0 in every cycle that follows a clock edge with rst high.
  logic rst_seen = 1'b0;

  always @(posedge clk) rst_seen <= rst;

  always @(negedge clk) begin
    if (rst_seen)
      check(!remote_term, $sformatf("remote termination high at cycle %0d after a reset edge", cycle
            ));
    if (rst_seen)
      check(empty, $sformatf("adapter not empty at cycle %0d after a reset edge", cycle));
  end

  task automatic reset_for(input int unsigned cycles);
    rst = 1'b1;
    repeat (cycles) @(negedge clk);
    rst = 1'b0;
  endtask

  task automatic expect_level(input bit level, input int unsigned limit, input string where);
    int unsigned waited;
    waited = 0;
    while (remote_term != level && waited < limit) begin
      @(negedge clk);
      waited++;
    end
    check(remote_term == level, $sformatf(
          "remote termination not %0b within %0d cycles %s", level, limit, where));
    repeat (4) begin
      @(negedge clk);
      check(remote_term == level, $sformatf("remote termination left %0b %s", level, where));
    end
  endtask

  initial begin
    path_entry = '0;
    path_entry.dw0.out_adapter = adp_field_t'(PathOutAdp);
    path_entry.dw0.out_hopid = hopid_t'(PathOutHopId);
    path_entry.dw1.valid = 1'b1;

    // Active path held through the first reset
    ctl = '0;
    ctl.u3_path_enable = 1'b1;
    ctl.u3_valid = 1'b1;
    adp_up = '0;
    adp_up[PathOutAdp] = 1'b1;
    repeat (8) @(negedge clk);
    rst = 1'b0;
    expect_level(1'b1, RiseCycles, "after the first reset");

    // Resets of one to eight cycles on an active path
    for (int unsigned length = 1; length <= 8; length++) begin
      reset_for(length);
      expect_level(1'b1, RiseCycles, $sformatf("after a %0d-cycle reset", length));
    end

    // Random lengths and random path states
    repeat (40) begin
      bit enable;
      bit valid;
      bit link;
      enable = 1'($urandom_range(3) != 0);
      valid = 1'($urandom_range(3) != 0);
      link = 1'($urandom_range(3) != 0);
      ctl.u3_path_enable = enable;
      ctl.u3_valid = valid;
      adp_up[PathOutAdp] = link;
      reset_for($urandom_range(1, 6));
      expect_level(enable && valid && link, RiseCycles, $sformatf(
                   "after reset with enable %0b valid %0b link %0b", enable, valid, link));
    end

    // Withdrawn on disable and on disconnect
    ctl.u3_path_enable = 1'b1;
    ctl.u3_valid = 1'b1;
    adp_up[PathOutAdp] = 1'b1;
    expect_level(1'b1, RiseCycles, "with the path active");
    ctl.u3_path_enable = 1'b0;
    expect_level(1'b0, FollowCycles, "on disable");
    ctl.u3_path_enable = 1'b1;
    expect_level(1'b1, RiseCycles, "on enable");
    adp_up[PathOutAdp] = 1'b0;
    expect_level(1'b0, FollowCycles, "on disconnect");

    $display("checks %0d errors %0d", checks, errors);
    if (checks > 0 && errors == 0) $display("TEST PASSED (%0d checks)", checks);
    else $display("TEST FAILED (%0d checks, %0d errors)", checks, errors);
    $finish;
  end

endmodule
