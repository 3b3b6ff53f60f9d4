// Testbench of the link unit. +test=states runs the link states, pulses and
// Hot Plug Events on a downstream port of each build and the device build's
// upstream port; +test=loss_clear and +test=upstream_down run the three links
// of a device router against upstream loss and a down upstream link.
module tb_hu_link;
  import hu_pkg::*;
  import hu_own_pkg::*;
  import hu_build_pkg::*;

  localparam int unsigned NumDuts = 3;
  localparam int unsigned NumLinks = 3;
  localparam int unsigned Watchdog = 100_000;

  logic clk = 1'b0;
  logic rst = 1'b1;
  adp_ctl_t lane0_ctl;

  //--------------------------------------------------------------------------
  // Single links: host port 1, device port 0 (upstream), device port 2

  logic link_up = 1'b0;
  logic link_recovery = 1'b0;
  logic notify_ready = 1'b1;

  logic lane_disable[NumDuts];
  logic remove_paths[NumDuts];
  logic upstream_loss[NumDuts];
  logic st_up[NumDuts];
  logic st_recovery[NumDuts];
  logic st_came_up[NumDuts];
  logic notify_valid[NumDuts];

  hu_link_if st[NumDuts] ();
  hu_notify_if notify[NumDuts] ();

  localparam bit IsUpstream[NumDuts] = '{1'b0, 1'b1, 1'b0};
  localparam int unsigned PortOf[NumDuts] = '{1, 0, 2};

  hu_link #(
      .Build(BuildHost),
      .Port (1)
  ) u_host_p1 (
      .clk          (clk),
      .rst          (rst),
      .clear        (1'b0),
      .unplugged    (1'b0),
      .link_up      (link_up),
      .link_recovery(link_recovery),
      .lane0_ctl    (lane0_ctl),
      .lane_disable (lane_disable[0]),
      .st           (st[0]),
      .notify       (notify[0]),
      .remove_paths (remove_paths[0]),
      .upstream_loss(upstream_loss[0])
  );

  hu_link #(
      .Build(BuildDevice),
      .Port (0)
  ) u_device_p0 (
      .clk          (clk),
      .rst          (rst),
      .clear        (1'b0),
      .unplugged    (1'b0),
      .link_up      (link_up),
      .link_recovery(link_recovery),
      .lane0_ctl    (lane0_ctl),
      .lane_disable (lane_disable[1]),
      .st           (st[1]),
      .notify       (notify[1]),
      .remove_paths (remove_paths[1]),
      .upstream_loss(upstream_loss[1])
  );

  hu_link #(
      .Build(BuildDevice),
      .Port (2)
  ) u_device_p2 (
      .clk          (clk),
      .rst          (rst),
      .clear        (1'b0),
      .unplugged    (1'b0),
      .link_up      (link_up),
      .link_recovery(link_recovery),
      .lane0_ctl    (lane0_ctl),
      .lane_disable (lane_disable[2]),
      .st           (st[2]),
      .notify       (notify[2]),
      .remove_paths (remove_paths[2]),
      .upstream_loss(upstream_loss[2])
  );

  //--------------------------------------------------------------------------
  // The three links of a device router, with the clear and router state 0
  // that the core and configuration unit derive from the upstream port

  logic dev_link_up[NumLinks];
  logic dev_notify_ready[NumLinks];
  logic dev_lane_disable[NumLinks];
  logic dev_remove_paths[NumLinks];
  logic dev_upstream_loss[NumLinks];
  logic dev_clear;
  logic dev_unplugged;
  logic dev_notify_valid[NumLinks];
  logic dev_notify_unplug[NumLinks];

  hu_link_if dev_st[NumLinks] ();
  hu_notify_if dev_notify[NumLinks] ();

  // the core drives clear from the upstream port's loss
  assign dev_clear = dev_upstream_loss[0];

  // Router state 0 as the configuration unit keeps it: from reset and from
  // the cycle after a loss until the cycle after the upstream link is up
  always @(posedge clk) begin
    if (rst || dev_upstream_loss[0]) dev_unplugged <= 1'b1;
    else if (dev_st[0].up) dev_unplugged <= 1'b0;
  end

  for (genvar p = 0; p < NumLinks; p++) begin : g_link
    hu_link #(
        .Build(BuildDevice),
        .Port (p)
    ) u_link (
        .clk          (clk),
        .rst          (rst),
        .clear        (dev_clear),
        .unplugged    (dev_unplugged),
        .link_up      (dev_link_up[p]),
        .link_recovery(1'b0),
        .lane0_ctl    (lane0_ctl),
        .lane_disable (dev_lane_disable[p]),
        .st           (dev_st[p]),
        .notify       (dev_notify[p]),
        .remove_paths (dev_remove_paths[p]),
        .upstream_loss(dev_upstream_loss[p])
    );

    assign dev_notify[p].ready  = dev_notify_ready[p];
    assign dev_notify_valid[p]  = dev_notify[p].valid;
    assign dev_notify_unplug[p] = dev_notify[p].unplug;
  end

  always #1 clk = !clk;

  int unsigned checks = 0;
  int unsigned errors = 0;
  int unsigned cycle = 0;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > Watchdog) $fatal(1, "watchdog: no progress after %0d cycles", cycle);
  end

  task automatic check(input bit ok, input string what);
    checks++;
    if (!ok) begin
      errors++;
      $error("%s", what);
    end
  endtask

  // -----------------------------------------------------------------------
  // Model: what each change of the inputs must produce

  typedef enum int {
    ModelDown,
    ModelUp,
    ModelRecovery
  } model_state_e;

  model_state_e model_state = ModelDown;
  int expect_came_up = 0;
  int expect_went_down = 0;
  int expect_resync = 0;
  bit expect_events[NumDuts][$];

  int seen_came_up[NumDuts];
  int seen_went_down[NumDuts];
  int seen_resync[NumDuts];
  int seen_remove[NumDuts];
  int seen_loss[NumDuts];
  bit seen_events[NumDuts][$];

  task automatic drive(input bit up, input bit recovery);
    model_state_e next;
    next = !up ? ModelDown : recovery ? ModelRecovery : ModelUp;
    if (model_state == ModelDown && next != ModelDown) begin
      expect_came_up++;
      for (int d = 0; d < NumDuts; d++) begin
        if (!IsUpstream[d] && !lane0_ctl.dhp) expect_events[d].push_back(1'b0);
      end
    end
    if (model_state != ModelDown && next == ModelDown) begin
      expect_went_down++;
      for (int d = 0; d < NumDuts; d++) begin
        if (!IsUpstream[d] && !lane0_ctl.dhp) expect_events[d].push_back(1'b1);
      end
    end
    if (model_state == ModelRecovery && next == ModelUp) expect_resync++;
    model_state = next;
    link_up <= up;
    link_recovery <= recovery;
    repeat (4) @(posedge clk);
    for (int d = 0; d < NumDuts; d++) begin
      check(st_up[d] == (next != ModelDown) && st_recovery[d] == (next == ModelRecovery), $sformatf(
            "unit %0d state up %0b recovery %0b, expected %s",
            d,
            st_up[d],
            st_recovery[d],
            next.name()
            ));
    end
  endtask

  // -----------------------------------------------------------------------
  // Monitors

  for (genvar d = 0; d < NumDuts; d++) begin : g_mon
    always @(posedge clk) begin
      if (rst) begin
        seen_came_up[d] = 0;
        seen_went_down[d] = 0;
        seen_resync[d] = 0;
        seen_remove[d] = 0;
        seen_loss[d] = 0;
      end else begin
        seen_came_up[d] += st[d].came_up;
        seen_went_down[d] += st[d].went_down;
        seen_resync[d] += st[d].resync;
        seen_remove[d] += remove_paths[d];
        seen_loss[d] += upstream_loss[d];
        if (notify[d].valid && notify[d].ready) begin
          seen_events[d].push_back(notify[d].unplug);
          check(notify[d].hotplug, "event is not a Hot Plug Event");
          check(notify[d].adapter == adp_field_t'(2 * PortOf[d] + 1), $sformatf(
                "unit %0d names adapter %0d", d, notify[d].adapter));
        end
      end
    end
    assign notify[d].ready = notify_ready;
    assign st_up[d] = st[d].up;
    assign st_recovery[d] = st[d].recovery;
    assign st_came_up[d] = st[d].came_up;
    assign notify_valid[d] = notify[d].valid;
  end

  task automatic compare_all(input string where);
    repeat (6) @(posedge clk);
    for (int d = 0; d < NumDuts; d++) begin
      check(
          seen_came_up[d] == expect_came_up && seen_went_down[d] == expect_went_down
                && seen_resync[d] == expect_resync,
          $sformatf(
          "%s, unit %0d: came_up %0d/%0d went_down %0d/%0d resync %0d/%0d",
          where,
          d,
          seen_came_up[d],
          expect_came_up,
          seen_went_down[d],
          expect_went_down,
          seen_resync[d],
          expect_resync
          ));
      check(seen_remove[d] == (IsUpstream[d] ? 0 : expect_went_down), $sformatf(
            "%s, unit %0d: remove_paths pulsed %0d times", where, d, seen_remove[d]));
      check(seen_loss[d] == (IsUpstream[d] ? expect_went_down : 0), $sformatf(
            "%s, unit %0d: upstream_loss pulsed %0d times", where, d, seen_loss[d]));
      check(seen_events[d] == expect_events[d], $sformatf(
            "%s, unit %0d: events %p, expected %p", where, d, seen_events[d], expect_events[d]));
    end
  endtask

  task automatic test_states();
    for (int d = 0; d < NumDuts; d++) check(!notify_valid[d], "event queued out of reset");

    // plug, Recovery, unplug
    drive(1'b1, 1'b0);
    drive(1'b1, 1'b1);
    drive(1'b1, 1'b0);
    drive(1'b1, 1'b1);
    drive(1'b0, 1'b0);
    compare_all("plug, Recovery and unplug");

    // straight into Recovery from Down, and out of Recovery to Down
    drive(1'b1, 1'b1);
    drive(1'b1, 1'b0);
    drive(1'b0, 1'b0);
    compare_all("Recovery at link up");

    // Disable Hot Plug Events
    lane0_ctl.dhp <= 1'b1;
    @(posedge clk);
    drive(1'b1, 1'b0);
    drive(1'b0, 1'b0);
    lane0_ctl.dhp <= 1'b0;
    compare_all("DHP set");

    // Lane Disable passes through
    for (int v = 0; v < 2; v++) begin
      lane0_ctl.lane_disable <= v[0];
      repeat (2) @(posedge clk);
      for (int d = 0; d < NumDuts; d++) check(lane_disable[d] == v[0], "lane_disable");
    end

    // events wait for the control unit, and a full queue keeps the last state
    notify_ready <= 1'b0;
    for (int i = 0; i < 5; i++) begin
      drive(1'b1, 1'b0);
      drive(1'b0, 1'b0);
    end
    drive(1'b1, 1'b0);
    repeat (4) @(posedge clk);
    for (int d = 0; d < NumDuts; d++) begin
      if (!IsUpstream[d]) begin
        // eleven events into four places: the pairs cancel, the plug stays
        expect_events[d] = seen_events[d];
        expect_events[d].push_back(1'b0);
        expect_events[d].push_back(1'b1);
        expect_events[d].push_back(1'b0);
      end
    end
    for (int d = 0; d < NumDuts; d++) begin
      check(notify_valid[d] == !IsUpstream[d], "queued events not presented while refused");
    end
    notify_ready <= 1'b1;
    compare_all("queue full");

    // reset with the link up: the first cycle after reset sees the link up
    // and just come up
    rst <= 1'b1;
    repeat (2) @(posedge clk);
    rst <= 1'b0;
    @(negedge clk);
    for (int d = 0; d < NumDuts; d++) begin
      check(
          st_up[d] && st_came_up[d], $sformatf(
          "unit %0d: up %0b came_up %0b in the first cycle after reset", d, st_up[d], st_came_up[d]
          ));
    end
    model_state = ModelDown;
    expect_came_up = 0;
    expect_went_down = 0;
    expect_resync = 0;
    for (int d = 0; d < NumDuts; d++) begin
      expect_events[d].delete();
      seen_events[d].delete();
      if (!IsUpstream[d]) expect_events[d].push_back(1'b0);
    end
    expect_came_up = 1;
    model_state = ModelUp;
    repeat (4) @(posedge clk);
    drive(1'b0, 1'b0);
    compare_all("reset with the link up");

  endtask

  // The link falls in a reset of one cycle: the unit comes out of reset
  // down, with no event and no unplug pulse
  task automatic test_reset_fall();
    drive(1'b1, 1'b0);
    compare_all("link up");
    rst <= 1'b1;
    link_up <= 1'b0;
    @(posedge clk);
    rst <= 1'b0;
    model_state = ModelDown;
    expect_came_up = 0;
    expect_went_down = 0;
    expect_resync = 0;
    for (int d = 0; d < NumDuts; d++) begin
      expect_events[d].delete();
      seen_events[d].delete();
    end
    repeat (4) @(posedge clk);
    for (int d = 0; d < NumDuts; d++) check(!st_up[d], "link up after a reset that saw it fall");
    compare_all("link down across a reset of one cycle");
    drive(1'b1, 1'b0);
    compare_all("link up after the reset");
  endtask

  //--------------------------------------------------------------------------
  // Device router links

  // Events raised and delivered per port
  bit raised[NumLinks][$];
  bit delivered[NumLinks][$];

  always @(posedge clk) begin
    if (!rst) begin
      for (int p = 1; p < NumLinks; p++) begin
        if (dev_notify_valid[p] && dev_notify_ready[p]) begin
          delivered[p].push_back(dev_notify_unplug[p]);
        end
      end
    end
  end

  task automatic forget_all();
    for (int p = 0; p < NumLinks; p++) begin
      raised[p].delete();
      delivered[p].delete();
    end
  endtask

  // Change a downstream link and note the event it must raise
  task automatic set_link(input int p, input bit up);
    dev_link_up[p] <= up;
    if (p != 0) raised[p].push_back(!up);
  endtask

  task automatic expect_none_pending(input string where);
    for (int p = 1; p < NumLinks; p++) begin
      check(!dev_notify_valid[p], $sformatf("%s: port %0d still presents an event", where, p));
    end
  endtask

  task automatic expect_delivered(input string where, input bit expected[NumLinks][$]);
    for (int p = 1; p < NumLinks; p++) begin
      check(delivered[p] == expected[p], $sformatf(
            "%s: port %0d delivered %p, expected %p", where, p, delivered[p], expected[p]));
    end
  endtask

  // Unplugs wait on both downstream ports when the upstream port drops
  task automatic test_pending_at_loss();
    bit none[NumLinks][$];
    forget_all();
    for (int p = 0; p < NumLinks; p++) dev_notify_ready[p] <= 1'b0;
    set_link(0, 1'b1);
    set_link(1, 1'b1);
    set_link(2, 1'b1);
    repeat (3) @(posedge clk);
    set_link(1, 1'b0);
    set_link(2, 1'b0);
    repeat (3) @(posedge clk);
    for (int p = 1; p < NumLinks; p++) begin
      check(dev_notify_valid[p], $sformatf("port %0d presents no event before the loss", p));
    end
    dev_link_up[0] <= 1'b0;
    @(posedge clk);
    @(negedge clk);
    check(dev_upstream_loss[0], "no loss pulse in the cycle the upstream link dropped");
    // The link unit registers the clear and empties its queue a cycle later
    repeat (2) @(negedge clk);
    expect_none_pending("second cycle after the loss");
    for (int p = 0; p < NumLinks; p++) dev_notify_ready[p] <= 1'b1;
    repeat (20) @(posedge clk);
    expect_delivered("unplugs pending at the loss", none);
  endtask

  // The downstream unplugs fall in the very cycle of the loss
  task automatic test_unplug_with_loss();
    bit none[NumLinks][$];
    forget_all();
    for (int p = 0; p < NumLinks; p++) dev_notify_ready[p] <= 1'b0;
    dev_link_up[0] <= 1'b1;
    dev_link_up[1] <= 1'b1;
    dev_link_up[2] <= 1'b1;
    repeat (3) @(posedge clk);
    dev_link_up[0] <= 1'b0;
    dev_link_up[1] <= 1'b0;
    dev_link_up[2] <= 1'b0;
    repeat (3) @(posedge clk);
    @(negedge clk);
    expect_none_pending("unplugs in the cycle of the loss");
    for (int p = 0; p < NumLinks; p++) dev_notify_ready[p] <= 1'b1;
    repeat (20) @(posedge clk);
    expect_delivered("unplugs in the cycle of the loss", none);
  endtask

  // Events after the upstream link is back are queued and sent as usual
  task automatic test_events_after_loss();
    bit expected[NumLinks][$];
    forget_all();
    for (int p = 0; p < NumLinks; p++) dev_notify_ready[p] <= 1'b1;
    dev_link_up[0] <= 1'b1;
    repeat (2) @(posedge clk);
    dev_link_up[0] <= 1'b0;
    repeat (3) @(posedge clk);
    dev_link_up[0] <= 1'b1;
    repeat (3) @(posedge clk);
    set_link(1, 1'b1);
    set_link(2, 1'b1);
    repeat (3) @(posedge clk);
    set_link(2, 1'b0);
    repeat (20) @(posedge clk);
    expected = raised;
    expect_delivered("events after the loss", expected);
  endtask

  // Plugs and unplugs while the upstream link is down queue nothing, and a
  // change from the cycle the router leaves state 0 is queued as usual
  task automatic upstream_down(input string where);
    bit none[NumLinks][$];
    bit expected[NumLinks][$];
    forget_all();
    for (int p = 0; p < NumLinks; p++) dev_notify_ready[p] <= 1'b1;
    for (int round = 0; round < 3; round++) begin
      set_link(1, 1'b1);
      @(posedge clk);
      set_link(2, 1'b1);
      repeat (3) @(posedge clk);
      set_link(1, 1'b0);
      set_link(2, 1'b0);
      repeat (3) @(posedge clk);
    end
    set_link(1, 1'b1);
    repeat (20) @(posedge clk);
    expect_none_pending({where, ", upstream down"});
    expect_delivered({where, ", upstream down"}, none);

    // The upstream link comes up in cycle t and the router is in state 1 from
    // t + 2. A plug first seen in t + 1 is queued, one seen in t is not.
    forget_all();
    dev_link_up[0] <= 1'b1;
    set_link(2, 1'b1);
    raised[2].delete();
    @(posedge clk);
    set_link(1, 1'b0);
    repeat (3) @(posedge clk);
    set_link(2, 1'b0);
    repeat (3) @(posedge clk);
    set_link(1, 1'b1);
    repeat (20) @(posedge clk);
    expected = raised;
    check(expected[1].size() == 2 && expected[2].size() == 1, "unexpected model of raised events");
    expect_delivered({where, ", upstream up"}, expected);
  endtask

  task automatic test_upstream_down();
    upstream_down("after reset");

    dev_link_up[0] <= 1'b0;
    dev_link_up[1] <= 1'b0;
    dev_link_up[2] <= 1'b0;
    repeat (4) @(posedge clk);
    upstream_down("after upstream loss");
  endtask

  initial begin
    string test;
    lane0_ctl = '0;
    for (int p = 0; p < NumLinks; p++) begin
      dev_link_up[p] = 1'b0;
      dev_notify_ready[p] = 1'b1;
    end
    if (!$value$plusargs("test=%s", test)) test = "states";
    repeat (3) @(posedge clk);
    rst <= 1'b0;
    @(posedge clk);

    case (test)
      "states": test_states();
      "loss_clear": begin
        test_pending_at_loss();
        test_unplug_with_loss();
        test_events_after_loss();
      end
      "upstream_down": test_upstream_down();
      "reset_fall": test_reset_fall();
      default: check(1'b0, $sformatf("unknown test %s", test));
    endcase

    $display("checks %0d errors %0d", checks, errors);
    if (checks > 0 && errors == 0) $display("TEST PASSED (%0d checks)", checks);
    else $display("TEST FAILED (%0d checks, %0d errors)", checks, errors);
    $finish;
  end

endmodule
