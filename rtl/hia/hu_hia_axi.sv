// AXI4 channel sharing for the host interface adapter. Read and write
// requests from the ring engines are granted round robin into registered
// AR and AW outputs. W beats follow the AW order, which we keep in a small
// FIFO of the granted source and burst length, and R and B are registered
// once and offered to every engine, which picks its own by ID.
module hu_hia_axi
  import hu_pkg::*;
  import hu_hia_pkg::*;
(
    input logic clk,
    input logic rst,

    hu_axi_if.master axi,

    // Read requests
    input  logic      [NumRdSrc-1:0] rd_valid,
    output logic      [NumRdSrc-1:0] rd_ready,
    input  axi_addr_t                rd_addr [NumRdSrc],
    input  beatcnt_t                 rd_beats[NumRdSrc],

    // Read data, to every engine
    output logic                      r_valid,
    output logic      [AxiIdBits-1:0] r_id,
    output beat_t                     r_data,
    output axi_resp_t                 r_resp,

    // Write requests
    input  logic      [NumWrSrc-1:0] wr_valid,
    output logic      [NumWrSrc-1:0] wr_ready,
    input  axi_addr_t                wr_addr [NumWrSrc],
    input  beatcnt_t                 wr_beats[NumWrSrc],

    // Write beats
    input  logic  [NumWrSrc-1:0] w_valid,
    output logic  [NumWrSrc-1:0] w_ready,
    input  beat_t                w_data [NumWrSrc],
    input  strb_t                w_strb [NumWrSrc],

    // Write responses, to every engine
    output logic                      b_valid,
    output logic      [AxiIdBits-1:0] b_id,
    output axi_resp_t                 b_resp
);

  localparam int unsigned SrcBits = 2;

  typedef struct packed {
    logic [SrcBits-1:0] src;
    beatcnt_t           beats;
  } order_t;

  function automatic logic [AxiIdBits-1:0] rd_id(input logic [SrcBits-1:0] src);
    unique case (32'(src))
      RdTxDesc: return IdTxDesc;
      RdTxData: return IdTxData;
      default:  return IdRxDesc;
    endcase
  endfunction

  function automatic logic [AxiIdBits-1:0] wr_id(input logic [SrcBits-1:0] src);
    unique case (32'(src))
      WrTxWb:   return IdTxWb;
      WrRxData: return IdRxData;
      default:  return IdRxWb;
    endcase
  endfunction

  // Round robin over three requesters, starting after the last grant
  function automatic logic [SrcBits-1:0] rr_pick(input logic [2:0] req,
                                                 input logic [SrcBits-1:0] last);
    logic [SrcBits-1:0] first;
    logic [SrcBits-1:0] second;
    logic [SrcBits-1:0] third;
    unique case (last)
      2'd0: begin
        first  = 2'd1;
        second = 2'd2;
        third  = 2'd0;
      end
      2'd1: begin
        first  = 2'd2;
        second = 2'd0;
        third  = 2'd1;
      end
      default: begin
        first  = 2'd0;
        second = 2'd1;
        third  = 2'd2;
      end
    endcase
    if (req[first]) return first;
    if (req[second]) return second;
    return third;
  endfunction

  // Selected requester
  axi_addr_t                 ar_addr_sel;
  beatcnt_t                  ar_beats_sel;
  axi_addr_t                 aw_addr_sel;
  beatcnt_t                  aw_beats_sel;
  logic                      w_valid_sel;
  beat_t                     w_data_sel;
  strb_t                     w_strb_sel;

  // Read address channel. A skid register behind the AR output keeps
  // ARREADY off the requesters' paths: a request is taken while the skid is
  // empty, and ARREADY only chooses between holding and moving up.
  logic                      ar_take;
  logic      [  SrcBits-1:0] ar_grant;
  logic      [  SrcBits-1:0] ar_last;
  logic                      ar_out_free;
  logic                      skid_valid;
  logic      [AxiIdBits-1:0] skid_id;
  axi_addr_t                 skid_addr;
  logic      [          7:0] skid_len;

  assign ar_take     = (|rd_valid) && !skid_valid && !rst;
  assign ar_grant    = rr_pick(rd_valid, ar_last);
  assign ar_out_free = !axi.arvalid || axi.arready;

  always_comb begin
    rd_ready = '0;
    if (ar_take) rd_ready[ar_grant] = 1'b1;
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      axi.arvalid <= 1'b0;
      skid_valid  <= 1'b0;
      ar_last     <= '0;
    end else begin
      if (ar_take) ar_last <= ar_grant;
      if (ar_out_free) begin
        axi.arvalid <= skid_valid || ar_take;
        skid_valid  <= 1'b0;
      end else if (ar_take) begin
        skid_valid <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (ar_out_free && skid_valid) begin
      axi.arid   <= skid_id;
      axi.araddr <= skid_addr;
      axi.arlen  <= skid_len;
    end else if (ar_out_free && ar_take) begin
      axi.arid   <= rd_id(ar_grant);
      axi.araddr <= ar_addr_sel;
      axi.arlen  <= 8'(ar_beats_sel - 1'b1);
    end
  end

  always_ff @(posedge clk) begin
    if (ar_take && !ar_out_free) begin
      skid_id   <= rd_id(ar_grant);
      skid_addr <= ar_addr_sel;
      skid_len  <= 8'(ar_beats_sel - 1'b1);
    end
  end

  assign axi.arsize  = AxiSize32;
  assign axi.arburst = AxiBurstIncr;

  // Read data, registered once
  assign axi.rready  = 1'b1;

  always_ff @(posedge clk) begin
    if (rst) begin
      r_valid <= 1'b0;
    end else begin
      r_valid <= axi.rvalid;
    end
  end

  always_ff @(posedge clk) begin
    r_id   <= axi.rid;
    r_data <= axi.rdata;
    r_resp <= axi.rresp;
  end

  // Write address channel
  logic   [$clog2(WrOrderDepth+1)-1:0] unused_order_count;
  logic                                aw_take;
  logic   [               SrcBits-1:0] aw_grant;
  logic   [               SrcBits-1:0] aw_last;
  logic                                order_in_ready;
  logic                                order_valid;
  logic                                order_pop;
  order_t                              order_head;
  order_t                              order_new;

  assign aw_take = (|wr_valid) && (!axi.awvalid || axi.awready) && order_in_ready && !rst;
  assign aw_grant = rr_pick(wr_valid, aw_last);
  assign order_new.src = aw_grant;
  assign order_new.beats = aw_beats_sel;

  always_comb begin
    wr_ready = '0;
    if (aw_take) wr_ready[aw_grant] = 1'b1;
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      axi.awvalid <= 1'b0;
      aw_last     <= '0;
    end else begin
      if (aw_take) begin
        axi.awvalid <= 1'b1;
        aw_last     <= aw_grant;
      end else if (axi.awready) begin
        axi.awvalid <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (aw_take) begin
      axi.awid   <= wr_id(aw_grant);
      axi.awaddr <= aw_addr_sel;
      axi.awlen  <= 8'(aw_beats_sel - 1'b1);
    end
  end

  assign axi.awsize  = AxiSize32;
  assign axi.awburst = AxiBurstIncr;

  hu_fifo #(
      .Width($bits(order_t)),
      .Depth(WrOrderDepth)
  ) u_order (
      .clk      (clk),
      .rst      (rst),
      .flush    (1'b0),
      .in_valid (aw_take),
      .in_ready (order_in_ready),
      .in_data  (order_new),
      .out_valid(order_valid),
      .out_ready(order_pop),
      .out_data (order_head),
      .count    (unused_order_count)
  );

  // Selected requester, as explicit three-way muxes
  always_comb begin
    unique case (ar_grant)
      2'd0: begin
        ar_addr_sel  = rd_addr[0];
        ar_beats_sel = rd_beats[0];
      end
      2'd1: begin
        ar_addr_sel  = rd_addr[1];
        ar_beats_sel = rd_beats[1];
      end
      default: begin
        ar_addr_sel  = rd_addr[2];
        ar_beats_sel = rd_beats[2];
      end
    endcase
  end

  always_comb begin
    unique case (aw_grant)
      2'd0: begin
        aw_addr_sel  = wr_addr[0];
        aw_beats_sel = wr_beats[0];
      end
      2'd1: begin
        aw_addr_sel  = wr_addr[1];
        aw_beats_sel = wr_beats[1];
      end
      default: begin
        aw_addr_sel  = wr_addr[2];
        aw_beats_sel = wr_beats[2];
      end
    endcase
  end

  always_comb begin
    unique case (order_head.src)
      2'd0: begin
        w_valid_sel = w_valid[0];
        w_data_sel  = w_data[0];
        w_strb_sel  = w_strb[0];
      end
      2'd1: begin
        w_valid_sel = w_valid[1];
        w_data_sel  = w_data[1];
        w_strb_sel  = w_strb[1];
      end
      default: begin
        w_valid_sel = w_valid[2];
        w_data_sel  = w_data[2];
        w_strb_sel  = w_strb[2];
      end
    endcase
  end

  // Write data in AW order
  beatcnt_t w_count;
  logic     w_load;
  logic     w_final;

  assign w_load = order_valid && w_valid_sel && (!axi.wvalid || axi.wready) && !rst;
  assign w_final = (w_count == order_head.beats - 1'b1);
  assign order_pop = w_load && w_final;

  always_comb begin
    w_ready = '0;
    if (w_load) w_ready[order_head.src] = 1'b1;
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      axi.wvalid <= 1'b0;
      axi.wlast  <= 1'b0;
      w_count    <= '0;
    end else begin
      if (w_load) begin
        axi.wvalid <= 1'b1;
        axi.wlast  <= w_final;
        w_count    <= w_final ? '0 : w_count + 1'b1;
      end else if (axi.wready) begin
        axi.wvalid <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (w_load) begin
      axi.wdata <= w_data_sel;
      axi.wstrb <= w_strb_sel;
    end
  end

  // Write responses, registered once
  assign axi.bready = 1'b1;

  always_ff @(posedge clk) begin
    if (rst) begin
      b_valid <= 1'b0;
    end else begin
      b_valid <= axi.bvalid;
    end
  end

  always_ff @(posedge clk) begin
    b_id   <= axi.bid;
    b_resp <= axi.bresp;
  end

endmodule
