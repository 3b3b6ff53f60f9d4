// Header faults, start and end DWs, packet sequences and credit records at a lane ingress
module hu_cov_lane_rx
  import hu_pkg::*;
  import hu_own_pkg::*;
(
    input logic clk,
    input logic rst,

    input logic          lane_valid,
    input logic          lane_sop,
    input dwidx_t        lane_sop_dw,
    input logic          lane_eop,
    input dwidx_t        lane_eop_dw,
    input logic   [31:0] lane_header,
    input logic          link_recovery,
    input logic          link_up,

    input logic        check_valid,
    input logic        check_sop,
    input logic [31:0] flip,
    input logic        hec_fixed,
    input logic        hec_bad,

    input logic overrun,

    input logic  rec_valid,
    input crec_t rec
);

  logic [4:0] flip_bit;
  logic       in_packet_q;
  logic [7:0] last_length_q;
  logic       beat_seen;
  logic       start_ends;

  always_comb begin
    flip_bit = '0;
    for (int i = 0; i < 32; i++) if (flip[i]) flip_bit = 5'(i);
  end

  assign beat_seen  = lane_valid && link_up && !link_recovery;
  assign start_ends = lane_eop && (lane_eop_dw >= lane_sop_dw);

  // One-bit header faults by bit position
  covergroup cg_hec_corrected with function sample (bit valid, logic [4:0] position);
    cp_bit: coverpoint position iff (valid) {bins bit_[] = {[0 : 31]};}
  endgroup

  // Start DW of every packet, and the last DW of every end
  covergroup cg_lane_dws with function sample (
      bit has_start, dwidx_t start_dw, bit has_end, dwidx_t end_dw
  );
    cp_start: coverpoint start_dw iff (has_start) {bins dw[] = {[0 : 7]};}
    cp_end: coverpoint end_dw iff (has_end) {bins dw[] = {[0 : 7]};}
  endgroup

  // Credit records given to the buffer, which are those sent on the link and
  // the RELEASEs, with one or more cells returned
  covergroup cg_crec_sent with function sample (bit valid, crec_op_e op, bit many);
    cp_op: coverpoint op iff (valid) {
      bins add = {CrecAdd};
      bins set = {CrecSet};
      bins shared_set = {CrecSharedSet};
      bins sync = {CrecSync};
      bins sync_done = {CrecSyncDone};
      bins release_record = {CrecRelease};
    }
    cp_add_count: coverpoint many iff (valid && op == CrecAdd) {bins one = {0}; bins more = {1};}
  endgroup

  cg_hec_corrected cover_hec = new();
  cg_lane_dws cover_dws = new();
  cg_crec_sent cover_crec = new();

  always @(posedge clk) begin
    cover_hec.sample(!rst && check_valid && check_sop && hec_fixed, flip_bit);
    cover_dws.sample(!rst && beat_seen && lane_sop, lane_sop_dw, !rst && beat_seen && lane_eop,
                     lane_eop_dw);
    cover_crec.sample(!rst && rec_valid, rec.op, rec.count > 8'd1);
  end

  // Packet boundaries on the lane
  always_ff @(posedge clk) begin
    if (rst) begin
      in_packet_q   <= 1'b0;
      last_length_q <= '0;
    end else begin
      if (beat_seen && lane_sop) last_length_q <= lane_header[15:8];
      // Link loss and Recovery end the packet, so each cover fires at the change
      if (!beat_seen) in_packet_q <= 1'b0;
      else if (lane_sop) in_packet_q <= !start_ends;
      else if (lane_eop) in_packet_q <= 1'b0;
    end
  end

  c_hec_double :
  cover property (@(posedge clk) disable iff (rst) check_valid && check_sop && hec_bad);

  c_length_00 :
  cover property (@(posedge clk) disable iff (rst)
    beat_seen && lane_sop && lane_header[15:8] == 8'h00);

  // A 256-byte packet followed directly by a 4-byte one
  c_long_then_short :
  cover property (@(posedge clk) disable iff (rst)
    beat_seen && lane_sop && last_length_q == 8'h00 && lane_header[15:8] == 8'h04);

  // One beat holding the end of one packet and the start of the next
  c_end_and_start :
  cover property (@(posedge clk) disable iff (rst)
    beat_seen && in_packet_q && lane_sop && lane_eop && lane_eop_dw < lane_sop_dw);

  // A start that arrives while a packet is open without its end
  c_start_cuts_packet :
  cover property (@(posedge clk) disable iff (rst)
    beat_seen && in_packet_q && lane_sop && !(lane_eop && lane_eop_dw < lane_sop_dw));

  c_recovery_mid_packet :
  cover property (@(posedge clk) disable iff (rst) in_packet_q && link_recovery);

  c_down_mid_packet :
  cover property (@(posedge clk) disable iff (rst) in_packet_q && !link_up);

  // The start that would have shared the beat of the missing end is lost
  c_down_at_shared_beat :
  cover property (@(posedge clk) disable iff (rst)
    in_packet_q && !link_up && lane_valid && lane_sop && lane_eop && lane_eop_dw < lane_sop_dw);

  c_overrun :
  cover property (@(posedge clk) disable iff (rst) overrun);

endmodule
