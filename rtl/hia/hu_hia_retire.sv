// Retirement of one ring: completions wait here in ring order for the
// response of their write-back, then move CONS or stop the ring. After a
// failure every later completion is dropped until the ring is idle and
// disabled.
module hu_hia_retire
  import hu_hia_pkg::*;
(
    input logic clk,
    input logic rst,
    input logic restart,

    // Completions in ring order
    input  logic  in_valid,
    output logic  in_ready,
    input  cmpl_t in_data,

    // Write-back responses of this ring
    input logic      b_valid,
    input axi_resp_t b_resp,

    output logic      pending,
    output logic      stopped,
    output logic      fail,
    output logic      cons_adv,
    output logic      done_int,
    output logic      err_valid,
    output err_src_e  err_src,
    output axi_resp_t err_resp
);

  localparam int unsigned WbBits = $clog2(WbQueue + 1);

  logic                   cq_valid;
  logic                   cq_pop;
  cmpl_t                  cq_head;
  logic      [WbBits-1:0] cq_count;
  logic                   bq_valid;
  axi_resp_t              bq_resp;
  logic      [WbBits-1:0] bq_count;
  logic                   unused_bq_ready;
  logic                   retire;
  logic                   retire_fail;
  logic                   unused_bits;

  assign unused_bits = ^{cq_head.desc_addr, cq_head.status, cq_count, bq_count, unused_bq_ready};

  hu_fifo #(
      .Width($bits(cmpl_t)),
      .Depth(WbQueue)
  ) u_cq (
      .clk      (clk),
      .rst      (rst),
      .flush    (1'b0),
      .in_valid (in_valid),
      .in_ready (in_ready),
      .in_data  (in_data),
      .out_valid(cq_valid),
      .out_ready(cq_pop),
      .out_data (cq_head),
      .count    (cq_count)
  );

  // Only completions with a write get a response, and at most WbQueue of
  // them are in the queue above, so this queue cannot overflow.
  hu_fifo #(
      .Width($bits(axi_resp_t)),
      .Depth(WbQueue)
  ) u_bq (
      .clk      (clk),
      .rst      (rst),
      .flush    (1'b0),
      .in_valid (b_valid),
      .in_ready (unused_bq_ready),
      .in_data  (b_resp),
      .out_valid(bq_valid),
      .out_ready(cq_pop && cq_head.write),
      .out_data (bq_resp),
      .count    (bq_count)
  );

  assign pending = cq_valid || bq_valid;
  assign cq_pop = cq_valid && (!cq_head.write || bq_valid);
  assign retire = cq_pop && !stopped;
  assign retire_fail = cq_head.failed || (cq_head.write && bq_resp != AxiRespOkay);
  assign fail = retire && retire_fail;

  always_ff @(posedge clk) begin
    if (rst) begin
      cons_adv  <= 1'b0;
      done_int  <= 1'b0;
      err_valid <= 1'b0;
      err_src   <= ErrSrcNone;
      err_resp  <= AxiRespOkay;
      stopped   <= 1'b0;
    end else begin
      cons_adv  <= retire && !retire_fail;
      done_int  <= retire && !retire_fail && cq_head.int_;
      err_valid <= fail;
      err_src   <= cq_head.failed ? cq_head.src : ErrSrcWb;
      err_resp  <= cq_head.failed ? cq_head.resp : bq_resp;
      if (fail) stopped <= 1'b1;
      else if (restart) stopped <= 1'b0;
    end
  end

endmodule
