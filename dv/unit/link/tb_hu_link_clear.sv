// Testbench of the link units of the device build: upstream loss and a down
// upstream link against the Hot Plug Events of the downstream ports
module tb_hu_link_clear;
  import hu_pkg::*;
  import hu_own_pkg::*;
  import hu_build_pkg::*;

  localparam int unsigned NumLinks = 3;
  localparam int unsigned Watchdog = 100_000;

  logic clk = 1'b0;
  logic rst = 1'b1;
  logic link_up[NumLinks];
  logic notify_ready[NumLinks];
  adp_ctl_t lane0_ctl;

  logic lane_disable[NumLinks];
  logic remove_paths[NumLinks];
  logic upstream_loss[NumLinks];
  logic clear;
  logic unplugged;
  logic notify_valid[NumLinks];
  logic notify_unplug[NumLinks];

  hu_link_if st[NumLinks] ();
  hu_notify_if notify[NumLinks] ();

  // the core drives clear from the upstream port's loss
  assign clear = upstream_loss[0];

  // Router state 0 as the configuration unit keeps it: from reset and from
  // the cycle after a loss until the cycle after the upstream link is up
  always @(posedge clk) begin
    if (rst || upstream_loss[0]) unplugged <= 1'b1;
    else if (st[0].up) unplugged <= 1'b0;
  end

  for (genvar p = 0; p < NumLinks; p++) begin : g_link
    hu_link #(
        .Build(BuildDevice),
        .Port (p)
    ) u_link (
        .clk          (clk),
        .rst          (rst),
        .clear        (clear),
        .unplugged    (unplugged),
        .link_up      (link_up[p]),
        .link_recovery(1'b0),
        .lane0_ctl    (lane0_ctl),
        .lane_disable (lane_disable[p]),
        .st           (st[p]),
        .notify       (notify[p]),
        .remove_paths (remove_paths[p]),
        .upstream_loss(upstream_loss[p])
    );

    assign notify[p].ready  = notify_ready[p];
    assign notify_valid[p]  = notify[p].valid;
    assign notify_unplug[p] = notify[p].unplug;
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

  // Events raised and delivered per port
  bit raised[NumLinks][$];
  bit delivered[NumLinks][$];

  always @(posedge clk) begin
    if (!rst) begin
      for (int p = 1; p < NumLinks; p++) begin
        if (notify_valid[p] && notify_ready[p]) begin
          delivered[p].push_back(notify_unplug[p]);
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
    link_up[p] <= up;
    if (p != 0) raised[p].push_back(!up);
  endtask

  task automatic expect_none_pending(input string where);
    for (int p = 1; p < NumLinks; p++) begin
      check(!notify_valid[p], $sformatf("%s: port %0d still presents an event", where, p));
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
    for (int p = 0; p < NumLinks; p++) notify_ready[p] <= 1'b0;
    set_link(0, 1'b1);
    set_link(1, 1'b1);
    set_link(2, 1'b1);
    repeat (3) @(posedge clk);
    set_link(1, 1'b0);
    set_link(2, 1'b0);
    repeat (3) @(posedge clk);
    for (int p = 1; p < NumLinks; p++) begin
      check(notify_valid[p], $sformatf("port %0d presents no event before the loss", p));
    end
    link_up[0] <= 1'b0;
    @(posedge clk);
    @(negedge clk);
    check(upstream_loss[0], "no loss pulse in the cycle the upstream link dropped");
    @(negedge clk);
    expect_none_pending("cycle after the loss");
    for (int p = 0; p < NumLinks; p++) notify_ready[p] <= 1'b1;
    repeat (20) @(posedge clk);
    expect_delivered("unplugs pending at the loss", none);
  endtask

  // The downstream unplugs fall in the very cycle of the loss
  task automatic test_unplug_with_loss();
    bit none[NumLinks][$];
    forget_all();
    for (int p = 0; p < NumLinks; p++) notify_ready[p] <= 1'b0;
    link_up[0] <= 1'b1;
    link_up[1] <= 1'b1;
    link_up[2] <= 1'b1;
    repeat (3) @(posedge clk);
    link_up[0] <= 1'b0;
    link_up[1] <= 1'b0;
    link_up[2] <= 1'b0;
    repeat (2) @(posedge clk);
    @(negedge clk);
    expect_none_pending("unplugs in the cycle of the loss");
    for (int p = 0; p < NumLinks; p++) notify_ready[p] <= 1'b1;
    repeat (20) @(posedge clk);
    expect_delivered("unplugs in the cycle of the loss", none);
  endtask

  // Events after the upstream link is back are queued and sent as usual
  task automatic test_events_after_loss();
    bit expected[NumLinks][$];
    forget_all();
    for (int p = 0; p < NumLinks; p++) notify_ready[p] <= 1'b1;
    link_up[0] <= 1'b1;
    repeat (2) @(posedge clk);
    link_up[0] <= 1'b0;
    repeat (3) @(posedge clk);
    link_up[0] <= 1'b1;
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
    for (int p = 0; p < NumLinks; p++) notify_ready[p] <= 1'b1;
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
    link_up[0] <= 1'b1;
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

    link_up[0] <= 1'b0;
    link_up[1] <= 1'b0;
    link_up[2] <= 1'b0;
    repeat (4) @(posedge clk);
    upstream_down("after upstream loss");
  endtask

  initial begin
    lane0_ctl = '0;
    for (int p = 0; p < NumLinks; p++) begin
      link_up[p] = 1'b0;
      notify_ready[p] = 1'b1;
    end
    repeat (3) @(posedge clk);
    rst <= 1'b0;
    @(posedge clk);

    if ($test$plusargs("upstream_down")) begin
      test_upstream_down();
    end else begin
      test_pending_at_loss();
      test_unplug_with_loss();
      test_events_after_loss();
    end

    $display("checks %0d errors %0d", checks, errors);
    if (checks > 0 && errors == 0) $display("TEST PASSED (%0d checks)", checks);
    else $display("TEST FAILED (%0d checks, %0d errors)", checks, errors);
    $finish;
  end

endmodule
