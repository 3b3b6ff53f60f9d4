// Receive ring BUSY while a descriptor read is outstanding. The host memory
// here holds every read response until the test lets it go.
module hu_hia_tb_busy;
  import hu_pkg::*;
  import hu_own_pkg::*;

  localparam bit [11:0] RCtrl = 12'h004;
  localparam bit [11:0] RRxBaseLo = 12'h040;
  localparam bit [11:0] RRxBaseHi = 12'h044;
  localparam bit [11:0] RRxSize = 12'h048;
  localparam bit [11:0] RRxProd = 12'h04C;
  localparam bit [11:0] RRxCons = 12'h050;

  localparam int RxEn = 1;
  localparam int RxBusy = 9;
  localparam int RxRun = 17;

  localparam longint unsigned RxBase = 64'h0000_0001_8000_0040;
  localparam int RxSize = 8;
  localparam int Rounds = 6;
  localparam int IdleLimit = 200;
  localparam longint unsigned Watchdog = 200_000;

  logic clk = 1'b0;
  logic rst = 1'b1;
  logic clear = 1'b0;
  logic irq;
  logic idle;
  longint unsigned cycles = 0;
  int unsigned checks = 0;
  int unsigned errors = 0;

  always #5 clk = ~clk;

  hu_axi_if axi ();
  hu_axil_if axil ();
  hu_lookup_if lookup ();
  hu_enq_if enq ();
  hu_egr_if egr ();
  hu_cnt_if cnt ();

  hu_hia #(
      .Build(hu_build_pkg::BuildHost),
      .Adp  (5)
  ) u_dut (
      .clk   (clk),
      .rst   (rst),
      .clear (clear),
      .axi   (axi),
      .axil  (axil),
      .irq   (irq),
      .asleep(1'b0),
      .idle  (idle),
      .lookup(lookup),
      .enq   (enq),
      .egr   (egr),
      .cnt   (cnt)
  );

  always @(posedge clk) begin
    cycles <= cycles + 1;
    if (cycles > Watchdog) $fatal(1, "watchdog: no finish after %0d cycles", cycles);
  end

  function automatic void check(input bit ok, input string what);
    checks++;
    if (!ok) begin
      errors++;
      $error("%s", what);
    end
  endfunction

  // Router stubs: no packets in either direction
  always @(posedge clk) begin
    lookup.valid <= !rst && lookup.req;
    lookup.entry <= '0;
    enq.ready <= 1'b1;
  end

  initial begin
    egr.valid = 1'b0;
    egr.sop = 1'b0;
    egr.eop = 1'b0;
    egr.poison = 1'b0;
    egr.data = '0;
    egr.desc = '0;
    egr.debit_valid = 1'b0;
    egr.debit_hopid = '0;
    egr.refund_valid = 1'b0;
    egr.refund_hopid = '0;
  end

  // Host memory: reads wait in a queue until release is set
  typedef struct {
    logic [3:0] id;
    int         beats;
  } read_t;

  read_t reads[$];
  int unsigned reads_taken = 0;
  bit release_reads = 1'b0;

  always @(posedge clk) begin
    axi.arready <= !rst;
    axi.awready <= !rst;
    axi.wready  <= !rst;
    axi.bvalid  <= 1'b0;
    if (!rst && axi.arvalid && axi.arready) begin
      reads.push_back('{id: axi.arid, beats: int'(axi.arlen) + 1});
      reads_taken++;
    end
    if (!rst && axi.awvalid && axi.awready) check(1'b0, "write issued with no packet to receive");
  end

  initial begin
    axi.rvalid = 1'b0;
    axi.rid    = '0;
    axi.rdata  = '0;
    axi.rresp  = 2'b00;
    axi.rlast  = 1'b0;
    forever begin
      @(posedge clk);
      if (!rst && release_reads && reads.size() > 0) begin
        for (int b = 0; b < reads[0].beats; b++) begin
          axi.rvalid <= 1'b1;
          axi.rid    <= reads[0].id;
          axi.rlast  <= (b == reads[0].beats - 1);
          do @(posedge clk); while (!axi.rready);
        end
        axi.rvalid <= 1'b0;
        axi.rlast  <= 1'b0;
        void'(reads.pop_front());
      end
    end
  end

  task automatic axil_write(input bit [11:0] addr, input bit [31:0] data);
    axil.awvalid <= 1'b1;
    axil.awaddr  <= addr;
    axil.wvalid  <= 1'b1;
    axil.wdata   <= data;
    axil.wstrb   <= 4'hF;
    do @(posedge clk); while (!(axil.awready && axil.wready));
    axil.awvalid <= 1'b0;
    axil.wvalid  <= 1'b0;
    axil.bready  <= 1'b1;
    do @(posedge clk); while (!axil.bvalid);
    axil.bready <= 1'b0;
  endtask

  task automatic axil_read(input bit [11:0] addr, output bit [31:0] data);
    axil.arvalid <= 1'b1;
    axil.araddr  <= addr;
    do @(posedge clk); while (!axil.arready);
    axil.arvalid <= 1'b0;
    axil.rready  <= 1'b1;
    do @(posedge clk); while (!axil.rvalid);
    data = axil.rdata;
    axil.rready <= 1'b0;
  endtask

  task automatic wait_idle(input string where);
    bit [31:0] ctrl;
    int waited;
    waited = 0;
    do begin
      axil_read(RCtrl, ctrl);
      waited++;
    end while (ctrl[RxBusy] && waited < IdleLimit);
    check(!ctrl[RxBusy], $sformatf("RX_BUSY still set %s", where));
  endtask

  initial begin
    bit [31:0] value;
    int cons;
    axil.awvalid = 1'b0;
    axil.wvalid  = 1'b0;
    axil.bready  = 1'b0;
    axil.arvalid = 1'b0;
    axil.rready  = 1'b0;
    repeat (5) @(posedge clk);
    rst <= 1'b0;
    @(posedge clk);

    axil_write(RRxBaseLo, RxBase[31:0]);
    axil_write(RRxBaseHi, RxBase[63:32]);
    axil_write(RRxSize, RxSize);
    cons = 0;

    for (int round = 0; round < Rounds; round++) begin
      int unsigned taken;
      int next;

      // Post one descriptor and start the ring; its read stays outstanding
      release_reads = 1'b0;
      axil_write(RRxCons, cons);
      axil_write(RRxProd, (cons + 1) % RxSize);
      taken = reads_taken;
      axil_write(RCtrl, 32'(1) << RxEn);
      while (reads_taken == taken) @(posedge clk);
      repeat ($urandom_range(0, 8)) @(posedge clk);

      axil_read(RCtrl, value);
      check(value[RxRun], $sformatf("round %0d: RX_RUN clear after enable", round));
      check(value[RxBusy], $sformatf(
            "round %0d: RX_BUSY clear with a descriptor read outstanding", round));

      // Stopped but still busy, so CONS ignores a write
      axil_write(RCtrl, 32'd0);
      axil_read(RCtrl, value);
      check(value[RxBusy], $sformatf(
            "round %0d: RX_BUSY clear after disable with a descriptor read outstanding", round));
      next = (cons + 3) % RxSize;
      axil_write(RRxCons, next);
      axil_read(RRxCons, value);
      check(value[15:0] == 16'(cons), $sformatf(
            "round %0d: CONS %0d taken while the ring was busy (expected %0d)",
            round,
            value[15:0],
            cons
            ));

      // The read completes, the prefetched descriptor is dropped, and the
      // idle ring takes the write
      release_reads = 1'b1;
      wait_idle($sformatf("in round %0d after the read completed", round));
      check(reads.size() == 0, $sformatf("round %0d: read left unanswered", round));
      axil_write(RRxCons, next);
      axil_read(RRxCons, value);
      check(
          value[15:0] == 16'(next), $sformatf(
          "round %0d: CONS reads %0d after a write of %0d on an idle ring", round, value[15:0], next
          ));
      cons = next;
    end

    repeat (20) @(posedge clk);
    if (errors == 0 && checks > 0) $display("TEST PASSED busy: %0d checks", checks);
    else $display("TEST FAILED busy: %0d errors in %0d checks", errors, checks);
    $finish;
  end

endmodule
