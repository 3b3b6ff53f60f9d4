// Credit records taken and Recovery during a packet at a lane egress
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
    input dwcnt_t lane_dws,
    input logic   lane_poison,
    input logic   link_recovery,

    input logic  crec_valid,
    input crec_t crec
);

  logic in_packet_q;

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

  // DWs on the last beat, so every padding length, and poisoned ends
  covergroup cg_last_beat with function sample (bit valid, dwcnt_t dws, bit poison);
    cp_dws: coverpoint dws iff (valid) {bins dws[] = {[1 : 8]};}
    cp_poison: coverpoint poison iff (valid) {bins clean = {0}; bins poisoned = {1};}
  endgroup

  cg_crec_received cover_crec = new();
  cg_last_beat cover_last = new();

  always @(posedge clk) begin
    cover_crec.sample(!rst && crec_valid, crec.op, crec.held != '0);
    cover_last.sample(!rst && lane_valid && lane_ready && lane_eop, lane_dws, lane_poison);
  end

  always_ff @(posedge clk) begin
    if (rst || link_recovery) in_packet_q <= 1'b0;
    else if (lane_valid && lane_ready) in_packet_q <= !lane_eop;
  end

  // Recovery after some beats of a packet were handed over
  c_recovery_mid_packet :
  cover property (@(posedge clk) disable iff (rst) in_packet_q && link_recovery);

  c_back_to_back :
  cover property (@(posedge clk) disable iff (rst)
    lane_valid && lane_ready && lane_eop ##1 lane_valid && lane_sop);

endmodule
