// Credit records taken, start and end DWs, and Recovery during a packet at a lane egress
module hu_cov_lane_tx
  import hu_pkg::*;
  import hu_own_pkg::*;
(
    input logic clk,
    input logic rst,

    input logic   lane_valid,
    input logic   lane_ready,
    input logic   lane_sop,
    input logic   lane_eop,
    input dwidx_t lane_sop_dw,
    input dwidx_t lane_eop_dw,
    input logic   lane_poison,
    input logic   link_recovery,

    input logic  crec_valid,
    input crec_t crec
);

  logic in_packet_q;
  logic taken;

  assign taken = lane_valid && lane_ready;

  covergroup cg_crec_received with function sample (bit valid, crec_op_e op, bit held);
    cp_op: coverpoint op iff (valid) {
      bins add = {CrecAdd};
      bins set = {CrecSet};
      bins shared_set = {CrecSharedSet};
      bins sync = {CrecSync};
      bins sync_done = {CrecSyncDone};
    }
    cp_sync_held: coverpoint held iff (valid && op == CrecSync) {bins none = {0}; bins some = {1};}
  endgroup

  // Every start and end DW, ends shared with the next start, poisoned ends
  covergroup cg_beat with function sample (
      bit sop, bit eop, bit shared, dwidx_t sop_dw, dwidx_t eop_dw, bit poison
  );
    cp_sop_dw: coverpoint sop_dw iff (sop) {bins dw[] = {[0 : 7]};}
    cp_eop_dw: coverpoint eop_dw iff (eop) {bins dw[] = {[0 : 7]};}
    cp_shared_eop_dw: coverpoint eop_dw iff (shared) {bins dw[] = {[0 : 6]};}
    cp_poison: coverpoint poison iff (eop) {bins clean = {0}; bins poisoned = {1};}
  endgroup

  cg_crec_received cover_crec = new();
  cg_beat cover_beat = new();

  always @(posedge clk) begin
    cover_crec.sample(!rst && crec_valid, crec.op, crec.held != '0);
    cover_beat.sample(!rst && taken && lane_sop, !rst && taken && lane_eop,
                      !rst && taken && lane_sop && lane_eop && in_packet_q, lane_sop_dw,
                      lane_eop_dw, lane_poison);
  end

  always_ff @(posedge clk) begin
    if (rst || link_recovery) in_packet_q <= 1'b0;
    else if (taken)
      in_packet_q <= lane_sop ? !(lane_eop && !in_packet_q) : in_packet_q && !lane_eop;
  end

  // Recovery after some beats of a packet were handed over
  c_recovery_mid_packet :
  cover property (@(posedge clk) disable iff (rst) in_packet_q && link_recovery);

  // Recovery withdraws a beat that ends the open packet and starts the next
  c_recovery_shared_beat :
  cover property (@(posedge clk) disable iff (rst)
    lane_valid && lane_sop && lane_eop && in_packet_q ##1 link_recovery);

  c_back_to_back :
  cover property (@(posedge clk) disable iff (rst) taken && lane_eop ##1 lane_valid && lane_sop);

endmodule
