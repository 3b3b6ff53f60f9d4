// Register slave of the host interface adapter: ring registers, error and
// interrupt status, the interrupt holdoff timer and the wake cause
module hu_hia_regs
  import hu_hia_pkg::*;
(
    input logic clk,
    input logic rst,

           hu_axil_if.slave axil,
    output logic            irq,
    input  logic            asleep,

    // Transmit ring
    output logic      tx_enable,
    output axi_addr_t tx_base,
    output ring_idx_t tx_size,
    output ring_idx_t tx_prod,
    output ring_idx_t tx_cons,
    input  logic      tx_run,
    input  logic      tx_busy,
    input  logic      tx_cons_adv,
    input  logic      tx_done_int,
    input  logic      tx_err_valid,
    input  err_src_e  tx_err_src,
    input  axi_resp_t tx_err_resp,

    // Receive ring
    output logic      rx_enable,
    output axi_addr_t rx_base,
    output ring_idx_t rx_size,
    output ring_idx_t rx_prod,
    output ring_idx_t rx_cons,
    input  logic      rx_run,
    input  logic      rx_busy,
    input  logic      rx_cons_adv,
    input  logic      rx_done_int,
    input  logic      rx_err_valid,
    input  err_src_e  rx_err_src,
    input  axi_resp_t rx_err_resp
);

  logic                   wr_take;
  logic                   rd_take;
  reg_addr_t              wr_addr;
  logic      [      31:0] wr_data;
  logic      [      31:0] rd_data;

  logic                   tx_err;
  err_src_e               tx_src;
  axi_resp_t              tx_resp;
  logic                   rx_err;
  err_src_e               rx_src;
  axi_resp_t              rx_resp;
  logic      [NumInt-1:0] int_status;
  logic      [NumInt-1:0] int_mask;
  logic                   irq_en;
  holdoff_t               holdoff;
  holdoff_t               holdoff_left;
  logic                   tx_pend;
  logic                   rx_pend;
  logic                   report;
  logic                   tx_idle;
  logic                   rx_idle;
  logic      [NumInt-1:0] int_set;
  logic      [NumInt-1:0] int_clr;
  logic                   asleep_q;

  // AXI4-Lite handshakes: a write takes address and data together. The
  // readies leave without the reset, which the top adds at its ports, and a
  // take here still waits for the end of reset.
  assign axil.awready = axil.awvalid && axil.wvalid && !axil.bvalid;
  assign axil.wready = axil.awready;
  assign axil.arready = axil.arvalid && !axil.rvalid;
  assign wr_take = axil.awready && !rst;
  assign rd_take = axil.arready && !rst;
  assign wr_addr = {axil.awaddr[11:2], 2'b00};
  assign wr_data = axil.wdata;

  always_ff @(posedge clk) begin
    if (rst) begin
      axil.bvalid <= 1'b0;
      axil.rvalid <= 1'b0;
    end else begin
      if (wr_take) axil.bvalid <= 1'b1;
      else if (axil.bready) axil.bvalid <= 1'b0;
      if (rd_take) axil.rvalid <= 1'b1;
      else if (axil.rready) axil.rvalid <= 1'b0;
    end
  end

  assign axil.bresp = AxiRespOkay;
  assign axil.rresp = AxiRespOkay;

  always_ff @(posedge clk) begin
    if (rd_take) axil.rdata <= rd_data;
  end

  // Ring registers. Base, size and CONS take writes only while the ring is
  // stopped and idle, because the engines read them live.
  ring_idx_t tx_last;
  ring_idx_t rx_last;

  assign tx_idle = !tx_run && !tx_busy;
  assign rx_idle = !rx_run && !rx_busy;

  always_ff @(posedge clk) begin
    if (rst) begin
      tx_enable <= 1'b0;
      rx_enable <= 1'b0;
      tx_base   <= '0;
      tx_size   <= '0;
      tx_prod   <= '0;
      tx_cons   <= '0;
      rx_base   <= '0;
      rx_size   <= '0;
      rx_prod   <= '0;
      rx_cons   <= '0;
      int_mask  <= '0;
      irq_en    <= 1'b0;
      holdoff   <= '0;
    end else begin
      if (wr_take) begin
        unique case (wr_addr)
          RegCtrl: begin
            tx_enable <= wr_data[CtrlTxEn];
            rx_enable <= wr_data[CtrlRxEn];
          end
          RegIntMask: int_mask <= wr_data[NumInt-1:0];
          RegIntCtl: begin
            irq_en  <= wr_data[IntCtlEn];
            holdoff <= wr_data[IntCtlHoldoffLsb+:$bits(holdoff_t)];
          end
          RegTxBaseLo: if (tx_idle) tx_base[31:DescShift] <= wr_data[31:DescShift];
          RegTxBaseHi: if (tx_idle) tx_base[63:32] <= wr_data;
          RegTxSize: if (tx_idle) tx_size <= wr_data[15:0];
          RegTxProd: tx_prod <= wr_data[15:0];
          RegRxBaseLo: if (rx_idle) rx_base[31:DescShift] <= wr_data[31:DescShift];
          RegRxBaseHi: if (rx_idle) rx_base[63:32] <= wr_data;
          RegRxSize: if (rx_idle) rx_size <= wr_data[15:0];
          RegRxProd: rx_prod <= wr_data[15:0];
          default: ;
        endcase
      end

      // CONS: the engine advances it, the CM sets it while the ring is idle
      if (tx_cons_adv) tx_cons <= (tx_cons == tx_last) ? '0 : ring_idx_t'(increment(32'(tx_cons)));
      else if (wr_take && wr_addr == RegTxCons && tx_idle) tx_cons <= wr_data[15:0];
      if (rx_cons_adv) rx_cons <= (rx_cons == rx_last) ? '0 : ring_idx_t'(increment(32'(rx_cons)));
      else if (wr_take && wr_addr == RegRxCons && rx_idle) rx_cons <= wr_data[15:0];
    end
  end

  // Last index of each ring, registered because SIZE only changes while its
  // ring is idle, long before CONS next advances
  always_ff @(posedge clk) begin
    if (rst) begin
      tx_last <= '0;
      rx_last <= '0;
    end else begin
      tx_last <= tx_size - 1'b1;
      rx_last <= rx_size - 1'b1;
    end
  end

  // Error status, first error per ring
  always_ff @(posedge clk) begin
    if (rst) begin
      tx_err  <= 1'b0;
      tx_src  <= ErrSrcNone;
      tx_resp <= AxiRespOkay;
      rx_err  <= 1'b0;
      rx_src  <= ErrSrcNone;
      rx_resp <= AxiRespOkay;
    end else begin
      if (tx_err_valid && !tx_err) begin
        tx_err  <= 1'b1;
        tx_src  <= tx_err_src;
        tx_resp <= tx_err_resp;
      end else if (wr_take && wr_addr == RegErrStatus && wr_data[ErrTx]) begin
        tx_err  <= 1'b0;
        tx_src  <= ErrSrcNone;
        tx_resp <= AxiRespOkay;
      end
      if (rx_err_valid && !rx_err) begin
        rx_err  <= 1'b1;
        rx_src  <= rx_err_src;
        rx_resp <= rx_err_resp;
      end else if (wr_take && wr_addr == RegErrStatus && wr_data[ErrRx]) begin
        rx_err  <= 1'b0;
        rx_src  <= ErrSrcNone;
        rx_resp <= AxiRespOkay;
      end
    end
  end

  // Interrupt status and holdoff
  assign report = (tx_pend || rx_pend) && (holdoff_left == '0);

  always_comb begin
    int_set = '0;
    int_set[IntTxDone] = report && tx_pend;
    int_set[IntRxDone] = report && rx_pend;
    int_set[IntTxErr] = tx_err_valid;
    int_set[IntRxErr] = rx_err_valid;
    int_set[IntWake] = asleep_q && !asleep;
    int_clr = (wr_take && wr_addr == RegIntStatus) ? wr_data[NumInt-1:0] : '0;
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      int_status   <= '0;
      asleep_q     <= 1'b0;
      tx_pend      <= 1'b0;
      rx_pend      <= 1'b0;
      holdoff_left <= '0;
    end else begin
      int_status <= (int_status & ~int_clr) | int_set;
      asleep_q   <= asleep;
      tx_pend    <= (tx_pend && !report) || tx_done_int;
      rx_pend    <= (rx_pend && !report) || rx_done_int;
      if (report) holdoff_left <= holdoff;
      else if (holdoff_left != '0) holdoff_left <= holdoff_left - 1'b1;
    end
  end

  assign irq = irq_en && |(int_status & int_mask);

  // Read mux
  always_comb begin
    rd_data = '0;
    unique case ({
      axil.araddr[11:2], 2'b00
    })
      RegId: rd_data = HiaIdValue;
      RegCtrl: begin
        rd_data[CtrlTxEn]   = tx_enable;
        rd_data[CtrlRxEn]   = rx_enable;
        rd_data[CtrlTxBusy] = tx_busy;
        rd_data[CtrlRxBusy] = rx_busy;
        rd_data[CtrlTxRun]  = tx_run;
        rd_data[CtrlRxRun]  = rx_run;
        rd_data[CtrlSleep]  = asleep_q;
      end
      RegErrStatus: begin
        rd_data[ErrTx] = tx_err;
        rd_data[ErrRx] = rx_err;
        rd_data[ErrTxRespLsb+:2] = tx_resp;
        rd_data[ErrRxRespLsb+:2] = rx_resp;
        rd_data[ErrTxSrcLsb+:3] = tx_src;
        rd_data[ErrRxSrcLsb+:3] = rx_src;
      end
      RegIntStatus: rd_data[NumInt-1:0] = int_status;
      RegIntMask: rd_data[NumInt-1:0] = int_mask;
      RegIntCtl: begin
        rd_data[IntCtlEn] = irq_en;
        rd_data[IntCtlHoldoffLsb+:$bits(holdoff_t)] = holdoff;
      end
      RegTxBaseLo: rd_data = tx_base[31:0];
      RegTxBaseHi: rd_data = tx_base[63:32];
      RegTxSize: rd_data[15:0] = tx_size;
      RegTxProd: rd_data[15:0] = tx_prod;
      RegTxCons: rd_data[15:0] = tx_cons;
      RegRxBaseLo: rd_data = rx_base[31:0];
      RegRxBaseHi: rd_data = rx_base[63:32];
      RegRxSize: rd_data[15:0] = rx_size;
      RegRxProd: rd_data[15:0] = rx_prod;
      RegRxCons: rd_data[15:0] = rx_cons;
      default: ;
    endcase
  end

endmodule
