// Host interface adapter: a transmit and a receive descriptor ring in host
// memory, served over one AXI4 master, with AXI4-Lite registers and one
// interrupt. The two ring engines share the AXI channels through hu_hia_axi
// and take their ring registers from hu_hia_regs. The idle flag tells Sleep
// entry that neither ring has work in the adapter and no packet waits for
// the receive ring.
module hu_hia
  import hu_pkg::*;
  import hu_own_pkg::*;
  import hu_hia_pkg::*;
#(
    // The adapter exists in the host build only, but every unit takes Build
    // verilator lint_off UNUSEDPARAM
    parameter hu_build_pkg::build_e Build = hu_build_pkg::BuildHost,
    // verilator lint_on UNUSEDPARAM
    parameter int unsigned          Adp   = 5
) (
    input logic clk,
    input logic rst,
    input logic clear,

           hu_axi_if.master  axi,
           hu_axil_if.slave  axil,
    output logic             irq,
    input  logic             asleep,
    output logic             idle,
           hu_lookup_if.user lookup,
           hu_enq_if.src     enq,
           hu_egr_if.egress  egr,
           hu_cnt_if.src     cnt
);

  // Router clear, registered at the input
  logic clear_q;

  always_ff @(posedge clk) begin
    if (rst) clear_q <= 1'b0;
    else clear_q <= clear;
  end

  // Ring registers
  logic                      tx_enable;
  axi_addr_t                 tx_base;
  ring_idx_t                 tx_size;
  ring_idx_t                 tx_prod;
  ring_idx_t                 tx_cons;
  logic                      tx_run;
  logic                      tx_busy;
  logic                      tx_cons_adv;
  logic                      tx_done_int;
  logic                      tx_err_valid;
  err_src_e                  tx_err_src;
  axi_resp_t                 tx_err_resp;
  logic                      rx_enable;
  axi_addr_t                 rx_base;
  ring_idx_t                 rx_size;
  ring_idx_t                 rx_prod;
  ring_idx_t                 rx_cons;
  logic                      rx_run;
  logic                      rx_busy;
  logic                      rx_cons_adv;
  logic                      rx_done_int;
  logic                      rx_err_valid;
  logic                      rx_out_empty;
  err_src_e                  rx_err_src;
  axi_resp_t                 rx_err_resp;

  // Shared AXI channels
  logic      [ NumRdSrc-1:0] rd_valid;
  logic      [ NumRdSrc-1:0] rd_ready;
  axi_addr_t                 rd_addr      [NumRdSrc];
  beatcnt_t                  rd_beats     [NumRdSrc];
  logic      [ NumWrSrc-1:0] wr_valid;
  logic      [ NumWrSrc-1:0] wr_ready;
  axi_addr_t                 wr_addr      [NumWrSrc];
  beatcnt_t                  wr_beats     [NumWrSrc];
  logic      [ NumWrSrc-1:0] w_valid;
  logic      [ NumWrSrc-1:0] w_ready;
  beat_t                     w_data       [NumWrSrc];
  strb_t                     w_strb       [NumWrSrc];
  logic                      r_valid;
  logic      [AxiIdBits-1:0] r_id;
  beat_t                     r_data;
  axi_resp_t                 r_resp;
  logic                      b_valid;
  logic      [AxiIdBits-1:0] b_id;
  axi_resp_t                 b_resp;

  // Counter events
  logic                      nopath_inc;
  logic                      set_valid;
  logic      [         10:0] set_id;

  hu_hia_regs u_regs (
      .clk         (clk),
      .rst         (rst),
      .axil        (axil),
      .irq         (irq),
      .asleep      (asleep),
      .tx_enable   (tx_enable),
      .tx_base     (tx_base),
      .tx_size     (tx_size),
      .tx_prod     (tx_prod),
      .tx_cons     (tx_cons),
      .tx_run      (tx_run),
      .tx_busy     (tx_busy),
      .tx_cons_adv (tx_cons_adv),
      .tx_done_int (tx_done_int),
      .tx_err_valid(tx_err_valid),
      .tx_err_src  (tx_err_src),
      .tx_err_resp (tx_err_resp),
      .rx_enable   (rx_enable),
      .rx_base     (rx_base),
      .rx_size     (rx_size),
      .rx_prod     (rx_prod),
      .rx_cons     (rx_cons),
      .rx_run      (rx_run),
      .rx_busy     (rx_busy),
      .rx_cons_adv (rx_cons_adv),
      .rx_done_int (rx_done_int),
      .rx_err_valid(rx_err_valid),
      .rx_err_src  (rx_err_src),
      .rx_err_resp (rx_err_resp)
  );

  hu_hia_tx #(
      .Adp(Adp)
  ) u_tx (
      .clk       (clk),
      .rst       (rst),
      .clear     (clear_q),
      .enable    (tx_enable),
      .base      (tx_base),
      .size      (tx_size),
      .prod      (tx_prod),
      .cons      (tx_cons),
      .run       (tx_run),
      .busy      (tx_busy),
      .cons_adv  (tx_cons_adv),
      .done_int  (tx_done_int),
      .err_valid (tx_err_valid),
      .err_src   (tx_err_src),
      .err_resp  (tx_err_resp),
      .rdd_valid (rd_valid[RdTxDesc]),
      .rdd_ready (rd_ready[RdTxDesc]),
      .rdd_addr  (rd_addr[RdTxDesc]),
      .rdd_beats (rd_beats[RdTxDesc]),
      .rdb_valid (rd_valid[RdTxData]),
      .rdb_ready (rd_ready[RdTxData]),
      .rdb_addr  (rd_addr[RdTxData]),
      .rdb_beats (rd_beats[RdTxData]),
      .r_valid   (r_valid),
      .r_id      (r_id),
      .r_data    (r_data),
      .r_resp    (r_resp),
      .aw_valid  (wr_valid[WrTxWb]),
      .aw_ready  (wr_ready[WrTxWb]),
      .aw_addr   (wr_addr[WrTxWb]),
      .aw_beats  (wr_beats[WrTxWb]),
      .w_valid   (w_valid[WrTxWb]),
      .w_ready   (w_ready[WrTxWb]),
      .w_data    (w_data[WrTxWb]),
      .w_strb    (w_strb[WrTxWb]),
      .b_valid   (b_valid),
      .b_id      (b_id),
      .b_resp    (b_resp),
      .lookup    (lookup),
      .enq       (enq),
      .nopath_inc(nopath_inc),
      .set_valid (set_valid),
      .set_id    (set_id)
  );

  hu_hia_rx u_rx (
      .clk      (clk),
      .rst      (rst),
      .clear    (clear_q),
      .enable   (rx_enable),
      .base     (rx_base),
      .size     (rx_size),
      .prod     (rx_prod),
      .cons     (rx_cons),
      .run      (rx_run),
      .busy     (rx_busy),
      .out_empty(rx_out_empty),
      .cons_adv (rx_cons_adv),
      .done_int (rx_done_int),
      .err_valid(rx_err_valid),
      .err_src  (rx_err_src),
      .err_resp (rx_err_resp),
      .rdd_valid(rd_valid[RdRxDesc]),
      .rdd_ready(rd_ready[RdRxDesc]),
      .rdd_addr (rd_addr[RdRxDesc]),
      .rdd_beats(rd_beats[RdRxDesc]),
      .r_valid  (r_valid),
      .r_id     (r_id),
      .r_data   (r_data),
      .r_resp   (r_resp),
      .awd_valid(wr_valid[WrRxData]),
      .awd_ready(wr_ready[WrRxData]),
      .awd_addr (wr_addr[WrRxData]),
      .awd_beats(wr_beats[WrRxData]),
      .wd_valid (w_valid[WrRxData]),
      .wd_ready (w_ready[WrRxData]),
      .wd_data  (w_data[WrRxData]),
      .wd_strb  (w_strb[WrRxData]),
      .awb_valid(wr_valid[WrRxWb]),
      .awb_ready(wr_ready[WrRxWb]),
      .awb_addr (wr_addr[WrRxWb]),
      .awb_beats(wr_beats[WrRxWb]),
      .wb_valid (w_valid[WrRxWb]),
      .wb_ready (w_ready[WrRxWb]),
      .wb_data  (w_data[WrRxWb]),
      .wb_strb  (w_strb[WrRxWb]),
      .b_valid  (b_valid),
      .b_id     (b_id),
      .b_resp   (b_resp),
      .egr      (egr)
  );

  hu_hia_axi u_axi (
      .clk     (clk),
      .rst     (rst),
      .axi     (axi),
      .rd_valid(rd_valid),
      .rd_ready(rd_ready),
      .rd_addr (rd_addr),
      .rd_beats(rd_beats),
      .r_valid (r_valid),
      .r_id    (r_id),
      .r_data  (r_data),
      .r_resp  (r_resp),
      .wr_valid(wr_valid),
      .wr_ready(wr_ready),
      .wr_addr (wr_addr),
      .wr_beats(wr_beats),
      .w_valid (w_valid),
      .w_ready (w_ready),
      .w_data  (w_data),
      .w_strb  (w_strb),
      .b_valid (b_valid),
      .b_id    (b_id),
      .b_resp  (b_resp)
  );

  // Sleep idle, registered like the other units' store status. A beat
  // arriving from the crossbar and a request handed to the AXI channels count
  // too, because the buffer and the busy flags show them only a cycle later.
  always_ff @(posedge clk) begin
    idle <= rst || (!tx_busy && !rx_busy && rx_out_empty && !egr.valid && !(|rd_valid) &&
        !(|wr_valid));
  end

  // Counter events
  always_comb begin
    cnt.err_inc = '0;
    cnt.err_inc[ErrNoPath] = nopath_inc;
  end

  assign cnt.set_valid = set_valid;
  assign cnt.set_id = set_id;
  assign cnt.set_kind = SetPackets;

endmodule
