// Transmit ring engine of the host interface adapter. Descriptors are read
// ahead, resolved through the path table, and their buffers are read into a
// 16-beat data buffer whose room is reserved before each read, so R is never
// stalled. Packets enter the router whole and in ring order, and their
// write-backs retire in the same order, which is where CONS moves and where an
// error stops the ring.
module hu_hia_tx
  import hu_pkg::*;
  import hu_own_pkg::*;
  import hu_hia_pkg::*;
#(
    parameter int unsigned Adp = 5
) (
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

    // Buffer reads
    output logic      rdb_valid,
    input  logic      rdb_ready,
    output axi_addr_t rdb_addr,
    output beatcnt_t  rdb_beats,

    // Read data
    input logic                      r_valid,
    input logic      [AxiIdBits-1:0] r_id,
    input beat_t                     r_data,
    input axi_resp_t                 r_resp,

    // Write-back
    output logic      aw_valid,
    input  logic      aw_ready,
    output axi_addr_t aw_addr,
    output beatcnt_t  aw_beats,
    output logic      w_valid,
    input  logic      w_ready,
    output beat_t     w_data,
    output strb_t     w_strb,

    // Write responses
    input logic                      b_valid,
    input logic      [AxiIdBits-1:0] b_id,
    input axi_resp_t                 b_resp,

    // Router side
    hu_lookup_if.user lookup,
    hu_enq_if.src     enq,

    // Counter events
    output logic        nopath_inc,
    output logic        set_valid,
    output logic [10:0] set_id
);

  localparam int unsigned SlotBits = $clog2(DescAhead + 1);
  localparam int unsigned BufBits = $clog2(TxBufBeats + 1);
  localparam int unsigned PktBits = $clog2(PktQueue + 1);
  localparam int unsigned WbBits = $clog2(WbQueue + 1);

  typedef struct packed {
    logic      err;
    axi_resp_t resp;
  } arrival_t;

  // A fetched descriptor carries its beat count, page room and skip flag,
  // worked out before it is queued
  typedef struct packed {
    tx_pkt_t    pkt;
    beatcnt_t   beats;
    logic [7:0] page;
    logic       skip;
  } fetched_t;

  // Ring state
  logic halted;
  logic stopped;
  logic retire_pending;
  logic busy_q;
  logic start;

  // Descriptor fetch
  logic ofifo_valid;
  axi_addr_t ofifo_addr;
  logic ofifo_pop;

  // Decode
  logic r_desc;
  logic r_data_beat;
  tx_dw2_t r_dw2;
  logic dec1_valid;
  logic dec1_failed;
  axi_resp_t dec1_resp;
  axi_addr_t dec1_desc_addr;
  axi_addr_t dec1_buf_addr;
  tx_dw2_t dec1_dw2;
  tx_dw3_t dec1_dw3;
  logic dec2_valid;
  tx_pkt_t dec2_pkt;
  logic dec2_path_valid;
  path_entry_t dec2_entry;
  tx_pkt_t dec2_out;

  // Fetched descriptors
  logic dfifo_valid;
  logic dfifo_pop;
  fetched_t dfifo_in;
  fetched_t dfifo_entry;
  tx_pkt_t dfifo_head;
  logic [SlotBits-1:0] dfifo_count;
  logic [SlotBits+1:0] slots;

  // Buffer read requests
  logic req_active;
  axi_addr_t req_addr;
  beatcnt_t req_left;
  beatcnt_t req_burst;
  logic [7:0] req_page;
  beatcnt_t head_beats;
  logic head_skip;
  logic head_start;
  logic [BufBits-1:0] reserved;
  logic [BufBits-1:0] reserve_add;
  logic reserve_sub;

  // Packets in flight and their arrival
  logic pfifo_ready;
  logic pfifo_push;
  logic pfifo_valid;
  logic pfifo_pop;
  tx_pkt_t pfifo_head;
  logic rpk_ready;
  logic rpk_valid;
  beatcnt_t rpk_beats;
  logic rpk_pop;
  beatcnt_t rx_count;
  logic rx_err;
  axi_resp_t rx_resp;
  logic rx_beat_err;
  logic arr_valid;
  logic arr_pop;
  arrival_t arr_head;
  arrival_t arr_new;
  logic dbuf_valid;
  logic dbuf_pop;
  beat_t dbuf_data;

  // Router stage
  logic ev_active;
  logic ev_drain;
  logic ev_first;
  beatcnt_t ev_left;
  tx_pkt_t ev_pkt;
  logic ev_start;
  logic ev_follow;
  logic ev_skip;
  logic ev_load;
  logic ev_beat;
  logic ev_last;
  logic ev_fail;
  strb_t ev_keep;
  beat_t ev_keep_bits;
  logic wq_push;
  cmpl_t wq_new;
  logic wq_ready;

  // Write-back and retire
  logic wq_valid;
  logic wq_pop;
  cmpl_t wq_head;
  logic cq_ready;
  logic cq_push;
  logic wp_ready;
  logic wp_push;
  logic wp_valid;
  logic [$bits(status_e)-1:0] wp_bits;
  logic [PktBits-1:0] pfifo_count;
  logic [PktBits-1:0] arr_count;
  logic [PktBits-1:0] rpk_count;
  logic [WbBits-1:0] wq_count;
  logic [WbBits-1:0] wp_count;
  logic [BufBits-1:0] dbuf_count;
  logic retire_fail;
  wb_dw7_t wb_word;

  // Queue levels, spare fields and always-ready inputs that only the checkers read
  logic unused_ready1;
  logic unused_ready2;
  logic unused_ready3;
  logic unused_bits;

  assign unused_bits = ^{
      pfifo_count,
      arr_count,
      rpk_count,
      wq_count,
      wp_count,
      dbuf_count,
      r_dw2,
      dec1_dw2,
      dec1_dw3,
      ev_pkt,
      unused_ready1,
      unused_ready2,
      unused_ready3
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

  assign busy = ofifo_valid || dec1_valid || dec2_valid || dfifo_valid || req_active ||
      pfifo_valid || rpk_valid || arr_valid || dbuf_valid || ev_active || enq.valid ||
      wq_valid || retire_pending || wp_valid;

  // Descriptor fetch
  assign slots = (SlotBits + 2)'(dfifo_count) + (SlotBits + 2)'(dec1_valid) + (SlotBits + 2)'(dec2_valid);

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
      .out_pop  (ofifo_pop),
      .out_addr (ofifo_addr)
  );

  // Descriptor decode and path lookup
  assign r_desc = r_valid && (r_id == IdTxDesc);
  assign r_data_beat = r_valid && (r_id == IdTxData);
  assign ofifo_pop = r_desc;

  assign lookup.req = r_desc && !halted && (r_resp == AxiRespOkay);
  assign r_dw2 = r_data[32*DwCtl+:32];
  assign lookup.hopid = r_dw2.hopid;

  always_ff @(posedge clk) begin
    if (rst) begin
      dec1_valid <= 1'b0;
      dec2_valid <= 1'b0;
    end else begin
      dec1_valid <= r_desc && !halted;
      dec2_valid <= dec1_valid && !halted;
    end
  end

  always_ff @(posedge clk) begin
    dec1_failed    <= (r_resp != AxiRespOkay);
    dec1_resp      <= r_resp;
    dec1_desc_addr <= ofifo_addr;
    dec1_buf_addr  <= {r_data[32*DwAddrHi+:32], r_data[32*DwAddrLo+:32]};
    dec1_dw2       <= r_data[32*DwCtl+:32];
    dec1_dw3       <= r_data[32*DwFlags+:32];
  end

  always_ff @(posedge clk) begin
    dec2_pkt.failed          <= dec1_failed;
    dec2_pkt.resp            <= dec1_resp;
    dec2_pkt.desc_addr       <= dec1_desc_addr;
    dec2_pkt.buf_addr        <= dec1_buf_addr;
    dec2_pkt.status          <= StOk;
    dec2_pkt.int_            <= dec1_dw3.int_;
    dec2_pkt.nowb            <= dec1_dw3.nowb;
    dec2_pkt.ce              <= 1'b0;
    dec2_pkt.counter_id      <= '0;
    dec2_pkt.desc.head_valid <= 1'b0;
    dec2_pkt.desc.head       <= '0;
    dec2_pkt.desc.pdf        <= dec1_dw2.pdf;
    dec2_pkt.desc.suppid     <= dec1_dw2.suppid;
    dec2_pkt.desc.len        <= dec1_dw2.length;
    dec2_pkt.desc.in_adp     <= adp_t'(Adp);
    dec2_pkt.desc.in_hopid   <= dec1_dw2.hopid;
    dec2_pkt.desc.out_adp    <= '0;
    dec2_pkt.desc.out_hopid  <= '0;
    dec2_path_valid          <= lookup.valid;
    dec2_entry               <= lookup.entry;
  end

  // Status in order of precedence: length, alignment, path
  always_comb begin
    dec2_out = dec2_pkt;
    if (dec2_pkt.desc.in_hopid != '0) begin
      dec2_out.desc.out_adp   = adp_t'(dec2_entry.dw0.out_adapter);
      dec2_out.desc.out_hopid = dec2_entry.dw0.out_hopid;
      dec2_out.ce             = dec2_entry.dw1.ce;
      dec2_out.counter_id     = dec2_entry.dw1.counter_id;
    end
    if (dec2_pkt.desc.len == '0 || dec2_pkt.desc.len > len_t'(MaxPayloadBytes)) begin
      dec2_out.status = StBadLength;
    end else if (dec2_pkt.buf_addr[DescShift-1:0] != '0) begin
      dec2_out.status = StBadAddr;
    end else if (dec2_pkt.desc.in_hopid != '0 && !(dec2_path_valid && dec2_entry.dw1.valid)) begin
      dec2_out.status = StNoPath;
    end
  end

  assign dfifo_in = '{
          pkt: dec2_out,
          beats: pkt_beats(dec2_out.desc.len, 1'b0),
          page: beats_to_page_end(dec2_out.buf_addr[11:DescShift]),
          skip: dec2_out.failed || (dec2_out.status != StOk)
      };

  hu_fifo #(
      .Width($bits(fetched_t)),
      .Depth(DescAhead)
  ) u_dfifo (
      .clk      (clk),
      .rst      (rst),
      .flush    (1'b0),
      .in_valid (dec2_valid && !halted),
      .in_ready (unused_ready1),
      .in_data  (dfifo_in),
      .out_valid(dfifo_valid),
      .out_ready(dfifo_pop),
      .out_data (dfifo_entry),
      .count    (dfifo_count)
  );

  // Buffer read requests, split at 4 KiB pages
  assign dfifo_head = dfifo_entry.pkt;
  assign head_beats = dfifo_entry.beats;
  assign head_skip = dfifo_entry.skip;
  assign head_start = dfifo_valid && !halted && !req_active && pfifo_ready && rpk_ready &&
      (head_skip || ((BufBits + 1)'(reserved) + (BufBits + 1)'(head_beats) <=
      (BufBits + 1)'(TxBufBeats)));
  assign dfifo_pop = (dfifo_valid && halted) || head_start;
  assign pfifo_push = head_start;

  assign req_burst = ({4'd0, req_left} > req_page) ? beatcnt_t'(req_page) : req_left;
  assign rdb_valid = req_active;
  assign rdb_addr = req_addr;
  assign rdb_beats = req_burst;

  // While no read is active the request registers follow the queue head,
  // so the late start decision only sets req_active and stays off the wide
  // address load. The address and length are used only with rdb_valid.
  always_ff @(posedge clk) begin
    if (rst) begin
      req_active <= 1'b0;
      req_left   <= '0;
      req_addr   <= '0;
      req_page   <= '0;
    end else if (!req_active && dfifo_valid) begin
      req_active <= head_start && !head_skip;
      req_left   <= head_beats;
      req_addr   <= dfifo_head.buf_addr;
      req_page   <= dfifo_entry.page;
    end else if (rdb_ready) begin
      req_active <= (req_burst != req_left);
      req_left   <= req_left - req_burst;
      req_addr   <= next_page(req_addr[AxiAddrBits-1:12]);
      req_page   <= 8'(PageBeats);
    end
  end

  assign reserve_add = (head_start && !head_skip) ? BufBits'(head_beats) : '0;
  assign reserve_sub = dbuf_pop;

  always_ff @(posedge clk) begin
    if (rst) reserved <= '0;
    else reserved <= reserved + reserve_add - BufBits'(reserve_sub);
  end

  hu_fifo #(
      .Width($bits(tx_pkt_t)),
      .Depth(PktQueue)
  ) u_pfifo (
      .clk      (clk),
      .rst      (rst),
      .flush    (1'b0),
      .in_valid (pfifo_push),
      .in_ready (pfifo_ready),
      .in_data  (dfifo_head),
      .out_valid(pfifo_valid),
      .out_ready(pfifo_pop),
      .out_data (pfifo_head),
      .count    (pfifo_count)
  );

  hu_fifo #(
      .Width($bits(beatcnt_t)),
      .Depth(PktQueue)
  ) u_rpk (
      .clk      (clk),
      .rst      (rst),
      .flush    (1'b0),
      .in_valid (head_start && !head_skip),
      .in_ready (rpk_ready),
      .in_data  (head_beats),
      .out_valid(rpk_valid),
      .out_ready(rpk_pop),
      .out_data (rpk_beats),
      .count    (rpk_count)
  );

  // Buffer data in, packet by packet
  assign rx_beat_err = (r_resp != AxiRespOkay);
  assign rpk_pop = r_data_beat && (rx_count == rpk_beats - 1'b1);
  assign arr_new.err = rx_err || rx_beat_err;
  assign arr_new.resp = rx_err ? rx_resp : r_resp;

  always_ff @(posedge clk) begin
    if (rst) begin
      rx_count <= '0;
      rx_err   <= 1'b0;
      rx_resp  <= AxiRespOkay;
    end else if (r_data_beat) begin
      rx_count <= rpk_pop ? '0 : rx_count + 1'b1;
      rx_err   <= rpk_pop ? 1'b0 : arr_new.err;
      rx_resp  <= rpk_pop ? AxiRespOkay : arr_new.resp;
    end
  end

  hu_fifo #(
      .Width($bits(arrival_t)),
      .Depth(PktQueue)
  ) u_arrival (
      .clk      (clk),
      .rst      (rst),
      .flush    (1'b0),
      .in_valid (rpk_pop),
      .in_ready (unused_ready2),
      .in_data  (arr_new),
      .out_valid(arr_valid),
      .out_ready(arr_pop),
      .out_data (arr_head),
      .count    (arr_count)
  );

  hu_fifo #(
      .Width(BeatBits),
      .Depth(TxBufBeats)
  ) u_dbuf (
      .clk      (clk),
      .rst      (rst),
      .flush    (1'b0),
      .in_valid (r_data_beat),
      .in_ready (unused_ready3),
      .in_data  (swap_dw_bytes(r_data)),
      .out_valid(dbuf_valid),
      .out_ready(dbuf_pop),
      .out_data (dbuf_data),
      .count    (dbuf_count)
  );

  // Into the router, whole packets in ring order. A failed read halts the
  // ring here, because this is the first point where order is known.
  // A whole packet that arrived without error may start in the cycle of the
  // last beat before it, so packets enter back to back. The completion of the
  // last beat is pushed in that cycle, so the overlap needs two free slots.
  assign ev_skip = pfifo_head.failed || (pfifo_head.status != StOk);
  assign ev_follow = ev_active && ev_beat && ev_last && !ev_skip && arr_valid && !arr_head.err &&
      (wq_count <= WbBits'(WbQueue - 2));
  assign ev_start = pfifo_valid && wq_ready && (ev_skip || arr_valid) && (!ev_active || ev_follow);
  assign pfifo_pop = ev_start;
  assign arr_pop = ev_start && !ev_skip;
  assign ev_load = !enq.valid || enq.ready;
  assign ev_beat = ev_active && dbuf_valid && (ev_drain || ev_load);
  assign ev_last = (ev_left == beatcnt_t'(1));
  assign dbuf_pop = ev_beat;
  assign ev_fail = ev_start && !halted && (pfifo_head.failed || (!ev_skip && arr_head.err));

  always_ff @(posedge clk) begin
    if (rst) begin
      ev_active <= 1'b0;
      ev_drain  <= 1'b0;
      ev_first  <= 1'b0;
      ev_left   <= '0;
    end else if (ev_start && !ev_skip) begin
      ev_active <= 1'b1;
      ev_drain  <= arr_head.err || halted || clear;
      ev_first  <= 1'b1;
      ev_left   <= pkt_beats(pfifo_head.desc.len, 1'b0);
    end else begin
      if (ev_beat) begin
        ev_active <= !ev_last;
        ev_first  <= 1'b0;
        ev_left   <= ev_left - 1'b1;
      end
      if (clear) ev_drain <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (ev_start) ev_pkt <= pfifo_head;
  end

  // Byte enable of the next beat, set a beat ahead. The buffer holds whatever
  // memory had past LENGTH, and the router needs zeros there.
  always_ff @(posedge clk) begin
    if (ev_start) begin
      ev_keep <= (pkt_beats(pfifo_head.desc.len, 1'b0) == beatcnt_t'(1)) ?
          last_strb(pfifo_head.desc.len[4:0]) : '1;
    end else if (ev_beat) begin
      ev_keep <= (ev_left == beatcnt_t'(2)) ? last_strb(ev_pkt.desc.len[4:0]) : '1;
    end
  end

  always_comb begin
    for (int b = 0; b < BeatBytes; b++) ev_keep_bits[8*b+:8] = {8{ev_keep[b]}};
  end

  always_ff @(posedge clk) begin
    if (rst || clear) begin
      enq.valid <= 1'b0;
    end else if (ev_load) begin
      enq.valid <= ev_beat && !ev_drain;
    end
  end

  always_ff @(posedge clk) begin
    if (ev_load) begin
      enq.sop    <= ev_first;
      enq.eop    <= ev_last;
      enq.data   <= dbuf_data & swap_dw_bytes(ev_keep_bits);
      enq.desc   <= ev_pkt.desc;
      enq.poison <= 1'b0;
    end
  end

  // Completions leave here in ring order
  always_comb begin
    wq_push = 1'b0;
    wq_new  = '0;
    if (ev_start && ev_skip && !halted) begin
      wq_push          = 1'b1;
      wq_new.failed    = pfifo_head.failed;
      wq_new.src       = ErrSrcDesc;
      wq_new.resp      = pfifo_head.resp;
      wq_new.desc_addr = pfifo_head.desc_addr;
      wq_new.status    = pfifo_head.status;
      wq_new.int_      = pfifo_head.int_;
      wq_new.write     = !pfifo_head.failed && !pfifo_head.nowb;
    end else if (ev_start && !ev_skip && arr_head.err && !halted) begin
      wq_push          = 1'b1;
      wq_new.failed    = 1'b1;
      wq_new.src       = ErrSrcData;
      wq_new.resp      = arr_head.resp;
      wq_new.desc_addr = pfifo_head.desc_addr;
    end else if (ev_beat && ev_last && !halted) begin
      // A packet cut off by a router clear is lost, but its descriptor
      // completes so that the ring keeps going.
      wq_push          = 1'b1;
      wq_new.desc_addr = ev_pkt.desc_addr;
      wq_new.status    = StOk;
      wq_new.int_      = ev_pkt.int_;
      wq_new.write     = !ev_pkt.nowb;
    end
  end

  // No path counts and counter sets
  always_ff @(posedge clk) begin
    if (rst) begin
      nopath_inc <= 1'b0;
      set_valid  <= 1'b0;
      set_id     <= '0;
    end else begin
      nopath_inc <= ev_start && ev_skip && !halted && !pfifo_head.failed &&
          (pfifo_head.status == StNoPath);
      set_valid <= ev_beat && ev_first && !ev_drain && ev_pkt.ce;
      set_id <= ev_pkt.counter_id;
    end
  end

  hu_fifo #(
      .Width($bits(cmpl_t)),
      .Depth(WbQueue)
  ) u_wq (
      .clk      (clk),
      .rst      (rst),
      .flush    (1'b0),
      .in_valid (wq_push),
      .in_ready (wq_ready),
      .in_data  (wq_new),
      .out_valid(wq_valid),
      .out_ready(wq_pop),
      .out_data (wq_head),
      .count    (wq_count)
  );

  // Write-back requests
  assign aw_valid = wq_valid && !stopped && wq_head.write && cq_ready && wp_ready;
  assign aw_addr  = wq_head.desc_addr;
  assign aw_beats = beatcnt_t'(1);
  assign cq_push  = wq_valid && !stopped && cq_ready && (!wq_head.write || (aw_ready && wp_ready));
  assign wq_pop   = (wq_valid && stopped) || cq_push;
  assign wp_push  = cq_push && wq_head.write;

  hu_fifo #(
      .Width($bits(status_e)),
      .Depth(WbQueue)
  ) u_wpend (
      .clk      (clk),
      .rst      (rst),
      .flush    (1'b0),
      .in_valid (wp_push),
      .in_ready (wp_ready),
      .in_data  (wq_head.status),
      .out_valid(wp_valid),
      .out_ready(w_ready),
      .out_data (wp_bits),
      .count    (wp_count)
  );

  always_comb begin
    wb_word = '0;
    wb_word.done = 1'b1;
    wb_word.status = status_e'(wp_bits);
  end

  assign w_valid = wp_valid;
  assign w_data  = {wb_word, {(BeatBits - 32) {1'b0}}};
  assign w_strb  = {4'hF, {(AxiStrbBits - 4) {1'b0}}};

  // Retire in ring order
  hu_hia_retire u_retire (
      .clk      (clk),
      .rst      (rst),
      .restart  (!enable && !busy_q),
      .in_valid (cq_push),
      .in_ready (cq_ready),
      .in_data  (wq_head),
      .b_valid  (b_valid && (b_id == IdTxWb)),
      .b_resp   (b_resp),
      .pending  (retire_pending),
      .stopped  (stopped),
      .fail     (retire_fail),
      .cons_adv (cons_adv),
      .done_int (done_int),
      .err_valid(err_valid),
      .err_src  (err_src),
      .err_resp (err_resp)
  );

  // halted blocks new work from the moment a failure is in order
  always_ff @(posedge clk) begin
    if (rst) halted <= 1'b0;
    else if (ev_fail || retire_fail) halted <= 1'b1;
    else if (!enable && !busy_q) halted <= 1'b0;
  end

endmodule
