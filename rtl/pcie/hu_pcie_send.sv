// Tunneled packets to the protocol store. Complete segments leave whole, as
// a 7h in place of the segment that ends a nullified TLP, or not at all, and
// we stamp the tag into each TLP's segments as they leave. Ordered sets,
// electrical idle and the Downstream adapter's PERST state go out as one-beat
// packets between segments, taking turns with waiting segments.
module hu_pcie_send
  import hu_pkg::*;
  import hu_own_pkg::*;
#(
    parameter bit Down = 1'b1
) (
    input logic clk,
    input logic rst,
    input logic clear,
    input logic active,

    // a segment's beats are all queued before its descriptor
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic             beat_valid,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic             beat_pop,
    input  beat_t            beat_data,
    input  logic             seg_valid,
    output logic             seg_pop,
    input  pcie_fate_e       seg_fate,
    input  logic       [3:0] seg_pdf,
    input  len_t             seg_len,
    input  logic       [3:0] seg_beats,

    input  logic         os_in_valid,
    output logic         os_in_ready,
    input  logic [127:0] os_in_data,
    input  logic         ei,
    input  logic         perst,

    output logic        out_valid,
    input  logic        out_ready,
    output logic        out_sop,
    output logic        out_eop,
    output beat_t       out_data,
    output logic  [3:0] out_pdf,
    output len_t        out_len,

    output logic idle
);

  localparam int unsigned TimerBits = $clog2(PciePerstRepeat);
  localparam logic [TimerBits-1:0] TimerLast = TimerBits'(PciePerstRepeat - 1);

  typedef struct packed {
    logic       sop;
    logic       eop;
    logic [3:0] pdf;
    len_t       len;
    beat_t      data;
  } item_t;

  // segment in progress
  logic busy;
  logic discard;
  logic [3:0] left;
  logic load;
  logic pick_ctl;
  logic pick_seg;
  logic seg_head;
  logic seg_send;
  logic seg_edb;
  logic ctl_last;
  logic push;
  item_t push_item;
  item_t out_item;
  logic skid_valid;
  item_t skid_item;

  // tags
  pcie_tag_t tag;
  pcie_tag_t tlp_tag;
  logic orphan;

  // control packets
  logic active_q;
  logic ei_first;
  logic ei_sent;
  logic ei_req;
  logic perst_first;
  logic perst_sent;
  logic perst_req;
  logic [TimerBits-1:0] perst_timer;
  logic [TimerBits-1:0] ei_timer;
  logic os_pending;
  logic [127:0] os_data;
  logic ctl_req;
  logic send_perst;
  logic send_ei;
  logic send_os;

  // ---------------------------------------------------------------------
  // Control packet requests

  // A 2h or PERST packet is due while the level differs from the one last
  // queued, so a level that changes and changes back before it can be
  // queued sends nothing. Activation sends both once, because the far end
  // cannot know the state of a port that was already out of electrical
  // idle or out of reset. Both repeat 1,024 cycles after the last one
  // queued, since the far adapter drops them while its own PE is clear.
  assign ei_req = ei_first || !active_q || (ei != ei_sent) || (ei_timer == TimerLast);
  assign perst_req = Down && (perst_first || !active_q || (perst != perst_sent)
      || (perst_timer == TimerLast));

  always_ff @(posedge clk) begin
    if (rst || clear) active_q <= 1'b0;
    else active_q <= active;
  end

  assign os_in_ready = !os_pending;

  always_ff @(posedge clk) begin
    if (rst || clear || !active) begin
      ei_first <= 1'b0;
      perst_first <= 1'b0;
      perst_timer <= '0;
      ei_timer <= '0;
      os_pending <= 1'b0;
    end else begin
      if (!active_q) ei_first <= !send_ei;
      else if (send_ei) ei_first <= 1'b0;

      if (!active_q) perst_first <= !send_perst;
      else if (send_perst) perst_first <= 1'b0;

      // cycles since the last packet of each kind was queued, held at the
      // limit
      if (send_perst) perst_timer <= '0;
      else if (perst_timer != TimerLast) perst_timer <= perst_timer + 1'b1;

      if (send_ei) ei_timer <= '0;
      else if (ei_timer != TimerLast) ei_timer <= ei_timer + 1'b1;

      if (os_in_valid && os_in_ready) os_pending <= 1'b1;
      else if (send_os) os_pending <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (rst || clear) begin
      ei_sent <= 1'b1;
      perst_sent <= 1'b1;
    end else begin
      if (send_ei) ei_sent <= ei;
      if (send_perst) perst_sent <= perst;
    end
  end

  always_ff @(posedge clk) begin
    if (os_in_valid && os_in_ready) os_data <= os_in_data;
  end

  // ---------------------------------------------------------------------
  // Packet choice, between packets only

  // A control packet and a waiting segment take turns, so an unbroken
  // stream of ordered sets cannot hold TLPs back, and neither kind waits
  // behind more than one packet of the other
  assign ctl_req = active && (perst_req || ei_req || os_pending);
  assign pick_ctl = !busy && load && ctl_req && !(ctl_last && seg_valid);
  assign pick_seg = !busy && seg_valid && !pick_ctl
      && (load || !active || seg_fate == PcieFateDrop);

  // The rest of a TLP whose 3h was dropped is dropped too, because its
  // segments would carry the tag of the TLP before it
  assign seg_head = (seg_pdf == PcieTlp);
  assign seg_send = active && (seg_fate == PcieFateSend) && (seg_head || !orphan);
  assign seg_edb = active && (seg_fate == PcieFateEdb) && !orphan;

  assign send_perst = pick_ctl && perst_req;
  assign send_ei = pick_ctl && !perst_req && ei_req;
  assign send_os = pick_ctl && !perst_req && !ei_req;

  assign seg_pop = pick_seg;
  assign beat_pop = pick_seg || (busy && (discard || load));

  always_ff @(posedge clk) begin
    if (rst || clear) ctl_last <= 1'b0;
    else if (pick_ctl) ctl_last <= 1'b1;
    else if (pick_seg) ctl_last <= 1'b0;
  end

  always_ff @(posedge clk) begin
    if (rst || clear) begin
      busy <= 1'b0;
      discard <= 1'b0;
      left <= '0;
    end else if (pick_seg) begin
      busy <= (seg_beats != 4'd1);
      discard <= !seg_send;
      left <= seg_beats - 1'b1;
    end else if (busy && (discard || load)) begin
      busy <= (left != 4'd1);
      left <= left - 1'b1;
    end
  end

  // ---------------------------------------------------------------------
  // Tags

  // The tag moves on only when a TLP's 3h is queued. Bit 31 of a 3h's
  // first DW is the Pre-Header's kind.
  always_ff @(posedge clk) begin
    if (rst || clear) begin
      tag <= '0;
      tlp_tag <= '0;
      orphan <= 1'b0;
    end else if (pick_seg && seg_head) begin
      orphan <= !seg_send;
      if (seg_send && !beat_data[31]) begin
        tag <= tag + 1'b1;
        tlp_tag <= tag;
      end
    end
  end

  // ---------------------------------------------------------------------
  // Output queue

  // A skid register behind the output register, so the store's ready only
  // loads the output and never reaches the packet choice above.
  always_comb begin
    push = pick_ctl || (pick_seg && (seg_send || seg_edb)) || (busy && !discard && load);
    push_item = '{sop: 1'b0, eop: (left == 4'd1), pdf: '0, len: '0, data: beat_data};
    if (pick_ctl) begin
      push_item = '{sop: 1'b1, eop: 1'b1, pdf: PcieOrdSet, len: len_t'(PcieOsBytes), data: '0};
      if (send_perst) begin
        push_item.pdf = perst ? PciePerstOn : PciePerstOff;
        push_item.len = len_t'(4);
      end else if (send_ei) begin
        push_item.pdf = PcieEi;
        push_item.len = len_t'(4);
        push_item.data[0] = ei;
      end else begin
        push_item.data[127:0] = os_data;
      end
    end else if (pick_seg && seg_edb) begin
      push_item = '{
          sop: 1'b1,
          eop: 1'b1,
          pdf: PcieEdb,
          len: len_t'(4),
          data: beat_t'(beat_data[31:0])
      };
      push_item.data[27:24] = tlp_tag;
    end else if (pick_seg) begin
      push_item = '{
          sop: 1'b1,
          eop: (seg_beats == 4'd1),
          pdf: seg_pdf,
          len: seg_len,
          data: beat_data
      };
      if (!seg_head) push_item.data[27:24] = tlp_tag;
      else if (!beat_data[31]) push_item.data[27:24] = tag;
    end
  end

  always_ff @(posedge clk) begin
    if (rst || clear) begin
      out_valid  <= 1'b0;
      skid_valid <= 1'b0;
    end else if (!out_valid || out_ready) begin
      out_valid  <= skid_valid || push;
      skid_valid <= 1'b0;
    end else if (push) begin
      skid_valid <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!out_valid || out_ready) out_item <= skid_valid ? skid_item : push_item;
    if (push) skid_item <= push_item;
  end

  assign load = !skid_valid;
  assign out_sop = out_item.sop;
  assign out_eop = out_item.eop;
  assign out_data = out_item.data;
  assign out_pdf = out_item.pdf;
  assign out_len = out_item.len;

  assign idle = !busy && !out_valid && !skid_valid && !ctl_req;

endmodule
