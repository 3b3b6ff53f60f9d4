// Per-path cell limit at a protocol store: a path without Path Credits
// Allocated holds the input back while cells are free, HopID 0 is limited
// only by the free cells, and a path given a cell moves on.
module tb_buf_pca;

  import hu_pkg::*;
  import hu_own_pkg::*;
  import hu_build_pkg::*;

  localparam build_e Build = BuildHost;
  localparam int unsigned Adp = 6;
  localparam int unsigned Cells = buf_cells(Build, Adp);
  localparam int unsigned Watchdog = 20000;
  localparam int unsigned HoldCycles = 300;
  localparam hopid_t HopNone = hopid_t'(8);
  localparam hopid_t HopTwo = hopid_t'(9);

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

  // enqueue events by input HopID
  int unsigned events[NumHopIds];

  always @(posedge clk) begin
    if (!rst && enqev.valid) events[enqev.in_hopid]++;
  end

  path_entry_t paths[NumHopIds];

  task automatic set_path(input hopid_t h, input int credits);
    path_entry_t e;
    e = '0;
    e.dw0.out_adapter = adp_field_t'(1);
    e.dw0.out_hopid = h;
    e.dw0.credits = 7'(credits);
    e.dw1.valid = 1'b1;
    e.dw1.priority_ = 3'd4;
    @(negedge clk);
    pathev.valid = 1'b1;
    pathev.hopid = h;
    pathev.old_entry = paths[h];
    pathev.new_entry = e;
    paths[h] = e;
    @(negedge clk);
    pathev.valid = 1'b0;
  endtask

  // One-beat packets, offered back to back; a packet that is not taken
  // stays offered.
  hopid_t offer_q[$];
  int unsigned accepted = 0;

  always @(negedge clk) begin
    if (!rst) begin
      if (enq.valid && enq.ready && offer_q.size() != 0) begin
        void'(offer_q.pop_front());
        accepted++;
      end
      enq.valid = (offer_q.size() != 0);
      enq.sop = 1'b1;
      enq.eop = 1'b1;
      enq.poison = 1'b0;
      enq.data = '0;
      enq.desc = '0;
      if (offer_q.size() != 0) begin
        enq.desc.len = len_t'(16);
        enq.desc.in_adp = adp_t'(Adp);
        enq.desc.in_hopid = offer_q[0];
        enq.desc.out_adp = adp_t'(1);
        enq.desc.out_hopid = offer_q[0];
      end
    end
  end

  initial begin
    for (int h = 0; h < NumHopIds; h++) begin
      paths[h]  = '0;
      events[h] = 0;
    end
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
    set_path(HopNone, 0);
    set_path(HopTwo, 2);
    repeat (4) @(negedge clk);
    check(buf_empty, "store not empty after reset");

    // HopID 0 needs only a free cell, although its entry has no allocation
    repeat (3) offer_q.push_back('0);
    repeat (30) @(negedge clk);
    check(events[0] == 3, $sformatf("%0d of 3 HopID 0 packets enqueued", events[0]));

    // HopID 9 stops at its two cells
    repeat (4) offer_q.push_back(HopTwo);
    repeat (30) @(negedge clk);
    check(events[HopTwo] == 2, $sformatf("HopID 9 holds %0d packets with 2 cells", events[HopTwo]));
    check(!buf_empty, "empty flag high with packets stored");

    // HopID 8 has no cell, so the input stays held while cells are free
    offer_q.delete();
    enq.valid = 1'b0;
    rst = 1'b1;
    @(negedge clk);
    rst = 1'b0;
    for (int h = 0; h < NumHopIds; h++) begin
      paths[h]  = '0;
      events[h] = 0;
    end
    accepted = 0;
    set_path(HopNone, 0);
    repeat (4) @(negedge clk);
    repeat (4) offer_q.push_back(HopNone);
    for (int i = 0; i < HoldCycles; i++) begin
      @(negedge clk);
      if (i > 10) check(!enq.ready, "input not held for a path with no cell");
    end
    check(events[HopNone] == 0, "packet enqueued on a path with no cell");
    check(accepted <= 2, $sformatf("%0d beats taken past the held packet", accepted));
    check(Cells > 4, "store too small for the test");

    // one cell lets the packets through one at a time, as the queue is read
    set_path(HopNone, 1);
    repeat (30) @(negedge clk);
    check(events[HopNone] == 1, $sformatf(
          "%0d packets enqueued after the path got one cell", events[HopNone]));

    $display("HopID 0 %0d, HopID 8 %0d, HopID 9 %0d enqueued", events[0], events[HopNone],
             events[HopTwo]);
    if (checks > 0 && errors == 0) $display("TEST PASSED (%0d checks)", checks);
    else $display("TEST FAILED (%0d checks, %0d errors)", checks, errors);
    $finish;
  end

endmodule
