// Allocation change at a lane store while the reader still holds packets of
// the path. The lane ingress sends SET(h, new allocation) once flush_busy has
// stayed low for its settle cycles, so the partner may then send up to the
// new allocation less what it still has outstanding, and every such packet
// must be classified as dedicated. The held packets may sit above the old
// allocation in the shared pool (+old_ise=1).
module tb_buf_setup;

  import hu_pkg::*;
  import hu_own_pkg::*;
  import hu_build_pkg::*;

  localparam build_e Build = BuildHost;
  localparam int unsigned Adp = 1;
  localparam int unsigned Watchdog = 20000;
  localparam hopid_t Hop = hopid_t'(20);
  int unsigned old_credits = 2;
  int unsigned new_credits = 8;
  int unsigned held = 1;
  bit old_ise = 1'b0;

  // cycles from a path event to the SET on crec_out at the lane ingress:
  // three settle cycles, the registered settled flag, the pick and the record
  // register
  localparam int unsigned SetLag = 6;

  logic clk = 1'b0;
  logic rst = 1'b1;
  logic clear = 1'b0;

  always #5 clk = ~clk;

  hu_enq_if enq ();
  hu_enqev_if enqev ();
  hu_deq_if deq ();
  hu_pkt_if rd ();
  hu_pathev_if pathev ();
  hu_cret_if cret ();
  hu_cnt_if cnt ();
  logic buf_empty;

  hu_buf #(
      .Build(Build),
      .Adp  (Adp)
  ) dut (
      .clk   (clk),
      .rst   (rst),
      .clear (clear),
      .enq   (enq),
      .enqev (enqev),
      .deq   (deq),
      .rd    (rd),
      .pathev(pathev),
      .cret  (cret),
      .cnt   (cnt),
      .empty (buf_empty)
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

  // Events and counts of the buffer
  int unsigned events = 0;
  int unsigned overflows = 0;
  int unsigned granted = 0;

  always @(posedge clk) begin
    if (!rst) begin
      if (enqev.valid && enqev.in_hopid == Hop) events++;
      if (cnt.err_inc[ErrOverflow]) overflows++;
      if (deq.resp_valid && deq.resp_grant) granted++;
    end
  end

  path_entry_t entry;

  function automatic path_entry_t make_entry(input int credits, input bit ise);
    path_entry_t e;
    e = '0;
    e.dw0.out_adapter = adp_field_t'(3);
    e.dw0.out_hopid = Hop;
    e.dw0.credits = 7'(credits);
    e.dw1.valid = 1'b1;
    e.dw1.ise = ise;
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

  // One lane packet of len bytes without a head DW, beats back to back
  task automatic lane_packet(input int len);
    int beats;
    beats = (len + 31) / 32;
    for (int b = 0; b < beats; b++) begin
      enq.valid = 1'b1;
      enq.sop = (b == 0);
      enq.eop = (b == beats - 1);
      enq.poison = 1'b0;
      enq.data = {8{32'(b)}};
      enq.desc = '0;
      enq.desc.len = len_t'(len);
      enq.desc.in_adp = adp_t'(Adp);
      enq.desc.in_hopid = Hop;
      enq.desc.out_adp = adp_t'(3);
      enq.desc.out_hopid = Hop;
      @(negedge clk);
    end
    enq.valid = 1'b0;
    enq.sop   = 1'b0;
    enq.eop   = 1'b0;
  endtask

  task automatic request();
    deq.req_valid  = 1'b1;
    deq.req_queue  = Hop;
    deq.req_egress = adp_t'(3);
    @(negedge clk);
    while (!deq.req_ready) @(negedge clk);
    deq.req_valid = 1'b0;
    while (!deq.resp_valid) @(negedge clk);
    @(negedge clk);
  endtask

  int flush_low_at;
  int unsigned sent;
  int unsigned asked;

  initial begin
    void'($value$plusargs("old_credits=%d", old_credits));
    void'($value$plusargs("new_credits=%d", new_credits));
    void'($value$plusargs("held=%d", held));
    void'($value$plusargs("old_ise=%d", old_ise));
    if (held < 1 || held > 3 || new_credits < held)
      $fatal(1, "held must be 1 to 3 and within the new allocation");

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
    rd.ready = 1'b0;
    cret.occ_req = 1'b0;
    cret.occ_hopid = '0;
    cret.rec_valid = 1'b0;
    cret.rec = '0;

    repeat (4) @(negedge clk);
    rst = 1'b0;
    path_event(make_entry(old_credits, old_ise));
    repeat (6) @(negedge clk);

    // 256-byte packets granted to the crossbar, whose reader output is not
    // taken, so the reader keeps the first and the grant queue the others
    for (int k = 0; k < held; k++) lane_packet(256);
    repeat (4) @(negedge clk);
    for (int k = 0; k < held; k++) request();
    repeat (10) @(negedge clk);
    check(events == held, $sformatf("%0d of %0d packets enqueued before the change", events,
                                    held));
    check(granted == held, $sformatf("%0d grants for the %0d packets asked for", granted, held));
    check(rd.valid, "the reader shows no beat of the granted packet");

    // Allocation raised: a removal and setup in one event
    path_event(make_entry(new_credits, 1'b0));
    flush_low_at = -1;
    for (int i = 0; i < 40 && flush_low_at < 0; i++) begin
      @(negedge clk);
      if (!cret.flush_busy && i > 2) flush_low_at = int'(cycle);
    end
    check(flush_low_at >= 0, "flush_busy never fell after the event");
    repeat (SetLag) @(negedge clk);

    // The partner holds the new allocation less the packets it has not had
    // back
    sent = new_credits - held;
    for (int k = 0; k < sent; k++) lane_packet(16);
    repeat (20) @(negedge clk);
    $display("after the allocation change: %0d of %0d packets enqueued, %0d overflow drops",
             events - held, sent, overflows);
    check(overflows == 0, $sformatf(
          "%0d packets within the new allocation dropped as Overflow", overflows));
    check(events == held + sent, $sformatf("%0d of %0d packets enqueued in all", events,
                                           held + sent));

    // Drain everything, after which no cell may be left held or shared
    rd.ready = 1'b1;
    asked = 0;
    while (granted < events && asked < 4 * new_credits) begin
      request();
      asked++;
    end
    repeat (100) @(negedge clk);
    check(granted == events, $sformatf("%0d of %0d packets granted in the drain", granted, events));
    check(buf_empty, "the store is not empty after the drain");

    if (checks > 0 && errors == 0) $display("TEST PASSED (%0d checks)", checks);
    else $display("TEST FAILED (%0d checks, %0d errors)", checks, errors);
    $finish;
  end

endmodule
