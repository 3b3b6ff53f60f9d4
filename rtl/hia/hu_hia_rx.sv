// Receive ring engine of the host interface adapter. Packets from the
// crossbar wait whole in a 16-beat output buffer while posted descriptors are
// read ahead, and leave it through the head DW merge, so their payload is
// beat-aligned from byte 0. Each packet is written to the next posted buffer,
// and once its
// data writes have their responses the descriptor is written back, then
// retired in ring order, which is where CONS moves and where an error stops
// the ring.
module hu_hia_rx
  import hu_pkg::*;
  import hu_build_pkg::*;
  import hu_hia_pkg::*;
(
    input logic clk,
    input logic rst,
    input logic clear,

    // Ring registers
    input  logic      enable,
    input  axi_addr_t base,
    input  ring_idx_t size,
    input  ring_idx_t prod,
    input  ring_idx_t cons,
    output logic      run,
    output logic      busy,
    output logic      out_empty,
    output logic      cons_adv,
    output logic      done_int,
    output logic      err_valid,
    output err_src_e  err_src,
    output axi_resp_t err_resp,

    // Descriptor reads
    output logic      rdd_valid,
    input  logic      rdd_ready,
    output axi_addr_t rdd_addr,
    output beatcnt_t  rdd_beats,

    // Read data
    input logic                      r_valid,
    input logic      [AxiIdBits-1:0] r_id,
    input beat_t                     r_data,
    input axi_resp_t                 r_resp,

    // Buffer writes
    output logic      awd_valid,
    input  logic      awd_ready,
    output axi_addr_t awd_addr,
    output beatcnt_t  awd_beats,
    output logic      wd_valid,
    input  logic      wd_ready,
    output beat_t     wd_data,
    output strb_t     wd_strb,

    // Write-back
    output logic      awb_valid,
    input  logic      awb_ready,
    output axi_addr_t awb_addr,
    output beatcnt_t  awb_beats,
    output logic      wb_valid,
    input  logic      wb_ready,
    output beat_t     wb_data,
    output strb_t     wb_strb,

    // Write responses
    input logic                      b_valid,
    input logic      [AxiIdBits-1:0] b_id,
    input axi_resp_t                 b_resp,

    // From the crossbar
    hu_egr_if.egress egr
);

  localparam int unsigned SlotBits = $clog2(DescAhead + 1);
  localparam int unsigned OutBits = $clog2(TxBufBeats + 1);
  localparam int unsigned PktBits = $clog2(PktQueue + 1);
  localparam int unsigned BurstQueue = 2 * PktQueue;

  // Packet whose data is being written
  typedef struct packed {
    len_t     len;
    beatcnt_t beats;
  } wpk_t;

  // Packet or failure waiting for its write-back
  typedef struct packed {
    logic        failed;
    axi_resp_t   resp;
    axi_addr_t   desc_addr;
    logic        int_;
    logic [31:0] header;
    rx_dw5_t     info;
    logic        poison;
  } pend_t;

  typedef struct packed {
    logic      err;
    axi_resp_t resp;
  } dresp_t;

  // Output buffer beat, in either form
  typedef struct packed {
    beat_t data;
    logic  sop;
    logic  eop;
    len_t  len;
    logic  head_valid;
    dw_t   head;
  } obeat_t;

  // Write-back beat, DW4 to DW7
  typedef struct packed {
    wb_dw7_t     dw7;
    logic [31:0] dw6;
    rx_dw5_t     dw5;
    logic [31:0] dw4;
  } wb_half_t;

  // Ring state
  logic halted;
  logic xq_stop;
  logic unused_stopped;
  logic retire_pending;
  logic busy_q;
  logic start;

  // Descriptor fetch
  logic ofifo_valid;
  axi_addr_t ofifo_addr;
  logic r_desc;
  rx_post_t post_new;
  rx_dw2_t r_dw2;
  logic post_valid;
  logic post_pop;
  rx_post_t post_head;
  logic [SlotBits-1:0] post_count;
  logic [SlotBits+1:0] slots;

  // Output buffer
  logic cap_open;
  pkt_desc_t cap_desc;
  logic cap_poison;
  rx_pkt_t rec_new;
  logic rec_valid;
  logic rec_pop;
  rx_pkt_t rec_head;
  logic [OutBits-1:0] rec_count;
  obeat_t beat_new;
  logic fifo_valid;
  logic fifo_pop;
  obeat_t fifo_head;
  logic [OutBits-1:0] beat_count;
  pkt_desc_t merge_desc;
  logic merge_ready;
  logic merged_valid;
  beat_t merged_data;
  logic beat_valid;
  logic beat_pop;
  // The write side counts beats from Length and takes only the data
  /* verilator lint_off UNUSEDSIGNAL */
  logic merged_sop;
  logic merged_eop;
  pkt_desc_t merged_desc;
  logic merged_poison;
  logic merge_busy_unused;
  /* verilator lint_on UNUSEDSIGNAL */

  // Write start and bursts
  logic ws_start;
  logic ws_fail;
  logic wr_active;
  axi_addr_t wr_addr;
  beatcnt_t wr_left;
  beatcnt_t wr_burst;
  logic [7:0] wr_page;
  beatcnt_t rec_beats;
  logic wpk_ready;
  logic wpk_valid;
  logic wpk_pop;
  wpk_t wpk_new;
  wpk_t wpk_head;
  logic [PktBits-1:0] wpk_count;
  logic xq_ready;
  logic xq_push;
  pend_t xq_new;
  logic xq_valid;
  logic xq_pop;
  pend_t xq_head;
  logic [PktBits-1:0] xq_count;
  hdr_t hdr_new;

  // Data beats
  beatcnt_t wcount;
  logic wlast;
  logic [PktBits-1:0] zero_left;
  logic zeroing;
  logic wdone_valid;
  logic wdone_zeroed;
  logic [PktBits-1:0] wdone_count;

  // Data responses
  logic dbq_ready;
  logic dbq_valid;
  logic dbq_last;
  logic [$clog2(BurstQueue+1)-1:0] dbq_count;
  logic b_data;
  logic db_err;
  axi_resp_t db_resp;
  dresp_t ddone_new;
  logic ddone_valid;
  dresp_t ddone_head;
  logic [PktBits-1:0] ddone_count;

  // Write-back and retire
  logic xq_go;
  logic xq_data_fail;
  logic xq_fail;
  logic cq_ready;
  logic cq_push;
  cmpl_t cq_new;
  logic wbp_ready;
  logic wbp_valid;
  wb_half_t wbp_new;
  wb_half_t wbp_head;
  logic [PktBits-1:0] wbp_count;
  logic retire_fail;

  // Queue levels, spare fields and always-ready inputs that only the checkers read
  logic unused_ready2;
  logic unused_ready3;
  logic unused_ready4;
  logic unused_ready5;
  logic unused_ready6;
  logic unused_bits;

  assign unused_bits = ^{
      r_data,
      r_dw2,
      cap_open,
      rec_count,
      beat_count,
      xq_count,
      wdone_count,
      dbq_count,
      ddone_count,
      wbp_count,
      unused_ready2,
      unused_ready3,
      unused_ready4,
      unused_ready5,
      unused_ready6,
      unused_stopped
  };

  // Run control
  always_ff @(posedge clk) begin
    if (rst) begin
      run    <= 1'b0;
      busy_q <= 1'b0;
    end else begin
      run    <= enable && !halted && (run || !busy_q);
      busy_q <= busy;
    end
  end

  assign start = enable && !halted && !run && !busy_q;

  // Packets waiting in the output buffer are not ring work: they wait for a
  // running ring, so counting them would keep a stopped ring from starting.
  assign busy = ofifo_valid || wr_active || wpk_valid || dbq_valid || ddone_valid ||
      wdone_valid || xq_valid || retire_pending || wbp_valid;

  // A beat is held in the buffer or in the merge
  assign beat_valid = fifo_valid || merged_valid;
  assign out_empty = !beat_valid;

  // Descriptor fetch
  assign slots = (SlotBits + 2)'(post_count);

  hu_hia_fetch u_fetch (
      .clk      (clk),
      .rst      (rst),
      .start    (start),
      .active   (run && !halted),
      .base     (base),
      .size     (size),
      .prod     (prod),
      .cons     (cons),
      .held     (slots),
      .rdd_valid(rdd_valid),
      .rdd_ready(rdd_ready),
      .rdd_addr (rdd_addr),
      .rdd_beats(rdd_beats),
      .out_valid(ofifo_valid),
      .out_pop  (r_desc),
      .out_addr (ofifo_addr)
  );

  // Posted descriptors, dropped whenever the ring is not running
  assign r_desc = r_valid && (r_id == IdRxDesc);
  assign r_dw2 = r_data[32*DwCtl+:32];
  assign post_new.failed = (r_resp != AxiRespOkay);
  assign post_new.resp = r_resp;
  assign post_new.desc_addr = ofifo_addr;
  assign post_new.buf_addr = {
    r_data[32*DwAddrHi+:32], r_data[32*DwAddrLo+DescShift+:32-DescShift], {DescShift{1'b0}}
  };
  assign post_new.int_ = r_dw2.int_;

  hu_fifo #(
      .Width($bits(rx_post_t)),
      .Depth(DescAhead)
  ) u_post (
      .clk      (clk),
      .rst      (rst),
      .flush    (!run),
      .in_valid (r_desc && run && !halted),
      .in_ready (unused_ready2),
      .in_data  (post_new),
      .out_valid(post_valid),
      .out_ready(post_pop),
      .out_data (post_head),
      .count    (post_count)
  );

  // Output buffer: beats and one record per packet
  assign rec_new.desc   = egr.sop ? egr.desc : cap_desc;
  assign rec_new.poison = egr.poison || (egr.sop ? 1'b0 : cap_poison);

  always_ff @(posedge clk) begin
    if (rst || clear) begin
      cap_open   <= 1'b0;
      cap_poison <= 1'b0;
    end else if (egr.valid) begin
      cap_open   <= !egr.eop;
      cap_poison <= rec_new.poison;
    end
  end

  always_ff @(posedge clk) begin
    if (egr.valid && egr.sop) cap_desc <= egr.desc;
  end

  assign beat_new = '{
          data: egr.data,
          sop: egr.sop,
          eop: egr.eop,
          len: egr.desc.len,
          head_valid: egr.desc.head_valid,
          head: egr.desc.head
      };

  hu_fifo #(
      .Width($bits(obeat_t)),
      .Depth(TxBufBeats)
  ) u_beats (
      .clk      (clk),
      .rst      (rst),
      .flush    (clear),
      .in_valid (egr.valid && !clear),
      .in_ready (unused_ready3),
      .in_data  (beat_new),
      .out_valid(fifo_valid),
      .out_ready(fifo_pop),
      .out_data (fifo_head),
      .count    (beat_count)
  );

  // Head DW merge. Its input needs only the form, Length and head DW.
  always_comb begin
    merge_desc = '0;
    merge_desc.head_valid = fifo_head.head_valid;
    merge_desc.head = fifo_head.head;
    merge_desc.len = fifo_head.len;
  end

  assign fifo_pop = fifo_valid && merge_ready;

  hu_head_merge u_merge (
      .clk       (clk),
      .rst       (rst),
      .flush     (clear),
      .in_valid  (fifo_valid),
      .in_ready  (merge_ready),
      .in_sop    (fifo_head.sop),
      .in_eop    (fifo_head.eop),
      .in_data   (fifo_head.data),
      .in_desc   (merge_desc),
      .in_poison (1'b0),
      .out_valid (merged_valid),
      .out_ready (beat_pop),
      .out_sop   (merged_sop),
      .out_eop   (merged_eop),
      .out_data  (merged_data),
      .out_desc  (merged_desc),
      .out_poison(merged_poison),
      .busy_next (merge_busy_unused)
  );

  // The merge holds one beat whose room is already back, so one more
  // packet than the buffer has beats can wait here
  hu_fifo #(
      .Width($bits(rx_pkt_t)),
      .Depth(TxBufBeats + 1)
  ) u_recs (
      .clk      (clk),
      .rst      (rst),
      .flush    (clear),
      .in_valid (egr.valid && egr.eop && !clear),
      .in_ready (unused_ready4),
      .in_data  (rec_new),
      .out_valid(rec_valid),
      .out_ready(rec_pop),
      .out_data (rec_head),
      .count    (rec_count)
  );

  assign egr.ded_ok = '1;
  assign egr.ded_last = '0;
  assign egr.shared_ok = 1'b1;
  assign egr.hold = 1'b0;
  assign egr.discard = 1'b0;

  // Write start: a failed descriptor read halts the ring in order here
  assign ws_start = run && !halted && !clear && !wr_active && post_valid && xq_ready &&
      (post_head.failed || (rec_valid && wpk_ready));
  assign ws_fail = ws_start && post_head.failed;
  assign post_pop = ws_start;
  assign rec_pop = ws_start && !post_head.failed;
  assign rec_beats = pkt_beats(rec_head.desc.len, 1'b0);

  always_comb begin
    hdr_new        = '0;
    hdr_new.pdf    = rec_head.desc.pdf;
    hdr_new.suppid = rec_head.desc.suppid;
    hdr_new.hopid  = rec_head.desc.out_hopid;
    hdr_new.length = rec_head.desc.len[7:0];
    hdr_new.hec    = hec_calc(hdr_new[31:8]);
  end

  always_comb begin
    xq_new               = '0;
    xq_new.failed        = post_head.failed;
    xq_new.resp          = post_head.resp;
    xq_new.desc_addr     = post_head.desc_addr;
    xq_new.int_          = post_head.int_;
    xq_new.header        = hdr_new;
    xq_new.info.length   = rec_head.desc.len;
    xq_new.info.in_hopid = rec_head.desc.in_hopid;
    xq_new.info.in_adp   = rec_head.desc.in_adp;
    xq_new.poison        = rec_head.poison;
  end

  assign xq_push = ws_start;
  assign wpk_new.len = rec_head.desc.len;
  assign wpk_new.beats = rec_beats;

  // Data bursts, split at 4 KiB pages
  assign wr_burst = ({4'd0, wr_left} > wr_page) ? beatcnt_t'(wr_page) : wr_left;
  assign awd_valid = wr_active && dbq_ready;
  assign awd_addr = wr_addr;
  assign awd_beats = wr_burst;

  always_ff @(posedge clk) begin
    if (rst) begin
      wr_active <= 1'b0;
      wr_left   <= '0;
      wr_addr   <= '0;
      wr_page   <= '0;
    end else if (ws_start && !post_head.failed) begin
      wr_active <= 1'b1;
      wr_left   <= rec_beats;
      wr_addr   <= post_head.buf_addr;
      wr_page   <= beats_to_page_end(post_head.buf_addr[11:DescShift]);
    end else if (awd_valid && awd_ready) begin
      wr_active <= (wr_burst != wr_left);
      wr_left   <= wr_left - wr_burst;
      wr_addr   <= next_page(wr_addr[AxiAddrBits-1:12]);
      wr_page   <= 8'(PageBeats);
    end
  end

  hu_fifo #(
      .Width($bits(wpk_t)),
      .Depth(PktQueue)
  ) u_wpk (
      .clk      (clk),
      .rst      (rst),
      .flush    (1'b0),
      .in_valid (rec_pop),
      .in_ready (wpk_ready),
      .in_data  (wpk_new),
      .out_valid(wpk_valid),
      .out_ready(wpk_pop),
      .out_data (wpk_head),
      .count    (wpk_count)
  );

  // Data beats. After a router clear the output buffer is gone, so the rest
  // of every packet already started is sent with no strobes and the packet
  // completes poisoned.
  assign zeroing = (zero_left != '0);
  assign wlast = (wcount == wpk_head.beats - 1'b1);
  assign wd_valid = wpk_valid && (zeroing || merged_valid) && !clear;
  assign wd_data = zeroing ? '0 : swap_dw_bytes(merged_data);
  assign wd_strb = zeroing ? '0 : (wlast ? last_strb(wpk_head.len[4:0]) : '1);
  assign beat_pop = wd_valid && wd_ready && !zeroing;
  assign wpk_pop = wd_valid && wd_ready && wlast;

  always_ff @(posedge clk) begin
    if (rst) begin
      wcount    <= '0;
      zero_left <= '0;
      egr.room_ret <= 1'b0;
    end else begin
      if (wd_valid && wd_ready) wcount <= wlast ? '0 : wcount + 1'b1;
      if (clear) zero_left <= wpk_count;
      else if (wpk_pop && zeroing) zero_left <= zero_left - 1'b1;
      egr.room_ret <= fifo_pop;
    end
  end

  hu_fifo #(
      .Width(1),
      .Depth(PktQueue)
  ) u_wdone (
      .clk      (clk),
      .rst      (rst),
      .flush    (1'b0),
      .in_valid (wpk_pop),
      .in_ready (unused_ready5),
      .in_data  (zeroing),
      .out_valid(wdone_valid),
      .out_ready(xq_pop && !xq_head.failed),
      .out_data (wdone_zeroed),
      .count    (wdone_count)
  );

  // Data write responses, one record per burst
  hu_fifo #(
      .Width(1),
      .Depth(BurstQueue)
  ) u_dbq (
      .clk      (clk),
      .rst      (rst),
      .flush    (1'b0),
      .in_valid (awd_valid && awd_ready),
      .in_ready (dbq_ready),
      .in_data  (wr_burst == wr_left),
      .out_valid(dbq_valid),
      .out_ready(b_data),
      .out_data (dbq_last),
      .count    (dbq_count)
  );

  assign b_data = b_valid && (b_id == IdRxData);
  assign ddone_new.err = db_err || (b_resp != AxiRespOkay);
  assign ddone_new.resp = db_err ? db_resp : b_resp;

  always_ff @(posedge clk) begin
    if (rst) begin
      db_err  <= 1'b0;
      db_resp <= AxiRespOkay;
    end else if (b_data) begin
      db_err  <= dbq_last ? 1'b0 : ddone_new.err;
      db_resp <= dbq_last ? AxiRespOkay : ddone_new.resp;
    end
  end

  hu_fifo #(
      .Width($bits(dresp_t)),
      .Depth(PktQueue)
  ) u_ddone (
      .clk      (clk),
      .rst      (rst),
      .flush    (1'b0),
      .in_valid (b_data && dbq_last),
      .in_ready (unused_ready6),
      .in_data  (ddone_new),
      .out_valid(ddone_valid),
      .out_ready(xq_pop && !xq_head.failed),
      .out_data (ddone_head),
      .count    (ddone_count)
  );

  hu_fifo #(
      .Width($bits(pend_t)),
      .Depth(PktQueue)
  ) u_xq (
      .clk      (clk),
      .rst      (rst),
      .flush    (1'b0),
      .in_valid (xq_push),
      .in_ready (xq_ready),
      .in_data  (xq_new),
      .out_valid(xq_valid),
      .out_ready(xq_pop),
      .out_data (xq_head),
      .count    (xq_count)
  );

  // Write-back once the data is written
  assign xq_go = xq_valid && cq_ready && wbp_ready &&
      (xq_head.failed || (ddone_valid && wdone_valid));
  assign xq_data_fail = !xq_head.failed && ddone_head.err;
  assign xq_fail = xq_head.failed || xq_data_fail;
  assign awb_valid = xq_go && !xq_stop && !xq_fail;
  assign awb_addr = xq_head.desc_addr;
  assign awb_beats = beatcnt_t'(1);
  assign cq_push = xq_go && !xq_stop && (xq_fail || awb_ready);
  assign xq_pop = cq_push || (xq_go && xq_stop);

  always_comb begin
    cq_new           = '0;
    cq_new.failed    = xq_fail;
    cq_new.src       = xq_head.failed ? ErrSrcDesc : ErrSrcData;
    cq_new.resp      = xq_head.failed ? xq_head.resp : ddone_head.resp;
    cq_new.desc_addr = xq_head.desc_addr;
    cq_new.int_      = xq_head.int_;
    cq_new.write     = !xq_fail;
    cq_new.status    = (xq_head.poison || wdone_zeroed) ? StPoisoned : StOk;
  end

  always_comb begin
    wbp_new            = '0;
    wbp_new.dw4        = xq_head.header;
    wbp_new.dw5        = xq_head.info;
    wbp_new.dw7.done   = 1'b1;
    wbp_new.dw7.status = cq_new.status;
  end

  hu_fifo #(
      .Width($bits(wb_half_t)),
      .Depth(PktQueue)
  ) u_wbp (
      .clk      (clk),
      .rst      (rst),
      .flush    (1'b0),
      .in_valid (awb_valid && awb_ready),
      .in_ready (wbp_ready),
      .in_data  (wbp_new),
      .out_valid(wbp_valid),
      .out_ready(wb_ready),
      .out_data (wbp_head),
      .count    (wbp_count)
  );

  assign wb_valid = wbp_valid;
  assign wb_data  = {wbp_head, {(BeatBits / 2) {1'b0}}};
  assign wb_strb  = {{(AxiStrbBits / 2) {1'b1}}, {(AxiStrbBits / 2) {1'b0}}};

  // Retire in ring order
  hu_hia_retire u_retire (
      .clk      (clk),
      .rst      (rst),
      .restart  (!enable && !busy_q),
      .in_valid (cq_push),
      .in_ready (cq_ready),
      .in_data  (cq_new),
      .b_valid  (b_valid && (b_id == IdRxWb)),
      .b_resp   (b_resp),
      .pending  (retire_pending),
      .stopped  (unused_stopped),
      .fail     (retire_fail),
      .cons_adv (cons_adv),
      .done_int (done_int),
      .err_valid(err_valid),
      .err_src  (err_src),
      .err_resp (err_resp)
  );

  // halted stops new packets and xq_stop drops write-backs behind a failure
  always_ff @(posedge clk) begin
    if (rst) begin
      halted  <= 1'b0;
      xq_stop <= 1'b0;
    end else begin
      if (ws_fail || (xq_go && !xq_stop && xq_fail) || retire_fail) halted <= 1'b1;
      else if (!enable && !busy_q) halted <= 1'b0;
      if ((xq_go && !xq_stop && xq_fail) || retire_fail) xq_stop <= 1'b1;
      else if (!enable && !busy_q) xq_stop <= 1'b0;
    end
  end

endmodule
