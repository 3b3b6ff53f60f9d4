// USB3 protocol adapter. The transmit half segments link items into
// tunneled packets on the path at HopID 8, and the receive half reassembles
// data packets before the link sees them. Both carry traffic only while
// Path Enable and Valid are set and entry 8 of the path table is valid, and
// remote termination also needs the link of the path's output adapter.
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
    // Lane Disable, Lock and DHP of the control word belong to lane adapters
    /* verilator lint_off UNUSEDSIGNAL */
    input adp_ctl_t ctl,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic [NumAdp-1:0] adp_up,
    output logic remote_term,
    output logic empty,
    hu_cnt_if.src cnt
);

  localparam int unsigned InBeats = tx_buf_beats(Build, Adp);

  path_entry_t path;
  path_entry_t path_now;
  logic active_now;
  logic active;
  logic keep;
  logic out_adp_up;

  logic seg_valid;
  logic seg_ready;
  logic seg_sop;
  logic seg_eop;
  beat_t seg_data;
  logic [3:0] seg_pdf;
  len_t seg_len;

  logic tx_drop_nopath;
  logic tx_drop_framing;
  logic rx_drop_inactive;
  logic rx_drop_framing;
  logic rx_drop_poison;
  logic [7:0] framing_owed;
  logic [7:0] nopath_owed;
  logic seg_idle;
  logic rsm_idle;
  logic rsm_clear_cuts;
  logic [NumErrCnt-1:0] err_q;
  logic set_valid_q;
  logic [10:0] set_id_q;
  logic clear_q;

  // Router clear, registered at the input
  always_ff @(posedge clk) begin
    if (rst) clear_q <= 1'b0;
    else clear_q <= clear;
  end

  // Path lookup

  // The entry at HopID 8 is read every cycle, so a rewrite by the connection
  // manager reaches the next segment without a request handshake. The request
  // is tied high rather than gated by reset, because the table's own request
  // register is reset and a path from the reset to this output would miss
  // the timing budget between units.
  assign lookup.req = 1'b1;
  assign lookup.hopid = Usb3OutHopId;
  assign path_now = lookup.valid ? lookup.entry : path;

  always_ff @(posedge clk) begin
    if (rst || clear_q) path <= '0;
    else path <= path_now;
  end

  // Path activity and remote termination

  assign out_adp_up = (path_now.dw0.out_adapter < adp_field_t'(NumAdp))
      && adp_up[adp_t'(path_now.dw0.out_adapter)];
  assign active_now = ctl.u3_path_enable && ctl.u3_valid && path_now.dw1.valid;

  always_ff @(posedge clk) begin
    if (rst || clear_q) begin
      active <= 1'b0;
      keep <= 1'b0;
    end else begin
      active <= active_now;
      keep <= active_now && out_adp_up;
    end
  end

  // remote_term equals keep, and synthesis would join the two, so the port
  // would carry every load of keep inside the adapter. The attribute keeps
  // a flip-flop of its own for the port.
  (* keep *)
  always_ff @(posedge clk) begin
    if (rst || clear_q) remote_term <= 1'b0;
    else remote_term <= active_now && out_adp_up;
  end

  // Link to router

  hu_usb3_seg u_seg (
      .clk         (clk),
      .rst         (rst),
      .clear       (clear_q),
      .active      (active),
      .in_valid    (from_link.valid),
      .in_ready    (from_link.ready),
      .in_sop      (from_link.sop),
      .in_eop      (from_link.eop),
      .in_kind     (from_link.kind),
      .in_data     (from_link.data),
      .in_bytes    (from_link.bytes),
      .drop_nopath (tx_drop_nopath),
      .drop_framing(tx_drop_framing),
      .idle        (seg_idle),
      .out_valid   (seg_valid),
      .out_ready   (seg_ready),
      .out_sop     (seg_sop),
      .out_eop     (seg_eop),
      .out_data    (seg_data),
      .out_pdf     (seg_pdf),
      .out_len     (seg_len)
  );

  assign enq.valid = seg_valid;
  assign seg_ready = enq.ready;
  assign enq.sop = seg_sop;
  assign enq.eop = seg_eop;
  assign enq.data = seg_data;
  assign enq.poison = 1'b0;
  assign enq.desc = '{
          head_valid: 1'b0,
          head: '0,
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
      .clear        (clear_q),
      .active       (active),
      .keep         (keep),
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
      .drop_inactive(rx_drop_inactive),
      .drop_framing (rx_drop_framing),
      .drop_poison  (rx_drop_poison),
      .idle         (rsm_idle),
      .clear_cuts   (rsm_clear_cuts)
  );

  // Both stores empty

  // Only a beat taken from the link or the crossbar can fill an idle
  // adapter, so the flag is registered from the state and this cycle's
  // intake. A clear empties both stores at once, except for the zero beat
  // that ends an item cut on its way to the link.
  always_ff @(posedge clk) begin
    if (rst) empty <= 1'b1;
    else if (clear_q) empty <= !rsm_clear_cuts;
    else empty <= seg_idle && rsm_idle && !(from_link.valid && from_link.ready) && !egr.valid;
  end

  assign egr.ded_ok = '1;
  assign egr.ded_last = '0;
  assign egr.shared_ok = 1'b1;
  assign egr.hold = 1'b0;
  assign egr.discard = 1'b0;

  // Counters

  // Both directions can count Framing or NoPath in one cycle, so one of them
  // waits. The reassembly can emit a long run of Framing counts while the
  // link side adds one every other cycle, so the owed counts are 8 bits wide
  // like the reassembly's own.
  always_ff @(posedge clk) begin
    if (rst || clear_q) begin
      framing_owed <= '0;
      nopath_owed  <= '0;
    end else begin
      framing_owed <= framing_owed + 8'(tx_drop_framing) + 8'(rx_drop_framing)
          - 8'(framing_owed != '0);
      nopath_owed <= nopath_owed + 8'(tx_drop_nopath) + 8'(rx_drop_inactive)
          - 8'(nopath_owed != '0);
    end
  end

  // The counts leave from a register, a cycle after their events
  always_ff @(posedge clk) begin
    if (rst || clear_q) begin
      err_q <= '0;
    end else begin
      err_q <= '0;
      err_q[ErrNoPath] <= (nopath_owed != '0);
      err_q[ErrFraming] <= (framing_owed != '0);
      err_q[ErrPoisoned] <= rx_drop_poison;
    end
  end

  assign cnt.err_inc = err_q;

  // A segment counts in its path's set once the buffer takes its first beat
  always_ff @(posedge clk) begin
    if (rst || clear_q) set_valid_q <= 1'b0;
    else
      set_valid_q <= enq.valid && enq.ready && enq.sop && path.dw1.ce
          && (path.dw1.counter_id < 11'(CntSets));
    set_id_q <= path.dw1.counter_id;
  end

  assign cnt.set_valid = set_valid_q;
  assign cnt.set_id = set_id_q;
  assign cnt.set_kind = SetPackets;

endmodule
