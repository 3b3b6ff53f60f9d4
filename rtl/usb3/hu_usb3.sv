// USB3 protocol adapter. The transmit half segments link items into
// tunneled packets on the path at HopID 8, and the receive half reassembles
// data packets before the link sees them. Both carry traffic only while
// Path Enable and Valid are set, and remote termination also needs the link
// of the path's output adapter.
module hu_usb3
  import hu_pkg::*;
  import hu_own_pkg::*;
  import hu_build_pkg::*;
#(
    parameter build_e Build = BuildHost,
    parameter int unsigned Adp = 6
) (
    input logic clk,
    input logic rst,
    input logic clear,
    hu_u3_if.dst from_link,
    hu_u3_if.src to_link,
    hu_lookup_if.user lookup,
    hu_enq_if.src enq,
    hu_egr_if.egress egr,
    input adp_ctl_t ctl,
    input logic [NumAdp-1:0] adp_up,
    output logic remote_term,
    hu_cnt_if.src cnt
);

  localparam int unsigned InBeats = tx_buf_beats(Build, Adp);

  logic active;
  logic path_valid;
  path_entry_t path;
  logic seg_valid;
  logic seg_ready;
  logic seg_sop;
  logic seg_eop;
  beat_t seg_data;
  logic [3:0] seg_pdf;
  len_t seg_len;
  logic seg_drop;
  logic drop_no_path;
  logic drop_inactive;
  logic drop_sequence;
  logic drop_poison;
  logic out_adp_up;

  always_ff @(posedge clk) begin
    if (rst) active <= 1'b0;
    else active <= ctl.u3_path_enable && ctl.u3_valid;
  end

  // Path lookup

  // The entry at HopID 8 is read every cycle, so a rewrite by the connection
  // manager reaches the next segment without a request handshake.
  assign lookup.req   = !rst;
  assign lookup.hopid = Usb3OutHopId;

  always_ff @(posedge clk) begin
    if (rst || clear) begin
      path <= '0;
      path_valid <= 1'b0;
    end else if (lookup.valid) begin
      path <= lookup.entry;
      path_valid <= lookup.entry.dw1.valid;
    end
  end

  // Link to router

  hu_usb3_seg u_seg (
      .clk      (clk),
      .rst      (rst),
      .clear    (clear),
      .active   (active),
      .in_valid (from_link.valid),
      .in_ready (from_link.ready),
      .in_sop   (from_link.sop),
      .in_eop   (from_link.eop),
      .in_kind  (from_link.kind),
      .in_data  (from_link.data),
      .in_bytes (from_link.bytes),
      .out_valid(seg_valid),
      .out_ready(seg_ready),
      .out_sop  (seg_sop),
      .out_eop  (seg_eop),
      .out_data (seg_data),
      .out_pdf  (seg_pdf),
      .out_len  (seg_len)
  );

  // A segment that starts with no valid path is dropped whole.
  always_ff @(posedge clk) begin
    if (rst || clear) seg_drop <= 1'b0;
    else if (seg_valid && seg_ready && seg_sop) seg_drop <= !path_valid && !seg_eop;
    else if (seg_valid && seg_ready && seg_eop) seg_drop <= 1'b0;
  end

  assign drop_no_path = seg_valid && seg_sop && !path_valid;
  assign seg_ready = enq.ready || drop_no_path || (seg_drop && !seg_sop);

  assign enq.valid = seg_valid && !drop_no_path && !(seg_drop && !seg_sop);
  assign enq.sop = seg_sop;
  assign enq.eop = seg_eop;
  assign enq.data = seg_data;
  assign enq.poison = 1'b0;
  assign enq.desc = '{
          pdf: seg_pdf,
          suppid: 1'b0,
          len: seg_len,
          in_adp: adp_t'(Adp),
          in_hopid: Usb3OutHopId,
          out_adp: adp_t'(path.dw0.out_adapter),
          out_hopid: path.dw0.out_hopid
      };

  // Router to link

  hu_usb3_rsm #(
      .InBeats(InBeats)
  ) u_rsm (
      .clk          (clk),
      .rst          (rst),
      .clear        (clear),
      .active       (active),
      .in_valid     (egr.valid),
      .in_sop       (egr.sop),
      .in_eop       (egr.eop),
      .in_data      (egr.data),
      .in_desc      (egr.desc),
      .in_poison    (egr.poison),
      .room_ret     (egr.room_ret),
      .out_valid    (to_link.valid),
      .out_ready    (to_link.ready),
      .out_sop      (to_link.sop),
      .out_eop      (to_link.eop),
      .out_kind     (to_link.kind),
      .out_data     (to_link.data),
      .out_bytes    (to_link.bytes),
      .drop_inactive(drop_inactive),
      .drop_sequence(drop_sequence),
      .drop_poison  (drop_poison)
  );

  assign egr.ded_ok = '1;
  assign egr.shared_ok = 1'b1;
  assign egr.hold = 1'b0;
  assign egr.discard = 1'b0;

  // Remote termination

  assign out_adp_up = (path.dw0.out_adapter < adp_field_t'(NumAdp))
      && adp_up[path.dw0.out_adapter[2:0]];

  always_ff @(posedge clk) begin
    if (rst || clear) remote_term <= 1'b0;
    else remote_term <= active && ctl.u3_path_enable && ctl.u3_valid && out_adp_up;
  end

  // Counters

  always_comb begin
    cnt.err_inc = '0;
    cnt.err_inc[ErrNoPath] = drop_no_path || drop_inactive;
    cnt.err_inc[ErrFraming] = drop_sequence;
    cnt.err_inc[ErrPoisoned] = drop_poison;
  end

  assign cnt.set_valid = 1'b0;
  assign cnt.set_id = '0;
  assign cnt.set_kind = SetPackets;

endmodule
