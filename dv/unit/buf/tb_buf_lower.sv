// Allocation cut under traffic, with the lane store and the receiver's credit
// records together and a partner sender that spends every credit it is
// given. The partner fills path 10 at its old allocation, the path is set up
// again with a lower one, and the flush returns the cells by ADD before the
// SET goes out, so the partner sends up to its old allocation again. Every
// packet it sends is within its credit and must be taken, and after the
// drain its credits must stand at the new allocation.
module tb_buf_lower;

  import hu_pkg::*;
  import hu_own_pkg::*;
  import hu_build_pkg::*;
  import hu_ref_pkg::*;

  localparam build_e Build = BuildHost;
  localparam int unsigned Adp = 1;
  localparam int unsigned Watchdog = 20000;
  localparam hopid_t Hop = hopid_t'(10);
  localparam adp_t OutAdp = adp_t'(3);

  int unsigned old_credits = 8;
  int unsigned new_credits = 1;
  int unsigned total = 30;
  int unsigned first = 30;
  int unsigned latency = 3;
  int unsigned rewrites = 1;
  int unsigned spacing = 3;

  logic clk = 1'b0;
  logic rst = 1'b1;

  always #5 clk = ~clk;

  hu_enq_if enq ();
  hu_enqev_if enqev ();
  hu_deq_if deq ();
  hu_pkt_if rd ();
  hu_pathev_if pathev ();
  hu_pathev_if pathev_q ();
  hu_cret_if cret ();
  hu_cnt_if cnt ();
  hu_link_if link ();
  hu_crec_if crec ();
  logic buf_empty;

  hu_buf #(
      .Build(Build),
      .Adp  (Adp)
  ) dut (
      .clk   (clk),
      .rst   (rst),
      .clear (1'b0),
      .enq   (enq),
      .enqev (enqev),
      .deq   (deq),
      .rd    (rd),
      .pathev(pathev),
      .cret  (cret),
      .cnt   (cnt),
      .empty (buf_empty)
  );

  // The lane ingress registers the path event before its credit unit
  always_ff @(posedge clk) begin
    pathev_q.valid <= !rst && pathev.valid;
    pathev_q.hopid <= pathev.hopid;
    pathev_q.old_entry <= pathev.old_entry;
    pathev_q.new_entry <= pathev.new_entry;
  end

  hu_lane_rx_credit #(
      .Build(Build),
      .Adp  (Adp)
  ) u_credit (
      .clk           (clk),
      .rst           (rst),
      .clear         (1'b0),
      .link          (link),
      .pathev        (pathev_q),
      .cret          (cret),
      .crec          (crec),
      .own_drop_valid(1'b0),
      .own_drop_hopid('0)
  );

  int unsigned checks = 0;
  int unsigned errors = 0;
  int unsigned cycle = 0;

  task automatic check(input bit ok, input string what);
    checks++;
    if (!ok) begin
      errors++;
      $error("cycle %0d: %s", cycle, what);
    end
  endtask

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > Watchdog) $fatal(1, "watchdog: no end after %0d cycles", cycle);
  end

  // Counts of the store
  int unsigned taken = 0;
  int unsigned overflows = 0;
  int unsigned nopaths = 0;
  int unsigned dropped = 0;
  int unsigned flushed = 0;
  int unsigned granted = 0;

  always @(posedge clk) begin
    if (!rst) begin
      if (enqev.valid && enqev.in_hopid == Hop) taken++;
      if (cnt.err_inc[ErrOverflow]) overflows++;
      if (cnt.err_inc[ErrNoPath]) nopaths++;
      if (cret.drop_valid) dropped++;
      if (cret.flush_valid) flushed++;
      if (deq.resp_valid && deq.resp_grant) granted++;
    end
  end

  //--------------------------------------------------------------------------
  // Partner: records reach it and its packets reach the store after the link
  // latency, one packet of one beat a cycle

  ref_credit_tx partner = new("partner");

  typedef struct {
    int unsigned due;
    bit [25:0]   rec;
  } timed_rec_t;

  timed_rec_t  rec_line            [$];
  int unsigned pkt_line            [$];
  int unsigned waiting = 0;
  int unsigned sent = 0;
  bit          partner_send = 1'b1;

  // Rewrite window: from the rewrite until the partner applies the SET of the
  // new allocation, and what it sends within it
  bit          in_window = 1'b0;
  int unsigned window_sent = 0;
  int unsigned window_most = 0;
  int unsigned sets_seen = 0;

  always @(negedge clk) begin
    if (crec.valid) rec_line.push_back('{due: cycle + latency, rec: crec.rec});
    while (rec_line.size() != 0 && rec_line[0].due <= cycle) begin
      bit [25:0] r;
      r = rec_line.pop_front().rec;
      partner.apply(r);
      if (r[25:23] == RecSet && r[22:16] == 7'(Hop)) begin
        sets_seen++;
        if (in_window && r[15:8] == 8'(new_credits)) begin
          in_window = 1'b0;
          if (window_sent > window_most) window_most = window_sent;
        end
      end
    end

    if (partner_send && waiting != 0 && partner.can_send(int'(Hop), 1'b0)) begin
      partner.debit(int'(Hop));
      pkt_line.push_back(cycle + latency);
      waiting--;
      sent++;
      if (in_window) window_sent++;
    end

    enq.valid = 1'b0;
    enq.sop   = 1'b0;
    enq.eop   = 1'b0;
    if (pkt_line.size() != 0 && pkt_line[0] <= cycle) begin
      void'(pkt_line.pop_front());
      enq.valid = 1'b1;
      enq.sop = 1'b1;
      enq.eop = 1'b1;
      enq.poison = 1'b0;
      enq.data = {8{sent}};
      enq.desc = '0;
      enq.desc.len = len_t'(16);
      enq.desc.in_adp = adp_t'(Adp);
      enq.desc.in_hopid = Hop;
      enq.desc.out_adp = OutAdp;
      enq.desc.out_hopid = Hop;
    end
  end

  //--------------------------------------------------------------------------
  // Connection manager and crossbar side

  path_entry_t entry;

  function automatic path_entry_t make_entry(input int credits);
    path_entry_t e;
    e = '0;
    e.dw0.out_adapter = adp_field_t'(OutAdp);
    e.dw0.out_hopid = Hop;
    e.dw0.credits = 7'(credits);
    e.dw1.valid = 1'b1;
    e.dw1.priority_ = 3'd2;
    return e;
  endfunction

  task automatic path_event(input path_entry_t e);
    @(negedge clk);
    pathev.valid = 1'b1;
    pathev.hopid = Hop;
    pathev.old_entry = entry;
    pathev.new_entry = e;
    entry = e;
    @(negedge clk);
    pathev.valid = 1'b0;
  endtask

  task automatic request();
    deq.req_valid  = 1'b1;
    deq.req_queue  = Hop;
    deq.req_egress = OutAdp;
    @(negedge clk);
    while (!deq.req_ready) @(negedge clk);
    deq.req_valid = 1'b0;
    while (!deq.resp_valid) @(negedge clk);
    @(negedge clk);
  endtask

  int unsigned idle;

  initial begin
    void'($value$plusargs("old_credits=%d", old_credits));
    void'($value$plusargs("new_credits=%d", new_credits));
    void'($value$plusargs("total=%d", total));
    void'($value$plusargs("latency=%d", latency));
    void'($value$plusargs("rewrites=%d", rewrites));
    void'($value$plusargs("first=%d", first));
    void'($value$plusargs("spacing=%d", spacing));
    if (first > total) first = total;
    if (new_credits >= old_credits || new_credits == 0)
      $fatal(1, "the new allocation must be lower than the old one and not zero");

    entry = '0;
    enq.valid = 1'b0;
    enq.sop = 1'b0;
    enq.eop = 1'b0;
    enq.poison = 1'b0;
    enq.data = '0;
    enq.desc = '0;
    pathev.valid = 1'b0;
    pathev.hopid = '0;
    pathev.old_entry = '0;
    pathev.new_entry = '0;
    deq.req_valid = 1'b0;
    deq.req_queue = '0;
    deq.req_egress = '0;
    rd.ready = 1'b1;
    link.up = 1'b0;
    link.recovery = 1'b0;
    link.went_down = 1'b0;
    link.came_up = 1'b0;
    link.resync = 1'b0;

    repeat (4) @(negedge clk);
    rst = 1'b0;

    // Link up and the resynchronization
    repeat (2) @(negedge clk);
    link.up = 1'b1;
    link.came_up = 1'b1;
    @(negedge clk);
    link.came_up = 1'b0;
    repeat (200) @(negedge clk);
    check(partner.synced, "partner not synced after link up");

    // Old allocation, spent as far as the partner has packets (+first below
    // the allocation leaves it unused credit). The store holds the packets,
    // because the crossbar asks for none.
    path_event(make_entry(old_credits));
    waiting = first;
    repeat (40) @(negedge clk);
    check(sent == ((first < old_credits) ? first : old_credits), $sformatf(
          "partner sent %0d of %0d at allocation %0d", sent, first, old_credits));
    check(taken == sent, $sformatf("%0d of %0d packets taken", taken, sent));

    // Cut: a removal and setup in one write, repeated with allocations in
    // between if asked for. The flush frees the old packets, and a packet
    // that arrives in the cycle of a removal is dropped as NoPath.
    for (int k = rewrites - 1; k >= 0; k--) begin
      int unsigned credits;
      credits = new_credits + k;
      if (k == 0) begin
        in_window   = 1'b1;
        window_sent = 0;
      end
      path_event(make_entry(credits));
      if (k == 0) waiting += total - first;
      repeat (spacing) @(negedge clk);
    end

    // Let the SET reach the partner and the traffic settle, with the
    // crossbar still asking for nothing
    for (int i = 0; i < 400 && in_window; i++) @(negedge clk);
    check(!in_window, "the partner never applied the SET of the new allocation");
    repeat (50) @(negedge clk);
    $display("after the cut: partner sent %0d before the SET, %0d taken, %0d Overflow drops",
             window_most, taken - flushed, overflows);
    check(window_most > new_credits, $sformatf(
          "the partner sent only %0d packets before the SET, the case was not reached", window_most
          ));
    check(overflows == 0, $sformatf("%0d packets sent within credit dropped as Overflow", overflows
          ));
    check(taken + dropped == sent, $sformatf(
          "%0d of %0d packets taken, %0d dropped", taken, sent, dropped));

    // Drain: every packet asked for until the partner has sent them all
    idle = 0;
    while (idle < 100) begin
      if (granted + flushed < taken) begin
        request();
        idle = 0;
      end else begin
        @(negedge clk);
        idle++;
      end
    end
    $display("drain: %0d sent, %0d taken, %0d granted, %0d flushed, %0d dropped, %0d Overflow",
             sent, taken, granted, flushed, dropped, overflows);
    check(sent == total && waiting == 0, $sformatf("partner sent %0d of %0d", sent, total));
    check(overflows == 0, $sformatf("%0d packets dropped as Overflow", overflows));
    check(taken + dropped == total, $sformatf(
          "%0d of %0d packets taken, %0d dropped", taken, total, dropped));
    check(nopaths == flushed + dropped, $sformatf(
          "%0d NoPath counts for %0d flushed and %0d dropped packets", nopaths, flushed, dropped));
    check(granted + flushed == taken, $sformatf(
          "%0d granted and %0d flushed of %0d taken", granted, flushed, taken));
    check(buf_empty, "the store is not empty after the drain");
    check(partner.alloc[Hop] == int'(new_credits), $sformatf(
          "partner allocation %0d, expected %0d", partner.alloc[Hop], new_credits));
    check(partner.balance_errors() == 0 && partner.errors == 0,
          "partner credits not exact after the drain");

    if (checks > 0 && errors == 0) $display("TEST PASSED (%0d checks)", checks);
    else $display("TEST FAILED (%0d checks, %0d errors)", checks, errors);
    $finish;
  end

endmodule
