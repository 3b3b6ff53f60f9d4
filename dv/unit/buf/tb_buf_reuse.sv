// A cell read to its last word is admitted again while the packet read from
// it still waits in the output register. That packet must leave with its own
// descriptor, and every later one with its own.
module tb_buf_reuse;

  import hu_pkg::*;
  import hu_own_pkg::*;
  import hu_build_pkg::*;

  localparam build_e Build = BuildHost;
  localparam int unsigned Adp = 6;
  localparam int unsigned Cells = buf_cells(Build, Adp);
  localparam int unsigned Watchdog = 20000;
  localparam hopid_t Hop = hopid_t'(9);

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

  // One-beat packets, each with its own descriptor and first DW
  function automatic pkt_desc_t desc_of(input int n);
    pkt_desc_t d;
    d = '0;
    d.pdf = 4'(n);
    d.len = len_t'(4 + 4 * (n % 7));
    d.in_adp = adp_t'(Adp);
    d.in_hopid = Hop;
    d.out_adp = adp_t'(1);
    d.out_hopid = hopid_t'(32 + n);
    return d;
  endfunction

  int unsigned enqueued = 0;

  always @(posedge clk) begin
    if (!rst && enqev.valid) enqueued++;
  end

  int offer_q[$];

  always @(negedge clk) begin
    if (!rst) begin
      if (enq.valid && enq.ready && offer_q.size() != 0) void'(offer_q.pop_front());
      enq.valid = (offer_q.size() != 0);
      enq.sop = 1'b1;
      enq.eop = 1'b1;
      enq.poison = 1'b0;
      enq.data = '0;
      enq.desc = '0;
      if (offer_q.size() != 0) begin
        enq.desc = desc_of(offer_q[0]);
        enq.data[31:0] = 32'hC0DE_0000 | 32'(offer_q[0]);
      end
    end
  end

  // Packets leaving, in order
  int unsigned left = 0;

  always @(posedge clk) begin
    if (!rst && rd.valid && rd.ready) begin
      check(rd.sop && rd.eop, $sformatf("packet %0d is not one beat", left));
      check(rd.desc == desc_of(int'(left)), $sformatf(
            "packet %0d left with the descriptor of out HopID %0d, length %0d",
            left,
            rd.desc.out_hopid,
            rd.desc.len
            ));
      check(rd.data[31:0] == (32'hC0DE_0000 | 32'(left)), $sformatf(
            "packet %0d left with first DW %08h", left, rd.data[31:0]));
      left++;
    end
  end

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
    pathev.old_entry = '0;
    pathev.new_entry = e;
    @(negedge clk);
    pathev.valid = 1'b0;
  endtask

  // One dequeue request, repeated until it is granted
  task automatic dequeue_one();
    bit granted;
    granted = 1'b0;
    while (!granted) begin
      @(negedge clk);
      deq.req_valid  = 1'b1;
      deq.req_queue  = Hop;
      deq.req_egress = adp_t'(1);
      do @(posedge clk); while (!deq.req_ready);
      @(negedge clk);
      deq.req_valid = 1'b0;
      while (!deq.resp_valid) @(negedge clk);
      granted = deq.resp_grant;
    end
  endtask

  task automatic wait_until(input string what, input int limit);
    int waited;
    waited = 0;
    while (waited < limit) begin
      @(negedge clk);
      waited++;
      case (what)
        "one free": if (dut.free_count == 1) return;
        "full": if (dut.free_count == 0) return;
        default: ;
      endcase
    end
    check(1'b0, $sformatf("store never %s after %0d cycles", what, limit));
  endtask

  initial begin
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

    repeat (4) @(negedge clk);
    rst = 1'b0;
    set_path(Hop, Cells);
    repeat (4) @(negedge clk);

    // Every cell holds a packet
    for (int n = 0; n < Cells; n++) offer_q.push_back(n);
    wait_until("full", 200);
    repeat (5) @(negedge clk);
    check(enqueued == Cells, $sformatf("%0d of %0d packets enqueued", enqueued, Cells));

    // Packet 0 is read and its cell freed, with the output held
    dequeue_one();
    wait_until("one free", 50);
    repeat (2) @(negedge clk);
    check(rd.valid && rd.sop, "packet 0 does not wait at the output");

    // The freed cell, the only one, takes packet Cells
    offer_q.push_back(Cells);
    wait_until("full", 50);
    repeat (3) @(negedge clk);
    check(enqueued == Cells + 1, $sformatf("%0d of %0d packets enqueued", enqueued, Cells + 1));
    check(left == 0, "a packet left while the output was held");

    // Every packet leaves in order with its own descriptor
    rd.ready = 1'b1;
    for (int n = 1; n <= Cells; n++) dequeue_one();
    while (left < Cells + 1 && cycle < Watchdog - 100) @(negedge clk);
    repeat (10) @(negedge clk);
    check(left == Cells + 1, $sformatf("%0d of %0d packets left", left, Cells + 1));
    check(buf_empty, "store not empty at the end");

    if (checks > 0 && errors == 0) $display("TEST PASSED (%0d checks)", checks);
    else $display("TEST FAILED (%0d checks, %0d errors)", checks, errors);
    $finish;
  end

endmodule
