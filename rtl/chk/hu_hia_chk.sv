// AXI4, AXI4-Lite and router-side protocol checks of the host interface adapter
module hu_hia_chk
  import hu_pkg::*;
(
    input logic clk,
    input logic rst,
    input logic clear,

    // AXI4 master
    input logic         arvalid,
    input logic         arready,
    input logic [  3:0] arid,
    input logic [ 63:0] araddr,
    input logic [  7:0] arlen,
    input logic [  2:0] arsize,
    input logic [  1:0] arburst,
    input logic         rvalid,
    input logic         rready,
    input logic [  3:0] rid,
    input logic         rlast,
    input logic         awvalid,
    input logic         awready,
    input logic [  3:0] awid,
    input logic [ 63:0] awaddr,
    input logic [  7:0] awlen,
    input logic [  2:0] awsize,
    input logic [  1:0] awburst,
    input logic         wvalid,
    input logic         wready,
    input logic [255:0] wdata,
    input logic [ 31:0] wstrb,
    input logic         wlast,
    input logic         bvalid,
    input logic         bready,
    input logic [  3:0] bid,

    // AXI4-Lite slave
    input logic        s_awvalid,
    input logic        s_awready,
    input logic        s_wvalid,
    input logic        s_wready,
    input logic        s_bvalid,
    input logic        s_bready,
    input logic [ 1:0] s_bresp,
    input logic        s_arvalid,
    input logic        s_arready,
    input logic        s_rvalid,
    input logic        s_rready,
    input logic [31:0] s_rdata,
    input logic [ 1:0] s_rresp,

    // Into the router
    input logic      enq_valid,
    input logic      enq_ready,
    input logic      enq_sop,
    input logic      enq_eop,
    input beat_t     enq_data,
    input pkt_desc_t enq_desc,

    // From the crossbar
    input logic egr_valid,
    input logic room_ret
);

  localparam int unsigned NumIds = 16;
  localparam int unsigned OrderDepth = 16;
  localparam int unsigned Room = hu_build_pkg::ProtoTxBufBeats;

  // Bursts outstanding per ID, and AW lengths whose W beats are not all sent
  logic     [7:0] rd_open   [    NumIds];
  logic     [7:0] wr_open   [    NumIds];
  logic     [7:0] aw_len_q  [OrderDepth];
  logic     [4:0] aw_head;
  logic     [4:0] aw_tail;
  logic     [7:0] w_beat;
  logic           w_pending;
  logic     [8:0] room;
  logic           enq_open;
  beatcnt_t       enq_beats;
  beatcnt_t       enq_left;

  assign w_pending = (aw_head != aw_tail);
  assign enq_beats = len_beats(enq_desc.len);

  always_ff @(posedge clk) begin
    if (rst) begin
      for (int i = 0; i < NumIds; i++) begin
        rd_open[i] <= '0;
        wr_open[i] <= '0;
      end
      aw_head  <= '0;
      aw_tail  <= '0;
      w_beat   <= '0;
      room     <= 9'(Room);
      enq_open <= 1'b0;
      enq_left <= '0;
    end else begin
      for (int i = 0; i < NumIds; i++) begin
        rd_open[i] <= rd_open[i] + 8'(arvalid && arready && arid == 4'(i)) -
            8'(rvalid && rready && rlast && rid == 4'(i));
        wr_open[i] <= wr_open[i] + 8'(awvalid && awready && awid == 4'(i)) -
            8'(bvalid && bready && bid == 4'(i));
      end
      if (awvalid && awready) begin
        aw_len_q[aw_tail[3:0]] <= awlen;
        aw_tail <= aw_tail + 1'b1;
      end
      if (wvalid && wready) begin
        if (wlast) begin
          w_beat  <= '0;
          aw_head <= aw_head + 1'b1;
        end else begin
          w_beat <= w_beat + 1'b1;
        end
      end
      // The crossbar counts the whole buffer again after a clear
      if (clear) room <= 9'(Room);
      else room <= room - 9'(egr_valid) + 9'(room_ret);
      if (clear) begin
        enq_open <= 1'b0;
      end else if (enq_valid && enq_ready) begin
        enq_open <= !enq_eop;
        enq_left <= enq_sop ? enq_beats - 1'b1 : enq_left - 1'b1;
      end
    end
  end

  // AXI4 channels hold their payload until taken
  assert property (@(posedge clk) disable iff (rst)
      !rst && arvalid && !arready |=> arvalid && $stable(
      {arid, araddr, arlen, arsize, arburst}
  ))
  else $error("AR changed while stalled");

  assert property (@(posedge clk) disable iff (rst)
      !rst && awvalid && !awready |=> awvalid && $stable(
      {awid, awaddr, awlen, awsize, awburst}
  ))
  else $error("AW changed while stalled");

  assert property (@(posedge clk) disable iff (rst) !rst && wvalid && !wready |=> wvalid && $stable(
      {wdata, wstrb, wlast}
  ))
  else $error("W changed while stalled");

  // Bursts: 32-byte INCR beats, at most eight, inside one 4 KiB page
  assert property (@(posedge clk) disable iff (rst)
      arvalid |-> arsize == 3'd5 && arburst == 2'b01 && arlen < 8'd8 && araddr[4:0] == '0 &&
      {1'b0, araddr[11:5]} + {1'b0, arlen[6:0]} < 8'd128)
  else $error("AR burst %h len %0d is not allowed", araddr, arlen);

  assert property (@(posedge clk) disable iff (rst)
      awvalid |-> awsize == 3'd5 && awburst == 2'b01 && awlen < 8'd8 && awaddr[4:0] == '0 &&
      {1'b0, awaddr[11:5]} + {1'b0, awlen[6:0]} < 8'd128)
  else $error("AW burst %h len %0d is not allowed", awaddr, awlen);

  // wlast marks exactly the last beat of the oldest open AW
  assert property (@(posedge clk) disable iff (rst)
      wvalid && w_pending |-> wlast == (w_beat == aw_len_q[aw_head[3:0]]))
  else $error("wlast on beat %0d of a burst of %0d", w_beat + 1, aw_len_q[aw_head[3:0]] + 1);

  // Responses only for bursts that were issued
  assert property (@(posedge clk) disable iff (rst) rvalid |-> rd_open[rid] != '0)
  else $error("R beat for ID %0d with no read outstanding", rid);

  assert property (@(posedge clk) disable iff (rst) bvalid |-> wr_open[bid] != '0)
  else $error("B for ID %0d with no write outstanding", bid);

  // Response channels are always taken. The top holds these readies and the
  // AXI4-Lite ones low in reset.
  assert property (@(posedge clk) rready && bready)
  else $error("R or B not ready");

  // AXI4-Lite: responses held until taken, one write and one read at a time
  assert property (@(posedge clk) disable iff (rst)
      !rst && s_bvalid && !s_bready |=> s_bvalid && $stable(
      s_bresp
  ))
  else $error("AXI4-Lite B changed while stalled");

  assert property (@(posedge clk) disable iff (rst)
      !rst && s_rvalid && !s_rready |=> s_rvalid && $stable(
      {s_rdata, s_rresp}
  ))
  else $error("AXI4-Lite R changed while stalled");

  assert property (@(posedge clk) disable iff (rst)
      s_awready |-> s_awvalid && s_wvalid && s_wready && !s_bvalid)
  else $error("AXI4-Lite write taken without address and data together");

  assert property (@(posedge clk) disable iff (rst) s_arready |-> s_arvalid && !s_rvalid)
  else $error("AXI4-Lite read taken with a response pending");

  // Into the router: held while stalled, framed by the length. A clear
  // drops the beat on offer, because the buffer behind enq is emptied too.
  assert property (@(posedge clk) disable iff (rst)
      !rst && enq_valid && !enq_ready && !clear |=> enq_valid && $stable(
      {enq_sop, enq_eop, enq_data, enq_desc}
  ))
  else $error("enq changed while stalled");

  assert property (@(posedge clk) disable iff (rst) enq_valid && !clear |-> enq_sop == !enq_open)
  else $error("enq sop out of place");

  assert property (@(posedge clk) disable iff (rst)
      enq_valid && enq_sop && !clear |-> enq_eop == (enq_beats == beatcnt_t'(1)))
  else $error("enq eop on the first beat does not match the length");

  assert property (@(posedge clk) disable iff (rst)
      enq_valid && !enq_sop && !clear |-> enq_eop == (enq_left == beatcnt_t'(1)))
  else $error("enq eop does not match the length");

  // Output buffer: room returned only for beats received
  assert property (@(posedge clk) disable iff (rst) room <= 9'(Room))
  else $error("room returned beyond the output buffer");

endmodule
