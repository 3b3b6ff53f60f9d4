// PCIe protocol adapter. The transmit half cuts the port's TLPs and DLLPs
// into tunneled packets on the path at HopID 8, and the receive half puts
// them back together for the port. We send only while PE is set and entry 8
// of the path table is valid, and receive whenever PE is set. A Downstream
// adapter forwards its PERST# input, and an Upstream adapter drives PERST#
// from what it receives.
module hu_pcie
  import hu_pkg::*;
  import hu_own_pkg::*;
  import hu_build_pkg::*;
#(
    parameter build_e Build = BuildHost,
    parameter int unsigned Adp = 8,
    parameter int unsigned MaxPktBytes = PcieMaxPktBytes
) (
    input logic clk,
    input logic rst,
    input logic clear,
    hu_pcie_if.adapter port,
    hu_lookup_if.user lookup,
    hu_enq_if.src enq,
    hu_egr_if.egress egr,
    input pcie_ctl_t ctl,
    output pcie_sts_t sts,
    input logic [NumAdp-1:0] adp_up,
    input logic sleep,
    output logic empty,
    hu_cnt_if.src cnt
);

  localparam int unsigned InBeats = tx_buf_beats(Build, Adp);
  localparam bit Up = (adp_role(Build, Adp) == RolePcieUp);
  localparam hopid_t OutHopId = Usb3OutHopId;

  path_entry_t path;
  path_entry_t path_now;
  logic active_now;
  logic active;
  logic out_adp_up;
  logic clear_q;

  logic pe_q;
  logic ei_in_q;
  logic link_up_q;
  logic perst_in_q;
  logic perst_out;

  logic seg_beat_valid;
  logic seg_beat_pop;
  beat_t seg_beat_data;
  logic seg_valid;
  logic seg_pop;
  pcie_fate_e seg_fate;
  logic [3:0] seg_pdf;
  len_t seg_len;
  logic [3:0] seg_beats;

  logic send_valid;
  logic send_sop;
  logic send_eop;
  beat_t send_data;
  logic [3:0] send_pdf;
  len_t send_len;

  logic tx_drop_nopath;
  logic tx_drop_framing;
  logic rx_drop_nopath;
  logic rx_drop_framing;
  logic rx_drop_poison;
  logic rx_drop_link;
  logic seg_idle;
  logic seg_intake;
  logic send_idle;
  logic rx_idle;
  logic [7:0] framing_owed;
  logic [7:0] nopath_owed;
  logic count_full;
  logic [NumErrCnt-1:0] err_q;
  logic set_valid_q;
  logic [10:0] set_id_q;

  // Router clear, registered at the input
  always_ff @(posedge clk) begin
    if (rst) clear_q <= 1'b0;
    else clear_q <= clear;
  end

  // Path lookup

  // Entry 8 is read every cycle. The request is tied high rather than gated
  // by reset, to keep the reset off a path into the table.
  assign lookup.req = 1'b1;
  assign lookup.hopid = OutHopId;
  assign path_now = lookup.valid ? lookup.entry : path;

  always_ff @(posedge clk) begin
    if (rst || clear_q) path <= '0;
    else path <= path_now;
  end

  assign out_adp_up = (path_now.dw0.out_adapter < adp_field_t'(NumAdp))
      && adp_up[adp_t'(path_now.dw0.out_adapter)];
  assign active_now = ctl.pe && path_now.dw1.valid;

  always_ff @(posedge clk) begin
    if (rst || clear_q) begin
      pe_q <= 1'b0;
      active <= 1'b0;
      port.tunnel_up <= 1'b0;
    end else begin
      pe_q <= ctl.pe;
      active <= active_now;
      port.tunnel_up <= active_now && out_adp_up;
    end
  end

  // Port sideband, registered before use
  always_ff @(posedge clk) begin
    if (rst) begin
      ei_in_q <= 1'b1;
      link_up_q <= 1'b0;
      perst_in_q <= 1'b1;
    end else begin
      ei_in_q <= port.ei_in;
      link_up_q <= port.link_up;
      perst_in_q <= !port.perst_n_in || ctl.rst;
    end
  end

  // Port to router

  hu_pcie_seg #(
      .MaxPktBytes(MaxPktBytes)
  ) u_seg (
      .clk         (clk),
      .rst         (rst),
      .clear       (clear_q),
      .active      (active),
      .count_full  (count_full),
      .stop        (!port.link_up || (Up && perst_out)),
      .in_valid    (port.in_valid),
      .in_ready    (port.in_ready),
      .in_sop      (port.in_sop),
      .in_eop      (port.in_eop),
      .in_kind     (port.in_kind),
      .in_len      (port.in_len),
      .in_data     (port.in_data),
      .in_last     (port.in_last),
      .in_nullify  (port.in_nullify),
      .drop_nopath (tx_drop_nopath),
      .drop_framing(tx_drop_framing),
      .idle        (seg_idle),
      .intake      (seg_intake),
      .beat_valid  (seg_beat_valid),
      .beat_pop    (seg_beat_pop),
      .beat_data   (seg_beat_data),
      .seg_valid   (seg_valid),
      .seg_pop     (seg_pop),
      .seg_fate    (seg_fate),
      .seg_pdf     (seg_pdf),
      .seg_len     (seg_len),
      .seg_beats   (seg_beats)
  );

  hu_pcie_send #(
      .Down(!Up)
  ) u_send (
      .clk        (clk),
      .rst        (rst),
      .clear      (clear_q),
      .active     (active),
      .beat_valid (seg_beat_valid),
      .beat_pop   (seg_beat_pop),
      .beat_data  (seg_beat_data),
      .seg_valid  (seg_valid),
      .seg_pop    (seg_pop),
      .seg_fate   (seg_fate),
      .seg_pdf    (seg_pdf),
      .seg_len    (seg_len),
      .seg_beats  (seg_beats),
      .os_in_valid(port.os_in_valid),
      .os_in_ready(port.os_in_ready),
      .os_in_data (port.os_in_data),
      .ei         (ei_in_q),
      .perst      (perst_in_q),
      .out_valid  (send_valid),
      .out_ready  (enq.ready),
      .out_sop    (send_sop),
      .out_eop    (send_eop),
      .out_data   (send_data),
      .out_pdf    (send_pdf),
      .out_len    (send_len),
      .idle       (send_idle)
  );

  assign enq.valid = send_valid;
  assign enq.sop = send_sop;
  assign enq.eop = send_eop;
  assign enq.data = send_data;
  assign enq.poison = 1'b0;
  assign enq.desc = '{
          head_valid: 1'b0,
          head: '0,
          pdf: send_pdf,
          suppid: 1'b0,
          len: send_len,
          in_adp: adp_t'(Adp),
          in_hopid: OutHopId,
          out_adp: adp_t'(path.dw0.out_adapter),
          out_hopid: path.dw0.out_hopid
      };

  // Router to port

  hu_pcie_rx #(
      .InBeats(InBeats),
      .MaxPktBytes(MaxPktBytes),
      .Up(Up)
  ) u_rx (
      .clk         (clk),
      .rst         (rst),
      .clear       (clear_q),
      .pe          (pe_q),
      .pe_now      (ctl.pe),
      .tunnel_up   (port.tunnel_up),
      .link_up     (link_up_q),
      .sleep       (sleep),
      .in_valid    (egr.valid),
      .in_sop      (egr.sop),
      .in_eop      (egr.eop),
      .in_data     (egr.data),
      .in_desc     (egr.desc),
      .in_poison   (egr.poison),
      .room_ret    (egr.room_ret),
      .out_valid   (port.out_valid),
      .out_sop     (port.out_sop),
      .out_eop     (port.out_eop),
      .out_kind    (port.out_kind),
      .out_len     (port.out_len),
      .out_data    (port.out_data),
      .out_last    (port.out_last),
      .out_nullify (port.out_nullify),
      .os_out_valid(port.os_out_valid),
      .os_out_data (port.os_out_data),
      .ei_out      (port.ei_out),
      .perst       (perst_out),
      .drop_nopath (rx_drop_nopath),
      .drop_framing(rx_drop_framing),
      .drop_poison (rx_drop_poison),
      .drop_link   (rx_drop_link),
      .idle        (rx_idle)
  );

  assign port.perst_n_out = Up ? !perst_out : 1'b1;

  assign egr.ded_ok = '1;
  assign egr.ded_last = '0;
  assign egr.shared_ok = 1'b1;
  assign egr.hold = 1'b0;
  assign egr.discard = 1'b0;

  // Capability status

  always_ff @(posedge clk) begin
    if (rst) begin
      sts <= '{ltssm: '0, link_up: 1'b0, tx_ei: 1'b1, rx_ei: 1'b1, perst: 1'b1};
    end else begin
      sts.ltssm   <= port.ltssm;
      sts.link_up <= port.link_up;
      sts.tx_ei   <= port.ei_in;
      sts.rx_ei   <= port.ei_out;
      sts.perst   <= Up ? perst_out : perst_in_q;
    end
  end

  // Both halves idle

  // Only a beat taken from the port or the crossbar can fill an idle
  // adapter, so the flag is registered from the state and this cycle's
  // intake. A beat of a rest being dropped, and an ordered set taken while
  // inactive, are dropped at once and fill nothing.
  always_ff @(posedge clk) begin
    if (rst) empty <= 1'b1;
    else
      empty <= seg_idle && send_idle && rx_idle && !seg_intake
          && !(port.os_in_valid && port.os_in_ready && active) && !egr.valid;
  end

  // Counters

  // Both halves can count Framing or NoPath in the same cycle, so one of
  // them waits a cycle. Each half counts at most one a cycle. The port side
  // stops taking beats while a backlog is full, because the receive side
  // cannot be held, and the backlog then never passes 255.
  assign count_full = (framing_owed == '1) || (nopath_owed == '1);

  always_ff @(posedge clk) begin
    if (rst || clear_q) begin
      framing_owed <= '0;
      nopath_owed  <= '0;
    end else begin
      framing_owed <= framing_owed + 8'(tx_drop_framing) + 8'(rx_drop_framing)
          - 8'(framing_owed != '0);
      nopath_owed <= nopath_owed + 8'(tx_drop_nopath) + 8'(rx_drop_nopath) - 8'(nopath_owed != '0);
    end
  end

  always_ff @(posedge clk) begin
    if (rst || clear_q) begin
      err_q <= '0;
    end else begin
      err_q <= '0;
      err_q[ErrNoPath] <= (nopath_owed != '0);
      err_q[ErrFraming] <= (framing_owed != '0);
      err_q[ErrPoisoned] <= rx_drop_poison;
      err_q[ErrLinkDiscard] <= rx_drop_link;
    end
  end

  assign cnt.err_inc = err_q;

  // A tunneled packet counts in its path's set once the store takes its
  // first beat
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
