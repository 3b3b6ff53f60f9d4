// Proof wrapper of the PCIe receive side against a reference of one watched packet
module hu_pcie_rx_prop
  import hu_pkg::*;
  import hu_own_pkg::*;
#(
    parameter int unsigned MaxPktBytes = 260,
    parameter int unsigned InBeats = MaxIntBeats,
    parameter bit WatchData = 1'b1,
    parameter bit Narrow = 1'b0
) (
    input logic clk,
    input logic rst,

    // Crossbar side, free under the assumptions below
    input logic      egr_valid,
    input logic      egr_sop,
    input logic      egr_eop,
    input beat_t     egr_data,
    input pkt_desc_t egr_desc,
    input logic      egr_poison,

    // Conditions of the receive side
    input logic pe,
    input logic link_up,
    input logic tunnel_up,

    // Watched packet, and the byte of it that is compared
    input logic pick,
    input logic [$clog2(MaxPktBytes)-1:0] watch_pos
);

  localparam int unsigned PosBits = $clog2(MaxPktBytes);

  typedef logic [PosBits-1:0] pos_t;

  // Downstream unit, so PERST# never blocks the port

  logic room_ret;
  logic out_valid;
  logic out_sop;
  logic out_eop;
  logic out_kind;
  pcie_len_t out_len;
  beat_t out_data;
  logic [4:0] out_last;
  logic out_nullify;
  logic idle;
  // control packets and counts are not part of this proof
  /* verilator lint_off UNUSEDSIGNAL */
  logic os_out_valid;
  logic [127:0] os_out_data;
  logic ei_out;
  logic perst;
  logic drop_nopath;
  logic drop_framing;
  logic drop_poison;
  logic drop_link;
  /* verilator lint_on UNUSEDSIGNAL */

  // Past the first DW the unit gets only bit 0 of each byte, because it
  // moves payload bytes without looking at them. That leaves one flop per
  // byte in every data register. Without the watched byte in the head form
  // the data beats are zero.
  beat_t dut_data;

  always_comb begin
    dut_data = egr_data;
    for (int b = 0; b < int'(BeatBytes); b++) begin
      if (b >= 4 || !egr_sop || egr_desc.head_valid) begin
        dut_data[(b/4)*32+31-8*(b%4)-:8] = (!WatchData && Narrow) ?
            8'h00 : egr_data[(b/4)*32+31-8*(b%4)-:8] & 8'h01;
      end
    end
  end

  hu_pcie_rx #(
      .InBeats    (InBeats),
      .MaxPktBytes(MaxPktBytes),
      .Up         (1'b0)
  ) u_dut (
      .clk         (clk),
      .rst         (rst),
      .clear       (1'b0),
      .pe          (pe),
      .pe_now      (pe),
      .tunnel_up   (tunnel_up),
      .link_up     (link_up),
      .sleep       (1'b0),
      .in_valid    (egr_valid),
      .in_sop      (egr_sop),
      .in_eop      (egr_eop),
      .in_data     (dut_data),
      .in_desc     (egr_desc),
      .in_poison   (egr_poison),
      .room_ret    (room_ret),
      .out_valid   (out_valid),
      .out_sop     (out_sop),
      .out_eop     (out_eop),
      .out_kind    (out_kind),
      .out_len     (out_len),
      .out_data    (out_data),
      .out_last    (out_last),
      .out_nullify (out_nullify),
      .os_out_valid(os_out_valid),
      .os_out_data (os_out_data),
      .ei_out      (ei_out),
      .perst       (perst),
      .drop_nopath (drop_nopath),
      .drop_framing(drop_framing),
      .drop_poison (drop_poison),
      .drop_link   (drop_link),
      .idle        (idle)
  );

  // Crossbar: room-counted beats of whole, well-formed packets

  logic [$clog2(InBeats+1)-1:0] room;
  logic in_open;
  beatcnt_t beats_left;
  logic head_form;
  len_t in_len;

  always_ff @(posedge clk) begin
    if (rst) begin
      room <= ($clog2(InBeats + 1))'(InBeats);
      in_open <= 1'b0;
    end else begin
      room <= room - (egr_valid ? 1'b1 : 1'b0) + (room_ret ? 1'b1 : 1'b0);
      if (egr_valid) begin
        in_open <= !egr_eop;
        if (egr_sop) begin
          beats_left <= pkt_beats(egr_desc.len, egr_desc.head_valid) - 1'b1;
          head_form <= egr_desc.head_valid;
          in_len <= egr_desc.len;
        end else begin
          beats_left <= beats_left - 1'b1;
        end
      end
    end
  end

  logic [8:0] beat_first;  // payload byte in byte 0 of this beat
  beatcnt_t beat_index;

  always_comb begin
    if (egr_sop) begin
      beat_index = '0;
      beat_first = egr_desc.head_valid ? 9'd4 : 9'd0;
    end else begin
      beat_index = pkt_beats(in_len, head_form) - beats_left;
      beat_first = (head_form ? 9'd4 : 9'd0) + 9'(beat_index) * 9'd32;
    end
  end

  // Past the first DW every payload byte is zero but the watched one. The
  // unit decides on the first DW, the descriptor and poison only, so a byte
  // taken from a wrong place reaches the port as a zero, and a byte zeroed
  // by mistake is caught with the watched byte at 1.
  function automatic logic beat_quiet(input beat_t data, input logic [8:0] first_byte,
                                      input len_t len, input logic [8:0] target,
                                      input logic carries);
    for (int b = 0; b < int'(BeatBytes); b++) begin
      int unsigned at;
      at = int'(first_byte) + b;
      if (at >= 4 && (at >= int'(len) || at != int'(target) || !carries || !WatchData)
          && data[(b/4)*32+31-8*(b%4)-:8] != 8'h00)
        return 1'b0;
    end
    return 1'b1;
  endfunction

  always_comb begin
    if (!rst) begin
      assume (!egr_valid || room != '0);
      assume (!egr_valid || (egr_sop == !in_open));
      if (egr_valid && egr_sop) begin
        assume (egr_desc.len != '0 && egr_desc.len <= len_t'(256));
        assume (egr_eop == (pkt_beats(egr_desc.len, egr_desc.head_valid) == beatcnt_t'(1)));
        assume (!egr_desc.head_valid || egr_desc.len >= len_t'(4));
      end
      if (egr_valid && !egr_sop) assume (egr_eop == (beats_left == beatcnt_t'(1)));
    end
  end

  // Conditions change only while the unit is idle and no beat is near, so
  // the reference sees them as the unit does

  logic pe_q, link_q, tunnel_q;
  logic [3:0] quiet;
  logic changed;
  logic falling;

  assign changed = (pe != pe_q) || (link_up != link_q) || (tunnel_up != tunnel_q);
  assign falling = (pe_q && !pe) || (link_q && !link_up) || (pe && tunnel_q && !tunnel_up);

  always_ff @(posedge clk) begin
    pe_q <= pe;
    link_q <= link_up;
    tunnel_q <= tunnel_up;
    if (rst) quiet <= '0;
    else quiet <= {quiet[2:0], changed};
  end

  always_comb begin
    if (!rst) begin
      if (changed) assume (idle && !egr_valid && !in_open);
      if (quiet != '0) assume (!egr_valid);
    end
  end

  // The narrow job keeps the tunnel up and sends only TLP segments, in the
  // head form that lane ingress sends, each without gaps
  always_comb begin
    if (Narrow && !rst) begin
      assume (pe && link_up && tunnel_up);
      assume (!in_open || egr_valid);
      if (egr_valid && egr_sop) begin
        assume (egr_desc.head_valid);
        assume (egr_desc.pdf inside {4'(PcieTlp), 4'(PcieNext), 4'(PcieEdb)});
      end
    end
  end

  // Reference receive side, written from the specification. It follows
  // the open TLP, counts the packets owed to the port in order, and keeps
  // one packet, picked freely when it becomes owed, with its byte at
  // watch_pos.

  function automatic dw_t first_dw(input pkt_desc_t desc, input beat_t data);
    return desc.head_valid ? desc.head : data[31:0];
  endfunction

  function automatic logic [7:0] byte_at(input beat_t data, input int unsigned index);
    return data[(index/4)*32+31-8*(index%4)-:8];
  endfunction

  function automatic pcie_len_t carry_of(input pcie_len_t len, input pcie_len_t pos);
    return (len - pos > pcie_len_t'(PcieSegBytes)) ? pcie_len_t'(PcieSegBytes) : len - pos;
  endfunction

  localparam int unsigned OwedBits = 6;

  logic ref_open, ref_open_d;
  logic ref_watched, ref_watched_d;
  logic head_open, head_open_d;
  pcie_tag_t ref_tag, ref_tag_d;
  pcie_seg_idx_t ref_index, ref_index_d;
  pcie_len_t ref_len, ref_len_d;
  pcie_len_t ref_pos, ref_pos_d;
  logic watch_good, watch_good_d;
  logic [7:0] watch_byte, watch_byte_d;

  logic [3:0] cur_pdf;
  len_t cur_len;
  dw_t cur_first;
  logic cur_poison;
  logic cur_blocked;
  logic [8:0] cur_target;
  logic [7:0] cur_byte;

  logic [OwedBits-1:0] owed;
  logic watch_on;
  logic watch_seen;
  logic [OwedBits-1:0] watch_ahead;
  logic watch_kind;
  pcie_len_t watch_len;

  logic beat;
  logic [3:0] pdf_now;
  len_t len_now;
  dw_t first_now;
  logic poison_now;
  logic blocked_now;
  logic [8:0] target_now;
  logic [7:0] byte_now;
  pcie_prehdr_t pre;
  pcie_seg_dw_t seg;
  logic pre_ok;
  logic bears_data;
  logic open_tlp;
  logic owe_dllp;
  logic take_watch;
  logic carries_now;
  logic cur_carries;
  logic out_start;
  pcie_len_t carry;

  always_comb begin
    beat = !rst && egr_valid;
    pdf_now = egr_sop ? egr_desc.pdf : cur_pdf;
    len_now = egr_sop ? egr_desc.len : cur_len;
    first_now = egr_sop ? first_dw(egr_desc, dut_data) : cur_first;
    poison_now = egr_poison || (!egr_sop && cur_poison);
    blocked_now = egr_sop ? (!pe || !link_up) : cur_blocked;
    pre = pcie_prehdr_t'(first_now);
    seg = pcie_seg_dw_t'(first_now);
    pre_ok = pre.len != '0 && int'(pre.len) <= int'(MaxPktBytes)
        && (!pre.kind || int'(pre.len) <= int'(PcieMaxDllpBytes));
    bears_data = pdf_now == 4'(PcieNext)
        || (pdf_now == 4'(PcieEdb) && (len_now == len_t'(4) || poison_now));

    // Payload byte of this packet that would hold the watched byte
    target_now = cur_target;
    if (egr_sop) begin
      if (egr_desc.pdf == 4'(PcieTlp)) target_now = 9'(watch_pos) + 9'd4;
      else target_now = 9'(int'(watch_pos) - int'(seg.index) * int'(PcieSegBytes) + 4);
    end
    byte_now = cur_byte;
    if (beat && target_now >= beat_first && target_now < beat_first + 9'd32)
      byte_now = byte_at(dut_data, int'(target_now - beat_first));

    // A TLP opens at the first beat of its 3h, a DLLP is owed after the last
    open_tlp = beat && egr_sop && !blocked_now && pdf_now == 4'(PcieTlp) && pre_ok && !pre.kind;
    owe_dllp = beat && egr_eop && !blocked_now && pdf_now == 4'(PcieTlp) && pre_ok && pre.kind
        && !poison_now && len_now == len_t'(int'(pre.len) + 4);
    take_watch = pick && !watch_on && (open_tlp || owe_dllp);

    // Only the watched TLP, a 4h that continues it, or a DLLP that may yet
    // be picked at its end may carry a byte
    carries_now = cur_carries;
    if (egr_sop) begin
      carries_now = (pick && !watch_on && open_tlp)
          || (!watch_on && pdf_now == 4'(PcieTlp) && pre.kind)
          || (ref_watched && !head_open && pdf_now == 4'(PcieNext)
          && seg.tag == ref_tag && seg.index == ref_index);
    end
    out_start = !rst && out_valid && out_sop;

    ref_open_d = ref_open;
    ref_watched_d = ref_watched;
    head_open_d = head_open;
    ref_tag_d = ref_tag;
    ref_index_d = ref_index;
    ref_len_d = ref_len;
    ref_pos_d = ref_pos;
    watch_good_d = watch_good;
    watch_byte_d = watch_byte;
    carry = '0;

    // PE, link or tunnel going down ends the open TLP
    if (!rst && falling && ref_open_d) begin
      if (ref_watched_d) watch_good_d = 1'b0;
      ref_open_d = 1'b0;
      ref_watched_d = 1'b0;
      head_open_d = 1'b0;
    end

    // Any 3h ends the open TLP, and a good TLP Pre-Header opens the next
    if (beat && egr_sop && !blocked_now && pdf_now == 4'(PcieTlp)) begin
      if (ref_open_d && ref_watched_d) watch_good_d = 1'b0;
      ref_open_d = open_tlp;
      ref_watched_d = take_watch;
      head_open_d = open_tlp;
      ref_tag_d = pre.tag;
      ref_len_d = pre.len;
      ref_pos_d = '0;
      ref_index_d = pcie_seg_idx_t'(1);
    end

    // A segment is judged at its last beat: the 3h of the open TLP, or a
    // 4h or 7h while one is open
    if (beat && egr_eop && !blocked_now && ref_open_d && (head_open_d || bears_data)) begin
      carry = carry_of(ref_len_d, ref_pos_d);
      if (poison_now || len_now != len_t'(int'(carry) + 4) || (!head_open_d
          && (pdf_now != 4'(PcieNext) || seg.tag != ref_tag_d || seg.index != ref_index_d)))
        begin
        if (ref_watched_d) watch_good_d = 1'b0;
        ref_open_d = 1'b0;
        ref_watched_d = 1'b0;
      end else begin
        if (ref_watched_d && int'(watch_pos) >= int'(ref_pos_d)
            && int'(watch_pos) < int'(ref_pos_d) + int'(carry))
          watch_byte_d = byte_now;
        if (!head_open_d) ref_index_d = ref_index_d + 1'b1;
        ref_pos_d = ref_pos_d + carry;
        if (ref_pos_d == ref_len_d) begin
          if (ref_watched_d) watch_good_d = 1'b1;
          ref_open_d = 1'b0;
          ref_watched_d = 1'b0;
        end
      end
      head_open_d = 1'b0;
    end

    // A DLLP is whole when it is owed
    if (take_watch && owe_dllp) begin
      watch_good_d = 1'b1;
      watch_byte_d = byte_now;
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      ref_open <= 1'b0;
      ref_watched <= 1'b0;
      head_open <= 1'b0;
      watch_good <= 1'b0;
      owed <= '0;
      watch_on <= 1'b0;
      watch_seen <= 1'b0;
    end else begin
      ref_open <= ref_open_d;
      ref_watched <= ref_watched_d;
      head_open <= head_open_d;
      watch_good <= watch_good_d;
      owed <= owed + OwedBits'(open_tlp) + OwedBits'(owe_dllp) - OwedBits'(out_start);
      if (take_watch) begin
        watch_on <= 1'b1;
        watch_ahead <= owed - OwedBits'(out_start);
        watch_kind <= pre.kind;
        watch_len <= pre.len;
      end
      if (watch_on && !watch_seen && out_start) begin
        if (watch_ahead == '0) watch_seen <= 1'b1;
        else watch_ahead <= watch_ahead - 1'b1;
      end
    end
    ref_tag <= ref_tag_d;
    ref_index <= ref_index_d;
    ref_len <= ref_len_d;
    ref_pos <= ref_pos_d;
    watch_byte <= watch_byte_d;
    if (beat) begin
      if (egr_sop) begin
        cur_pdf <= egr_desc.pdf;
        cur_len <= egr_desc.len;
        cur_first <= first_now;
        cur_blocked <= blocked_now;
        cur_target <= target_now;
        cur_carries <= carries_now;
      end
      cur_poison <= poison_now;
      cur_byte   <= byte_now;
    end
  end

  // The watched packet as the port sees it, judged a cycle after its end

  logic out_watch;
  logic out_here;
  pcie_len_t out_pos;
  logic [7:0] out_byte;
  logic [7:0] out_byte_d;
  pcie_len_t out_base;
  logic done_valid;
  logic done_kind;
  logic done_nullify;
  pcie_len_t done_len;
  pcie_len_t done_count;
  logic [7:0] done_byte;
  logic out_kind_q;
  pcie_len_t out_len_q;

  always_comb begin
    out_here = !rst && out_valid
        && (out_watch || (out_start && watch_on && !watch_seen && watch_ahead == '0));
    out_byte_d = out_byte;
    out_base = out_start ? '0 : out_pos;
    if (out_here && int'(watch_pos) >= int'(out_base) && int'(watch_pos) < int'(out_base) + 32)
      out_byte_d = byte_at(out_data, int'(watch_pos) - int'(out_base));
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      out_watch  <= 1'b0;
      done_valid <= 1'b0;
    end else begin
      done_valid <= out_here && out_eop;
      if (out_here) begin
        out_watch <= !out_eop;
        out_pos   <= out_pos + pcie_len_t'(32);
        out_byte  <= out_byte_d;
        if (out_start) begin
          out_pos <= pcie_len_t'(32);
          out_kind_q <= out_kind;
          out_len_q <= out_len;
        end
        if (out_eop) begin
          done_kind <= out_start ? out_kind : out_kind_q;
          done_len <= out_start ? out_len : out_len_q;
          done_nullify <= out_nullify;
          done_count <= (out_start ? '0 : out_pos) + pcie_len_t'(out_last) + 1'b1;
          done_byte <= out_byte_d;
        end
      end
    end
  end

  // The poison flag of the last beat is final, and a packet poisoned at its
  // first beat stays poisoned
  always_comb begin
    if (!rst && egr_valid) begin
      assume (beat_quiet(
          dut_data, beat_first, egr_sop ? egr_desc.len : in_len, target_now, carries_now
      ));
      if (egr_eop && !egr_sop && cur_poison) assume (egr_poison);
    end
  end

  // start in reset
  logic initial_cycle = 1'b1;

  always_ff @(posedge clk) initial_cycle <= 1'b0;

  pos_t watch_pos_q;

  always_ff @(posedge clk) watch_pos_q <= watch_pos;

  always_comb begin
    if (initial_cycle)
      assume (rst);
      else assume (watch_pos == watch_pos_q);
    assume (int'(watch_pos) < int'(MaxPktBytes));
  end

  // Merged stream, as the join proof takes it. A packet leaves the head
  // merge whole and without a gap, holds while it waits, keeps its
  // descriptor and poison, and carries no head DW.

  logic merge_open;
  logic merge_held;
  beatcnt_t merge_left;
  logic merge_sop_q;
  logic merge_eop_q;
  beat_t merge_data_q;
  pkt_desc_t merge_desc_q;
  logic merge_poison_q;
  pkt_desc_t merge_desc_plain;

  always_comb begin
    merge_desc_plain = '0;
    merge_desc_plain.pdf = u_dut.m_desc.pdf;
    merge_desc_plain.len = u_dut.m_desc.len;
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      merge_open <= 1'b0;
      merge_held <= 1'b0;
    end else begin
      merge_held <= u_dut.m_valid && !u_dut.m_ready;
      if (u_dut.m_valid && u_dut.m_ready) begin
        merge_open <= !u_dut.m_eop;
        merge_left <= u_dut.m_sop ? len_beats(u_dut.m_desc.len) - 1'b1 : merge_left - 1'b1;
      end
    end
    merge_sop_q <= u_dut.m_sop;
    merge_eop_q <= u_dut.m_eop;
    merge_data_q <= u_dut.m_data;
    merge_desc_q <= u_dut.m_desc;
    merge_poison_q <= u_dut.m_poison;
  end

  a_merge_held :
  assert property (@(posedge clk) rst || !merge_held || (u_dut.m_valid
      && u_dut.m_sop == merge_sop_q && u_dut.m_eop == merge_eop_q && u_dut.m_data == merge_data_q
      && u_dut.m_desc == merge_desc_q && u_dut.m_poison == merge_poison_q));

  a_merge_whole :
  assert property (@(posedge clk) rst || !merge_open || u_dut.m_valid);

  a_merge_quiet :
  assert property (@(posedge clk) rst || quiet == '0 || !u_dut.m_valid);

  a_merge_frame :
  assert property (@(posedge clk) rst || !u_dut.m_valid || (u_dut.m_sop == !merge_open
      && u_dut.m_desc == merge_desc_plain && (u_dut.m_sop ? (u_dut.m_desc.len != '0
      && u_dut.m_desc.len <= len_t'(256)
      && u_dut.m_eop == (len_beats(
      u_dut.m_desc.len
  ) == beatcnt_t'(1))) : (u_dut.m_eop == (merge_left == beatcnt_t'(1)) &&
                          u_dut.m_desc == merge_desc_q && u_dut.m_poison == merge_poison_q))));

  a_rx_owed :
  assert property (@(posedge clk) rst || !out_start || owed != '0);

  a_rx_dllp_whole :
  assert property (@(posedge clk) rst || !done_valid || !done_kind || !done_nullify);

  a_rx_good :
  assert property (@(posedge clk) rst || !done_valid || done_nullify || watch_good);

  a_rx_len :
  assert property (@(posedge clk) rst || !done_valid || done_nullify
      || (done_count == watch_len && done_len == watch_len && done_kind == watch_kind));

  a_rx_byte :
  assert property (@(posedge clk) rst || !WatchData || !done_valid || done_nullify
      || int'(watch_pos) >= int'(watch_len) || done_byte == watch_byte);

  // The reference takes a TLP of two segments whole, and the port gets a
  // packet whole
  c_two_segments :
  cover property (@(posedge clk) !rst && watch_on && watch_good && !watch_kind
      && int'(watch_len) > int'(PcieSegBytes));

  c_whole :
  cover property (@(posedge clk) !rst && done_valid && !done_nullify);

endmodule
