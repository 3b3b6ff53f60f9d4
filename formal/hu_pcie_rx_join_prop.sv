// Proof wrapper of the PCIe receive side from the head merge to the port
module hu_pcie_rx_join_prop
  import hu_pkg::*;
  import hu_own_pkg::*;
#(
    parameter int unsigned MaxPktBytes = 260,
    parameter bit WatchData = 1'b1,
    parameter bit Narrow = 1'b0
) (
    input logic clk,
    input logic rst,

    // Packets after the head merge, free under the assumptions below
    input logic        join_valid,
    input logic        join_sop,
    input logic        join_eop,
    input beat_t       join_data_in,
    input logic  [3:0] join_pdf,
    input len_t        join_len,
    input logic        join_poison,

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

  // The stand-in of the head merge presents join_data and join_desc to the
  // unit. Past the first DW only bit 0 of each byte is kept, because the
  // unit moves payload bytes without looking at them. Without WatchData
  // none is kept.
  beat_t join_data;
  pkt_desc_t join_desc;

  always_comb begin
    join_data = join_data_in;
    for (int b = 0; b < int'(BeatBytes); b++) begin
      if (b >= 4 || !join_sop) begin
        join_data[(b/4)*32+31-8*(b%4)-:8] = WatchData ?
            join_data_in[(b/4)*32+31-8*(b%4)-:8] & 8'h01 : 8'h00;
      end
    end
    join_desc = '0;
    join_desc.pdf = join_pdf;
    join_desc.len = join_len;
  end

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

  hu_pcie_rx #(
      .InBeats    (MaxIntBeats),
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
      .in_valid    (1'b0),
      .in_sop      (1'b0),
      .in_eop      (1'b0),
      .in_data     ('0),
      .in_desc     ('0),
      .in_poison   (1'b0),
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

  logic join_ready;
  logic beat;

  assign join_ready = u_dut.m_ready;
  assign beat = !rst && join_valid && join_ready;

  // Merge output: a held beat stays, whole packets of 1 to 256 bytes

  logic held;
  logic held_sop;
  logic held_eop;
  beat_t held_data;
  logic [3:0] held_pdf;
  len_t held_len;
  logic held_poison;
  logic in_open;
  beatcnt_t beats_left;
  logic [3:0] cur_pdf;
  len_t cur_len;
  logic cur_poison;

  always_ff @(posedge clk) begin
    if (rst) begin
      held <= 1'b0;
      in_open <= 1'b0;
    end else begin
      held <= join_valid && !join_ready;
      if (beat) begin
        in_open <= !join_eop;
        beats_left <= join_sop ? len_beats(join_len) - 1'b1 : beats_left - 1'b1;
      end
    end
    held_sop <= join_sop;
    held_eop <= join_eop;
    held_data <= join_data;
    held_pdf <= join_pdf;
    held_len <= join_len;
    held_poison <= join_poison;
  end

  always_comb begin
    if (!rst) begin
      if (held) begin
        assume (join_valid && join_sop == held_sop && join_eop == held_eop);
        assume (join_data == held_data && join_pdf == held_pdf && join_len == held_len);
        assume (join_poison == held_poison);
      end
      // the buffer lets a packet go only once it is whole
      if (in_open) assume (join_valid);
      if (join_valid) begin
        assume (join_sop == !in_open);
        if (join_sop) begin
          assume (join_len != '0 && join_len <= len_t'(256));
          assume (join_eop == (len_beats(join_len) == beatcnt_t'(1)));
        end else begin
          assume (join_eop == (beats_left == beatcnt_t'(1)));
          assume (join_pdf == cur_pdf && join_len == cur_len && join_poison == cur_poison);
        end
      end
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
      if (changed) assume (idle && !join_valid && !in_open);
      if (quiet != '0) assume (!join_valid);
    end
  end

  // The narrow variant keeps the tunnel up and sends only TLP segments
  always_comb begin
    if (Narrow && !rst) begin
      assume (pe && link_up && tunnel_up);
      if (join_valid && join_sop) begin
        assume (join_pdf inside {4'(PcieTlp), 4'(PcieNext), 4'(PcieEdb)});
      end
    end
  end

  // Reference receive side, as in hu_pcie_rx_prop but on the merged stream.
  // Its watched packet is picked at its first beat, a DLLP included.

  function automatic logic [7:0] byte_at(input beat_t data, input int unsigned index);
    return data[(index/4)*32+31-8*(index%4)-:8];
  endfunction

  function automatic pcie_len_t carry_of(input pcie_len_t len, input pcie_len_t pos);
    return (len - pos > pcie_len_t'(PcieSegBytes)) ? pcie_len_t'(PcieSegBytes) : len - pos;
  endfunction

  localparam int unsigned OwedBits = 4;

  logic ref_open, ref_open_d;
  logic ref_watched, ref_watched_d;
  logic head_open, head_open_d;
  pcie_tag_t ref_tag, ref_tag_d;
  pcie_seg_idx_t ref_index, ref_index_d;
  pcie_len_t ref_len, ref_len_d;
  pcie_len_t ref_pos, ref_pos_d;
  logic watch_good, watch_good_d;
  logic [7:0] watch_byte, watch_byte_d;

  dw_t cur_first;
  logic cur_blocked;
  logic [8:0] cur_target;
  logic [7:0] cur_byte;

  logic [OwedBits-1:0] owed;
  logic watch_on;
  logic dllp_watched;
  logic watch_seen;
  logic [OwedBits-1:0] watch_ahead;
  logic watch_kind;
  pcie_len_t watch_len;

  logic [3:0] pdf_now;
  len_t len_now;
  dw_t first_now;
  logic poison_now;
  logic blocked_now;
  logic [8:0] beat_first;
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
    pdf_now = join_sop ? join_pdf : cur_pdf;
    len_now = join_sop ? join_len : cur_len;
    first_now = join_sop ? join_data[31:0] : cur_first;
    poison_now = join_poison;
    blocked_now = join_sop ? (!pe || !link_up) : cur_blocked;
    pre = pcie_prehdr_t'(first_now);
    seg = pcie_seg_dw_t'(first_now);
    pre_ok = pre.len != '0 && int'(pre.len) <= int'(MaxPktBytes)
        && (!pre.kind || int'(pre.len) <= int'(PcieMaxDllpBytes));
    bears_data = pdf_now == 4'(PcieNext)
        || (pdf_now == 4'(PcieEdb) && (len_now == len_t'(4) || poison_now));

    // Byte of this packet that would hold the watched byte
    beat_first = join_sop ? 9'd0 : 9'(len_beats(cur_len) - beats_left) * 9'd32;
    target_now = cur_target;
    if (join_sop) begin
      if (join_pdf == 4'(PcieTlp)) target_now = 9'(watch_pos) + 9'd4;
      else target_now = 9'(int'(watch_pos) - int'(seg.index) * int'(PcieSegBytes) + 4);
    end
    byte_now = cur_byte;
    if (beat && target_now >= beat_first && target_now < beat_first + 9'd32)
      byte_now = byte_at(join_data, int'(target_now - beat_first));

    // A TLP opens at the first beat of its 3h. A DLLP is owed there too,
    // because the merged stream brings the whole packet without a gap and
    // its poison and Length are final.
    open_tlp = beat && join_sop && !blocked_now && pdf_now == 4'(PcieTlp) && pre_ok && !pre.kind;
    owe_dllp = beat && join_sop && !blocked_now && pdf_now == 4'(PcieTlp) && pre_ok && pre.kind
        && !poison_now && len_now == len_t'(int'(pre.len) + 4);
    take_watch = pick && !watch_on && (open_tlp || owe_dllp);

    // Only the watched packet, or a 4h that continues it, may carry a byte
    carries_now = cur_carries;
    if (join_sop) begin
      carries_now = take_watch || (ref_watched && !head_open && join_pdf == 4'(PcieNext)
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
    if (beat && join_sop && !blocked_now && pdf_now == 4'(PcieTlp)) begin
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
    if (beat && join_eop && !blocked_now && ref_open_d && (head_open_d || bears_data)) begin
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

    // A DLLP is whole when it is owed, and its byte is taken at its end
    if (take_watch && owe_dllp) watch_good_d = 1'b1;
    if (beat && join_eop && (dllp_watched || (take_watch && owe_dllp))) watch_byte_d = byte_now;
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      ref_open <= 1'b0;
      ref_watched <= 1'b0;
      head_open <= 1'b0;
      watch_good <= 1'b0;
      owed <= '0;
      watch_on <= 1'b0;
      dllp_watched <= 1'b0;
      watch_seen <= 1'b0;
    end else begin
      if (take_watch && owe_dllp && !join_eop) dllp_watched <= 1'b1;
      else if (beat && join_eop) dllp_watched <= 1'b0;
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
      if (join_sop) begin
        cur_pdf <= join_pdf;
        cur_len <= join_len;
        cur_poison <= join_poison;
        cur_first <= first_now;
        cur_blocked <= blocked_now;
        cur_target <= target_now;
        cur_carries <= carries_now;
      end
      cur_byte <= byte_now;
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

  // Past the first DW every byte is zero but the watched one. A byte taken
  // from a wrong place then reaches the port as a zero, and a byte zeroed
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
    if (!rst && join_valid)
      assume (beat_quiet(join_data, beat_first, len_now, target_now, carries_now));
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

  // A watched TLP ended by a 4h of its tag that skips an index
  logic lost_middle;

  always_ff @(posedge clk) begin
    if (rst) lost_middle <= 1'b0;
    else if (beat && join_eop && ref_watched && !head_open && pdf_now == 4'(PcieNext)
        && seg.tag == ref_tag && seg.index == ref_index + 1'b1)
      lost_middle <= 1'b1;
  end

  c_two_segments :
  cover property (@(posedge clk) !rst && done_valid && !done_nullify && !done_kind
      && int'(done_len) > int'(PcieSegBytes));

  c_three_segments :
  cover property (@(posedge clk) !rst && done_valid && !done_nullify && !done_kind
      && int'(done_len) > 2 * int'(PcieSegBytes));

  c_lost_middle :
  cover property (@(posedge clk) !rst && done_valid && done_nullify && lost_middle);

  c_whole :
  cover property (@(posedge clk) !rst && done_valid && !done_nullify);

endmodule
