// Output HopID rewrite of a loaded path. A first beat that reaches the
// buffer up to two cycles after the path change event was looked up on the
// old entry, so it must end as NoPath at this adapter, and no enqueue event
// of the old Output HopID may follow the cycle after the event's register.
module tb_buf_rewrite #(
    parameter int unsigned Adp = 1
);

  import hu_pkg::*;
  import hu_own_pkg::*;
  import hu_build_pkg::*;

  localparam build_e Build = BuildHost;
  localparam bit IsLane = (adp_role(Build, Adp) == RoleLane0);
  localparam int unsigned Watchdog = 20000;
  localparam hopid_t OldOut = hopid_t'(40);
  localparam hopid_t NewOut = hopid_t'(41);
  localparam adp_t OutAdp = adp_t'(3);
  // a first beat offered this many cycles after the event or fewer was
  // looked up on the old entry
  localparam int LookupLag = 2;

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
  int cycle = 0;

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

  // Counts of the buffer, per HopID under test
  int event_cycle;
  hopid_t hop;
  int nopath = 0;
  int old_events = 0;
  int late_old_events = 0;
  int new_events = 0;

  always @(posedge clk) begin
    if (!rst) begin
      if (cnt.err_inc[ErrNoPath]) nopath++;
      if (enqev.valid && enqev.in_hopid == hop && enqev.out_hopid == OldOut) begin
        old_events++;
        // the crossbar drops a stray count of the removed queue up to here
        if (cycle > event_cycle + 1) late_old_events++;
      end
      if (enqev.valid && enqev.in_hopid == hop && enqev.out_hopid == NewOut) new_events++;
    end
  end

  function automatic path_entry_t make_entry(input hopid_t out, input int credits);
    path_entry_t e;
    e = '0;
    e.dw0.out_adapter = adp_field_t'(OutAdp);
    e.dw0.out_hopid = out;
    e.dw0.credits = 7'(credits);
    e.dw1.valid = 1'b1;
    e.dw1.priority_ = 3'd2;
    return e;
  endfunction

  // Drives the event in the current cycle, which becomes event_cycle
  task automatic path_event(input path_entry_t o, input path_entry_t n);
    pathev.valid = 1'b1;
    pathev.hopid = hop;
    pathev.old_entry = o;
    pathev.new_entry = n;
    event_cycle = cycle;
    @(negedge clk);
    pathev.valid = 1'b0;
  endtask

  // One-beat packet, offered in the current cycle and held until taken
  task automatic offer(input hopid_t out);
    bit taken;
    enq.valid = 1'b1;
    enq.sop = 1'b1;
    enq.eop = 1'b1;
    enq.poison = 1'b0;
    enq.data = {8{32'hC0DE_0000 | 32'(out)}};
    enq.desc = '0;
    enq.desc.len = len_t'(16);
    enq.desc.in_adp = adp_t'(Adp);
    enq.desc.in_hopid = hop;
    enq.desc.out_adp = OutAdp;
    enq.desc.out_hopid = out;
    taken = 1'b0;
    for (int wait_cycles = 0; wait_cycles < 100 && !taken; wait_cycles++) begin
      taken = enq.ready;
      @(negedge clk);
    end
    check(taken, "an offered packet was never taken");
    enq.valid = 1'b0;
    enq.sop   = 1'b0;
    enq.eop   = 1'b0;
  endtask

  task automatic setup(input int credits);
    path_event('0, make_entry(OldOut, credits));
    repeat (6) @(negedge clk);
  endtask

  // Counts at the start of a case
  int nopath_base;
  int old_base;
  int new_base;

  task automatic case_start();
    nopath_base = nopath;
    old_base = old_events;
    new_base = new_events;
  endtask

  // Case 1: one packet offered at each offset from the event, on a HopID of
  // its own. The lookup a producer makes is two cycles ahead of the beat.
  task automatic offset_case(input int offset);
    int removed;
    hop = hopid_t'(10 + offset + 4);
    setup(8);
    case_start();
    removed = (offset <= LookupLag) ? 1 : 0;
    event_cycle = cycle + 4;
    fork
      begin
        repeat (4) @(negedge clk);
        path_event(make_entry(OldOut, 8), make_entry(NewOut, 8));
      end
      begin
        repeat (4 + offset) @(negedge clk);
        offer((offset <= LookupLag) ? OldOut : NewOut);
      end
    join
    repeat (40) @(negedge clk);
    $display("offset %0d: NoPath %0d, old events %0d (%0d late), new events %0d", offset,
             nopath - nopath_base, old_events - old_base, late_old_events, new_events - new_base);
    check(nopath - nopath_base == removed, $sformatf(
          "offset %0d: %0d NoPath counts, expected %0d", offset, nopath - nopath_base, removed));
    check(new_events - new_base == 1 - removed, $sformatf(
          "offset %0d: %0d events of the new path, expected %0d",
          offset,
          new_events - new_base,
          1 - removed
          ));
  endtask

  // Case 2 (protocol store): the path holds one packet at its allocation of
  // one, and two more wait in the input FIFO when the path is rewritten. All
  // three were looked up on the old entry.
  task automatic stall_case();
    hop = hopid_t'(30);
    setup(1);
    case_start();
    event_cycle = Watchdog;
    offer(OldOut);
    repeat (6) @(negedge clk);
    check(old_events - old_base == 1, "the first packet was not enqueued");
    offer(OldOut);
    offer(OldOut);
    repeat (4) @(negedge clk);
    check(!enq.ready, "the input FIFO does not hold the two waiting packets");
    path_event(make_entry(OldOut, 1), make_entry(NewOut, 1));
    repeat (2) @(negedge clk);
    offer(NewOut);
    repeat (60) @(negedge clk);
    $display("stall: NoPath %0d, old events %0d (%0d late), new events %0d", nopath - nopath_base,
             old_events - old_base, late_old_events, new_events - new_base);
    check(nopath - nopath_base == 3, $sformatf(
          "%0d NoPath counts for the three packets of the old entry", nopath - nopath_base));
    check(old_events - old_base == 1, $sformatf(
          "%0d events of the old path, expected the first packet's only", old_events - old_base));
    check(new_events - new_base == 1, "the packet of the new entry was not enqueued");
  endtask

  initial begin
    hop = '0;
    event_cycle = 0;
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
    cret.occ_req = 1'b0;
    cret.occ_hopid = '0;
    cret.rec_valid = 1'b0;
    cret.rec = '0;

    repeat (4) @(negedge clk);
    rst = 1'b0;
    repeat (2) @(negedge clk);

    for (int offset = -2; offset <= 4; offset++) offset_case(offset);
    if (!IsLane) stall_case();
    check(late_old_events == 0, $sformatf(
          "%0d enqueue events of the old Output HopID after the crossbar's window", late_old_events
          ));

    if (checks > 0 && errors == 0) $display("TEST PASSED (%0d checks)", checks);
    else $display("TEST FAILED (%0d checks, %0d errors)", checks, errors);
    $finish;
  end

endmodule

module tb_buf_rewrite_lane;
  tb_buf_rewrite #(.Adp(1)) u_tb ();
endmodule

module tb_buf_rewrite_proto;
  tb_buf_rewrite #(.Adp(6)) u_tb ();
endmodule
