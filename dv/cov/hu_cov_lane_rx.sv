// Header faults, lengths, packet sequences and credit records at a lane ingress
module hu_cov_lane_rx
  import hu_pkg::*;
  import hu_own_pkg::*;
(
    input logic clk,
    input logic rst,

    input logic        lane_valid,
    input logic        lane_sop,
    input logic        lane_eop,
    input logic [31:0] lane_header,
    input logic        link_recovery,
    input logic        link_up,

    input logic        check_valid,
    input logic        check_sop,
    input logic [31:0] flip,
    input logic        hec_fixed,
    input logic        hec_bad,

    input logic  crec_valid,
    input crec_t crec
);

  logic [4:0] flip_bit;
  logic long_done_q;
  logic in_packet_q;
  logic [7:0] length_q;

  always_comb begin
    flip_bit = '0;
    for (int i = 0; i < 32; i++) if (flip[i]) flip_bit = 5'(i);
  end

  // One-bit header faults by bit position
  covergroup cg_hec_corrected with function sample (bit valid, logic [4:0] position);
    cp_bit: coverpoint position iff (valid) {bins bit_[] = {[0 : 31]};}
  endgroup

  // Credit records sent, with one or more cells returned
  covergroup cg_crec_sent with function sample (bit valid, crec_op_e op, bit many);
    cp_op: coverpoint op iff (valid) {
      bins add = {CrecAdd};
      bins set = {CrecSet};
      bins shared_set = {CrecSharedSet};
      bins sync = {CrecSync};
      bins sync_done = {CrecSyncDone};
    }
    cp_add_count: coverpoint many iff (valid && op == CrecAdd) {bins one = {0}; bins more = {1};}
  endgroup

  cg_hec_corrected cover_hec = new();
  cg_crec_sent cover_crec = new();

  always @(posedge clk) begin
    cover_hec.sample(!rst && check_valid && check_sop && hec_fixed, flip_bit);
    cover_crec.sample(!rst && crec_valid, crec.op, crec.count > 8'd1);
  end

  // Packet boundaries on the lane
  always_ff @(posedge clk) begin
    if (rst) begin
      in_packet_q <= 1'b0;
      long_done_q <= 1'b0;
      length_q <= '0;
    end else begin
      if (lane_valid && lane_sop) length_q <= lane_header[15:8];
      // Link loss and Recovery end the packet, so each cover fires at the change
      if (!link_up || link_recovery) in_packet_q <= 1'b0;
      else if (lane_valid) in_packet_q <= !lane_eop;
      long_done_q <= lane_valid && lane_eop && (lane_sop ? lane_header[15:8] : length_q) == 8'h00;
    end
  end

  c_hec_double :
  cover property (@(posedge clk) disable iff (rst) check_valid && check_sop && hec_bad);

  c_length_00 :
  cover property (@(posedge clk) disable iff (rst)
    lane_valid && lane_sop && lane_header[15:8] == 8'h00);

  // A 256-byte packet followed directly by a 4-byte one
  c_long_then_short :
  cover property (@(posedge clk) disable iff (rst)
    long_done_q && lane_valid && lane_sop && lane_header[15:8] == 8'h04);

  c_recovery_mid_packet :
  cover property (@(posedge clk) disable iff (rst) in_packet_q && link_recovery);

  c_down_mid_packet :
  cover property (@(posedge clk) disable iff (rst) in_packet_q && !link_up);

endmodule
