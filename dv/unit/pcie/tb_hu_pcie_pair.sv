// Host Downstream adapter 8 and device Upstream adapter 8 joined through a store model
module tb_hu_pcie_pair;
  import hu_pkg::*;
  import hu_own_pkg::*;
  import hu_build_pkg::*;
  import hu_pcie_ref_pkg::*;

  localparam int Sides = 2;  // 0 host, 1 device
  localparam int unsigned OutAdp = 3;
  localparam hopid_t AdpHopId = 7'd8;
  localparam int unsigned Watchdog = 200_000;

  // A level reaches the far port within this many cycles of being queued
  localparam int Latency = 32;

  // The far end's state must arrive within one repeat period of the late PE
  localparam int Recovery = PerstPeriod + Latency;

  logic clk = 1'b0;
  logic rst = 1'b1;
  logic [NumAdp-1:0] adp_up;
  pcie_ctl_t ctl[Sides];
  pcie_sts_t sts[Sides];
  logic empty[Sides];
  logic ei_in[Sides];
  logic ei_out[Sides];
  logic perst_n_in[Sides];
  logic perst_n_out[Sides];
  path_entry_t path_entry;

  hu_pcie_if pcie[Sides] ();
  hu_lookup_if lookup[Sides] ();
  hu_enq_if enq[Sides] ();
  hu_egr_if egr[Sides] ();
  hu_cnt_if cnt[Sides] ();

  hu_pcie #(
      .Build(BuildHost),
      .Adp  (8)
  ) u_host (
      .clk   (clk),
      .rst   (rst),
      .clear (1'b0),
      .port  (pcie[0]),
      .lookup(lookup[0]),
      .enq   (enq[0]),
      .egr   (egr[0]),
      .ctl   (ctl[0]),
      .sts   (sts[0]),
      .adp_up(adp_up),
      .sleep (1'b0),
      .empty (empty[0]),
      .cnt   (cnt[0])
  );

  hu_pcie #(
      .Build(BuildDevice),
      .Adp  (8)
  ) u_device (
      .clk   (clk),
      .rst   (rst),
      .clear (1'b0),
      .port  (pcie[1]),
      .lookup(lookup[1]),
      .enq   (enq[1]),
      .egr   (egr[1]),
      .ctl   (ctl[1]),
      .sts   (sts[1]),
      .adp_up(adp_up),
      .sleep (1'b0),
      .empty (empty[1]),
      .cnt   (cnt[1])
  );

  always #1 clk = !clk;

  int unsigned checks = 0;
  int unsigned errors = 0;
  int unsigned cycle = 0;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > Watchdog) $fatal(1, "watchdog: no end after %0d cycles", cycle);
  end

  task automatic check(input bit ok, input string what);
    checks++;
    if (!ok) begin
      errors++;
      $error("cycle %0d: %s", cycle, what);
    end
  endtask

  // Store model: every tunneled beat of one side goes to the other side's
  // output buffer in order, within the room the buffer returns

  typedef struct {
    logic      sop;
    logic      eop;
    beat_t     data;
    pkt_desc_t desc;
  } beat_item_t;

  beat_item_t store_q[Sides][$];
  int room[Sides];
  int unsigned forwarded[Sides];
  int unsigned nopath[Sides];

  for (genvar side = 0; side < Sides; side++) begin : g_side
    localparam int Far = 1 - side;

    always_ff @(posedge clk) begin
      lookup[side].valid <= lookup[side].req;
      lookup[side].entry <= (lookup[side].hopid == AdpHopId) ? path_entry : '0;
    end

    assign enq[side].ready = !rst;

    always @(posedge clk) begin
      if (rst) begin
        store_q[side].delete();
      end else if (enq[side].valid && enq[side].ready) begin
        beat_item_t item;
        item.sop = enq[side].sop;
        item.eop = enq[side].eop;
        item.data = enq[side].data;
        item.desc = enq[side].desc;
        item.desc.out_adp = adp_t'(8);
        item.desc.out_hopid = AdpHopId;
        store_q[side].push_back(item);
      end
    end

    // The far side's output buffer
    always @(posedge clk) begin
      if (rst) room[Far] = tx_buf_beats(Far == 0 ? BuildHost : BuildDevice, 8);
      else if (egr[Far].room_ret) room[Far]++;
    end

    always @(negedge clk) begin
      egr[Far].valid = 1'b0;
      egr[Far].sop = 1'b0;
      egr[Far].eop = 1'b0;
      egr[Far].poison = 1'b0;
      if (!rst && store_q[side].size() > 0 && room[Far] > 0) begin
        beat_item_t item;
        item = store_q[side].pop_front();
        room[Far]--;
        egr[Far].valid = 1'b1;
        egr[Far].sop   = item.sop;
        egr[Far].eop   = item.eop;
        egr[Far].data  = item.data;
        egr[Far].desc  = item.desc;
        if (item.sop) forwarded[side]++;
      end
    end

    initial begin
      egr[side].debit_valid = 1'b0;
      egr[side].debit_hopid = '0;
      egr[side].refund_valid = 1'b0;
      egr[side].refund_hopid = '0;
      egr[side].data = '0;
      egr[side].desc = '0;
    end

    // port pins
    assign pcie[side].ei_in = ei_in[side];
    assign pcie[side].perst_n_in = perst_n_in[side];
    assign ei_out[side] = pcie[side].ei_out;
    assign perst_n_out[side] = pcie[side].perst_n_out;

    initial begin
      pcie[side].in_valid = 1'b0;
      pcie[side].in_sop = 1'b0;
      pcie[side].in_eop = 1'b0;
      pcie[side].in_kind = 1'b0;
      pcie[side].in_len = '0;
      pcie[side].in_data = '0;
      pcie[side].in_last = '0;
      pcie[side].in_nullify = 1'b0;
      pcie[side].os_in_valid = 1'b0;
      pcie[side].os_in_data = '0;
      pcie[side].ltssm = '0;
      pcie[side].link_up = 1'b1;
    end

    always @(posedge clk) begin
      if (rst) nopath[side] <= 0;
      else if (cnt[side].err_inc[ErrNoPath]) nopath[side] <= nopath[side] + 1;
    end
  end

  // The far port's state as the near port should see it
  function automatic bit far_state_seen(input int side);
    int far;
    far = 1 - side;
    if (ei_out[side] !== ei_in[far]) return 1'b0;
    if (side == 1 && perst_n_out[1] !== perst_n_in[0]) return 1'b0;
    return 1'b1;
  endfunction

  // Wait up to limit cycles for the near port to show the far port's state
  task automatic wait_far_state(input int side, input int limit, input string what);
    int waited;
    waited = 0;
    while (!far_state_seen(
        side
    ) && waited < limit) begin
      @(negedge clk);
      waited++;
    end
    check(far_state_seen(side), $sformatf(
          "%s: after %0d cycles ei_out %0b (far ei_in %0b), perst_n_out %0b",
          what,
          waited,
          ei_out[side],
          ei_in[1-side],
          perst_n_out[side]
          ));
    if (far_state_seen(side)) $display("%s: far state seen after %0d cycles", what, waited);
  endtask

  task automatic reset_pair();
    rst = 1'b1;
    foreach (ctl[side]) ctl[side] = '0;
    repeat (5) @(negedge clk);
    rst = 1'b0;
    repeat (5) @(negedge clk);
  endtask

  // One side's PE is set first, so its activation packets reach the other
  // side with PE clear and are dropped. The late side must still see the
  // early side's state within one repeat period.
  task automatic late_pe(input int early);
    int late;
    int dropped;
    string name;
    late = 1 - early;
    name = (early == 0) ? "host first" : "device first";
    reset_pair();
    ei_in[0] = 1'b0;
    ei_in[1] = 1'b0;
    perst_n_in[0] = 1'b1;
    repeat (10) @(negedge clk);
    dropped = nopath[late];
    ctl[early].pe = 1'b1;
    repeat (300) @(negedge clk);
    check(nopath[late] > dropped, $sformatf(
          "%s: the early side's activation packets were not dropped at the late side", name));
    check(ei_out[late] === 1'b1, $sformatf("%s: ei_out low with PE clear", name));
    ctl[late].pe = 1'b1;
    wait_far_state(early, Latency, $sformatf("%s, early side", name));
    wait_far_state(late, Recovery, $sformatf("%s, late side", name));

    // then a change each way goes through at once
    for (int round = 0; round < 4; round++) begin
      int side;
      side = round % 2;
      ei_in[side] = !ei_in[side];
      if (side == 0) perst_n_in[0] = !perst_n_in[0];
      wait_far_state(1 - side, Latency, $sformatf("%s, change %0d", name, round));
    end
  endtask

  initial begin
    adp_up = '0;
    adp_up[OutAdp] = 1'b1;
    path_entry = '0;
    path_entry.dw0.out_adapter = adp_field_t'(OutAdp);
    path_entry.dw0.out_hopid = AdpHopId;
    path_entry.dw1.valid = 1'b1;
    ei_in = '{1'b1, 1'b1};
    perst_n_in = '{1'b1, 1'b1};

    late_pe(0);
    late_pe(1);

    check(forwarded[0] > 0 && forwarded[1] > 0, "no packet crossed between the adapters");
    if (checks > 0 && errors == 0) $display("TEST PASSED (%0d checks)", checks);
    else $display("TEST FAILED (%0d checks, %0d errors)", checks, errors);
    $finish;
  end

endmodule
