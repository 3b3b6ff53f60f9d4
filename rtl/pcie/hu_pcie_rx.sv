// Tunneled packets to the PCIe port. Each packet waits in the counted output
// buffer until its last beat is in, so its poison and length are known at
// its first beat. A 3h opens a TLP or DLLP and 4h segments of its tag and
// the next index continue it; every segment drops the DW in front of its
// bytes, and a carry register puts the bytes back into full port beats.
// Anything out of order ends the open TLP with nullify, and 1h, 2h, 5h and
// 6h are acted on in their place in the stream.
module hu_pcie_rx
  import hu_pkg::*;
  import hu_own_pkg::*;
#(
    parameter int unsigned InBeats = 16,
    parameter int unsigned MaxPktBytes = PcieMaxPktBytes,
    parameter bit Up = 1'b0
) (
    input logic clk,
    input logic rst,
    input logic clear,
    input logic pe,
    input logic pe_now,
    input logic tunnel_up,
    input logic link_up,
    input logic sleep,

    input  logic      in_valid,
    input  logic      in_sop,
    input  logic      in_eop,
    input  beat_t     in_data,
    // only PDF, Length and the head DW of the descriptor matter here
    /* verilator lint_off UNUSEDSIGNAL */
    input  pkt_desc_t in_desc,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic      in_poison,
    output logic      room_ret,

    output logic            out_valid,
    output logic            out_sop,
    output logic            out_eop,
    output logic            out_kind,
    output pcie_len_t       out_len,
    output beat_t           out_data,
    output logic      [4:0] out_last,
    output logic            out_nullify,

    output logic         os_out_valid,
    output logic [127:0] os_out_data,
    output logic         ei_out,
    output logic         perst,

    output logic drop_nopath,
    output logic drop_framing,
    output logic drop_poison,
    output logic drop_link,
    output logic idle
);

  localparam int unsigned CountBits = $clog2(InBeats + 1);
  localparam len_t FullLen = len_t'(4 + PcieSegBytes);

  typedef struct packed {
    beat_t      data;
    logic       sop;
    logic       eop;
    logic [3:0] pdf;
    len_t       len;
    logic       head_valid;
    dw_t        head;
  } entry_t;

  typedef enum logic [3:0] {
    ActDrop,
    ActEndDrop,
    ActEndWait,
    ActNullOpen,
    ActOpen,
    ActNext,
    ActOrdSet,
    ActEi,
    ActPerstOn,
    ActPerstOff
  } act_e;

  typedef enum logic [2:0] {
    CountNone,
    CountNoPath,
    CountFraming,
    CountPoisoned,
    CountLink
  } count_e;

  // output buffer
  entry_t in_entry;
  entry_t fifo_head;
  logic fifo_valid;
  logic fifo_pop;
  logic [CountBits-1:0] fifo_count;
  logic [CountBits-1:0] done_count;
  logic poison_head;
  // The crossbar sends only into counted room, and every packet in the
  // buffer has its poison entry, so these are not read
  /* verilator lint_off UNUSEDSIGNAL */
  logic fifo_in_ready;
  logic poison_valid;
  logic poison_in_ready;
  logic [CountBits-1:0] poison_count;
  logic unused_merge;
  /* verilator lint_on UNUSEDSIGNAL */
  logic room_ret_q;

  // head DW merge
  logic merge_ready;
  pkt_desc_t merge_in_desc;
  logic m_valid;
  logic m_sop;
  logic m_eop;
  beat_t m_data;
  // only PDF and Length of the merged descriptor are read
  /* verilator lint_off UNUSEDSIGNAL */
  pkt_desc_t m_desc;
  /* verilator lint_on UNUSEDSIGNAL */
  logic m_poison;

  // decode register
  typedef struct packed {
    logic          sop;
    logic          eop;
    beat_t         data;
    logic [3:0]    pdf;
    len_t          len;
    logic          poison;
    logic [5:0]    carried;
    logic [4:0]    short_idx;
    logic          pre_kind;
    pcie_tag_t     pre_tag;
    pcie_len_t     pre_len;
    logic          pre_bad;
    logic          pre_reject;
    logic          pre_longer;
    logic          pre_shorter;
    logic [4:0]    pre_segs;
    len_t          pre_first_len;
    len_t          pre_next_len;
    logic [7:0]    pre_last_bytes;
    logic [4:0]    pre_last_idx;
    pcie_tag_t     seg_tag;
    pcie_seg_idx_t seg_index;
  } dec_t;

  logic m_ready;
  dec_t dec;
  dec_t d;
  dec_t skid;
  logic d_valid;
  logic d_take;
  logic skid_valid;

  // open packet
  logic t_open;
  logic t_started;
  logic t_kind;
  pcie_tag_t t_tag;
  pcie_seg_idx_t t_next;
  pcie_seg_idx_t t_final_index;
  len_t t_next_len;
  logic [7:0] t_last_bytes;
  pcie_len_t t_len;
  logic [4:0] t_last_idx;
  logic tunnel_q;
  logic tunnel_fell;

  // segment in progress and the carry
  logic s_busy;
  logic s_drop;
  logic [5:0] s_dws;
  logic s_ends;
  logic s_null;
  logic [4:0] s_last_idx;
  logic [2:0] pending;
  beat_t prev;
  logic spill;
  logic spill_null;
  logic [4:0] spill_idx;

  // decision of this cycle
  logic link_block;
  logic abort;
  count_e abort_count;
  act_e act;
  count_e count;
  len_t expect_len;
  logic expect_final;
  logic longer;
  logic shorter;
  logic stream;
  logic seg_first;
  logic [3:0] beat_dws;
  logic [5:0] dws_left;
  logic [3:0] take_dws;
  logic data_done;
  logic ends_pkt;
  logic end_null;
  logic [4:0] end_idx;
  logic [4:0] total;
  logic [4:0] real_dws;
  logic emit;
  logic emit_sop;
  logic emit_eop;
  logic emit_null;
  logic end_now;
  logic wait_open;
  logic close;
  logic [4:0] mask_idx;
  logic mask_all;
  logic [2:0] pending_next;
  logic opening;
  logic pkt_kind;
  pcie_len_t pkt_len;
  beat_t aligned;

  // port side
  logic port_valid;
  logic port_sop;
  logic port_eop;
  logic port_nullify;
  logic port_kind;
  pcie_len_t port_len;
  beat_t port_data;
  logic [4:0] port_last;
  logic port_zero;

  // A packet waits here until its last beat is in, so the buffer must
  // hold the largest one
  if (InBeats < MaxIntBeats) begin : g_size
    $error("hu_pcie_rx: InBeats %0d cannot hold a tunneled packet", InBeats);
  end

  // ---------------------------------------------------------------------
  // Counted output buffer

  assign in_entry = '{
          data: in_data,
          sop: in_sop,
          eop: in_eop,
          pdf: in_desc.pdf,
          len: in_desc.len,
          head_valid: in_desc.head_valid,
          head: in_desc.head
      };

  hu_fifo #(
      .Width($bits(entry_t)),
      .Depth(InBeats)
  ) u_in (
      .clk      (clk),
      .rst      (rst),
      .flush    (clear),
      .in_valid (in_valid && !clear),
      .in_ready (fifo_in_ready),
      .in_data  (in_entry),
      .out_valid(fifo_valid),
      .out_ready(fifo_pop),
      .out_data (fifo_head),
      .count    (fifo_count)
  );

  // Poison of each complete packet, read at its first beat
  hu_fifo #(
      .Width(1),
      .Depth(InBeats)
  ) u_poison (
      .clk      (clk),
      .rst      (rst),
      .flush    (clear),
      .in_valid (in_valid && in_eop && !clear),
      .in_ready (poison_in_ready),
      .in_data  (in_poison),
      .out_valid(poison_valid),
      .out_ready(fifo_pop && fifo_head.eop),
      .out_data (poison_head),
      .count    (poison_count)
  );

  // A packet leaves the buffer only once its last beat is in
  assign fifo_pop = fifo_valid && merge_ready && (!fifo_head.sop || done_count != '0);

  always_ff @(posedge clk) begin
    if (rst || clear) done_count <= '0;
    else
      done_count <= done_count + CountBits'(in_valid && in_eop)
          - CountBits'(fifo_pop && fifo_head.eop);
  end

  // Room goes back a cycle after the pop, from a register. The crossbar
  // restarts its count a cycle before our registered clear, so a pop in
  // that cycle or the clear cycle returns nothing.
  always_ff @(posedge clk) begin
    if (rst || clear) room_ret_q <= 1'b0;
    else room_ret_q <= fifo_pop;
  end

  assign room_ret = room_ret_q && !clear;

  always_comb begin
    merge_in_desc = '0;
    merge_in_desc.pdf = fifo_head.pdf;
    merge_in_desc.len = fifo_head.len;
    merge_in_desc.head_valid = fifo_head.head_valid;
    merge_in_desc.head = fifo_head.head;
  end

  hu_head_merge u_merge (
      .clk       (clk),
      .rst       (rst),
      .flush     (clear),
      .in_valid  (fifo_valid && (!fifo_head.sop || done_count != '0)),
      .in_ready  (merge_ready),
      .in_sop    (fifo_head.sop),
      .in_eop    (fifo_head.eop),
      .in_data   (fifo_head.data),
      .in_desc   (merge_in_desc),
      .in_poison (poison_head),
      .out_valid (m_valid),
      .out_ready (m_ready),
      .out_sop   (m_sop),
      .out_eop   (m_eop),
      .out_data  (m_data),
      .out_desc  (m_desc),
      .out_poison(m_poison),
      .busy_next (unused_merge)
  );

  // ---------------------------------------------------------------------
  // Decode register

  // Segment count and last segment of a length L: with q0 = L / 256, L is
  // 252 q0 + L % 256 + 4 q0, and the remainder is below 504, so one
  // correction finds L / 252.
  always_comb begin
    // reserved bits of the first DW are not checked
    /* verilator lint_off UNUSEDSIGNAL */
    pcie_prehdr_t pre;
    pcie_seg_dw_t seg;
    /* verilator lint_on UNUSEDSIGNAL */
    logic [8:0] rem;
    logic wrap;
    logic [4:0] segs;
    logic [7:0] last;

    pre  = pcie_prehdr_t'(m_data[31:0]);
    seg  = pcie_seg_dw_t'(m_data[31:0]);
    rem  = 9'(pre.len[7:0]) + {2'b00, pre.len[12:8], 2'b00};
    wrap = (rem >= 9'(PcieSegBytes));
    segs = pre.len[12:8] + 5'(wrap);
    last = wrap ? 8'(rem - 9'(PcieSegBytes)) : rem[7:0];
    if (last == '0) last = 8'(PcieSegBytes);
    else segs = segs + 5'd1;

    dec.sop = m_sop;
    dec.eop = m_eop;
    dec.data = m_data;
    dec.pdf = m_desc.pdf;
    dec.len = m_desc.len;
    dec.poison = m_poison;
    dec.carried = (m_desc.len < len_t'(4)) ? '0 : 6'((m_desc.len - len_t'(1)) >> 2);
    dec.short_idx = m_desc.len[4:0] - 5'd5;
    dec.pre_kind = pre.kind;
    dec.pre_tag = pre.tag;
    dec.pre_len = pre.len;
    dec.pre_bad = (pre.len == '0) || (pre.len > pcie_len_t'(MaxPktBytes))
        || (pre.kind && pre.len > pcie_len_t'(PcieMaxDllpBytes));
    dec.pre_segs = segs;
    dec.pre_first_len = (segs == 5'd1) ? len_t'(last) + len_t'(4) : FullLen;
    dec.pre_longer = (m_desc.len > dec.pre_first_len);
    dec.pre_shorter = (m_desc.len < dec.pre_first_len);
    dec.pre_reject = dec.pre_bad || (pre.kind && m_desc.len != dec.pre_first_len);
    dec.pre_next_len = (segs == 5'd2) ? len_t'(last) + len_t'(4) : FullLen;
    dec.pre_last_bytes = last;
    dec.pre_last_idx = pre.len[4:0] - 5'd1;
    dec.seg_tag = seg.tag;
    dec.seg_index = seg.index;
  end

  // A skid register sits behind the decode register, so the merge's ready
  // comes from a flop and the decisions below reach no further back than
  // the decode register's enable.
  assign m_ready = !skid_valid;

  always_ff @(posedge clk) begin
    if (rst || clear) begin
      d_valid <= 1'b0;
      skid_valid <= 1'b0;
    end else if (!d_valid || d_take) begin
      d_valid <= skid_valid || m_valid;
      skid_valid <= 1'b0;
    end else if (m_valid && m_ready) begin
      skid_valid <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!d_valid || d_take) d <= skid_valid ? skid : dec;
    if (m_valid && m_ready) skid <= dec;
  end

  // ---------------------------------------------------------------------
  // Packet decisions, at the first beat of each tunneled packet

  assign link_block = !link_up || (Up && perst);

  // A TLP that loses PE, the link or the tunnel is ended between packets
  always_ff @(posedge clk) begin
    if (rst || clear) tunnel_q <= 1'b0;
    else tunnel_q <= tunnel_up;
  end

  always_comb begin
    abort = 1'b0;
    abort_count = CountNone;
    if (t_open && !s_busy) begin
      if (!pe) begin
        abort = 1'b1;
        abort_count = CountFraming;
      end else if (link_block) begin
        abort = 1'b1;
        abort_count = CountLink;
      end else if (tunnel_fell) begin
        abort = 1'b1;
        abort_count = CountFraming;
      end
    end
  end

  // The checks go in the order PE, link and PERST#, poison, then the PDF,
  // Length and Pre-Header.
  always_comb begin
    if (d.pdf == PcieTlp) begin
      expect_final = (d.pre_segs == 5'd1);
      expect_len = d.pre_first_len;
      longer = d.pre_longer;
      shorter = d.pre_shorter;
    end else begin
      expect_final = (t_next == t_final_index);
      expect_len = t_next_len;
      longer = (d.len > t_next_len);
      shorter = (d.len < t_next_len);
    end

    act   = ActDrop;
    count = CountNone;
    if (!d.sop) begin
      act = ActDrop;
    end else if (!pe) begin
      count = CountNoPath;
    end else if (link_block && d.pdf inside {PcieTlp, PcieNext, PcieEdb}) begin
      count = CountLink;
    end else if (d.poison) begin
      count = CountPoisoned;
      if (d.pdf == PcieTlp && t_open) begin
        act   = ActEndWait;
        count = CountNone;
      end else if (d.pdf == PcieTlp && !d.pre_kind && !d.pre_bad) begin
        act = ActNullOpen;
      end else if (d.pdf inside {PcieNext, PcieEdb} && t_open) begin
        act = ActEndDrop;
      end
    end else begin
      count = CountFraming;
      case (d.pdf)
        PcieOrdSet: begin
          if (d.len == len_t'(PcieOsBytes)) begin
            act   = ActOrdSet;
            count = CountNone;
          end
        end
        PcieEi: begin
          if (d.len == len_t'(4)) begin
            act   = ActEi;
            count = CountNone;
          end
        end
        PciePerstOn, PciePerstOff: begin
          if (Up && d.len == len_t'(4)) begin
            act   = (d.pdf == PciePerstOn) ? ActPerstOn : ActPerstOff;
            count = CountNone;
          end
        end
        PcieTlp: begin
          if (d.pre_reject) begin
            act = t_open ? ActEndDrop : ActDrop;
          end else if (t_open) begin
            act = ActEndWait;
          end else if (shorter && d.carried == '0) begin
            act = ActNullOpen;
          end else begin
            act = ActOpen;
            if (!longer && !shorter) count = CountNone;
          end
        end
        PcieNext: begin
          if (!t_open) begin
            act = ActDrop;
          end else if (d.seg_tag != t_tag || d.seg_index != t_next || d.carried == '0) begin
            act = ActEndDrop;
          end else begin
            act = ActNext;
            if (!longer && !shorter) count = CountNone;
          end
        end
        PcieEdb: begin
          if (d.len != len_t'(4) || !t_open) begin
            act = ActDrop;
          end else begin
            act = ActEndDrop;
            if (d.seg_tag == t_tag && d.seg_index == t_next) count = CountNone;
          end
        end
        default: ;
      endcase
    end
  end

  // ---------------------------------------------------------------------
  // Realignment

  // The previous beat holds pending DWs at its top that have not gone to the
  // port. A segment's first beat brings 7 DWs after its first DW, the
  // others 8, and a port beat leaves once 8 are there. The end of a packet
  // can need one more beat from the carry alone (spill), during which the
  // buffer waits. A segment that is too short ends the TLP after its own
  // bytes, and one that is too long after byte L - 1.
  assign seg_first = !s_busy;
  assign stream = d_valid && !spill && !clear && !abort
      && (seg_first ? (act inside {ActOpen, ActNext}) : !s_drop);
  assign beat_dws = seg_first ? 4'd7 : 4'd8;
  assign dws_left = !seg_first ? s_dws : (shorter ? d.carried : 6'((expect_len - len_t'(1)) >> 2));
  assign take_dws = (6'(beat_dws) > dws_left) ? 4'(dws_left) : beat_dws;
  assign data_done = (dws_left == 6'(take_dws));
  assign ends_pkt = seg_first ? (expect_final || longer || shorter) : s_ends;
  assign end_null = seg_first ? (longer || shorter) : s_null;
  assign total = 5'(pending) + 5'(beat_dws);
  assign real_dws = 5'(pending) + 5'(take_dws);

  always_comb begin
    end_idx = s_last_idx;
    if (seg_first) begin
      if (shorter) end_idx = d.short_idx - ((d.pdf == PcieTlp) ? 5'd0 : {t_next[2:0], 2'b00});
      else end_idx = (act == ActOpen) ? d.pre_last_idx : t_last_idx;
    end
  end

  assign opening = stream && seg_first && (act == ActOpen);
  assign pkt_kind = opening ? d.pre_kind : (act == ActNullOpen && !t_open) ? 1'b0 : t_kind;
  assign pkt_len = (opening || (act == ActNullOpen && !t_open)) ? d.pre_len : t_len;

  assign end_now = !spill && !clear && t_open && !s_busy
      && (abort || (d_valid && act inside {ActEndDrop, ActEndWait}));

  always_comb begin
    emit = 1'b0;
    emit_sop = !t_started;
    emit_eop = 1'b0;
    emit_null = 1'b0;
    close = 1'b0;
    mask_idx = 5'd31;
    mask_all = 1'b0;
    pending_next = pending;

    if (clear) begin
      // a TLP half sent ends with a zero beat
      emit = t_started;
      emit_eop = 1'b1;
      emit_null = 1'b1;
      mask_all = 1'b1;
      mask_idx = '0;
    end else if (spill) begin
      emit = 1'b1;
      emit_eop = 1'b1;
      emit_null = spill_null;
      mask_idx = spill_idx;
      close = 1'b1;
      pending_next = '0;
    end else if (end_now) begin
      // whatever the carry holds, or a zero beat
      emit = 1'b1;
      emit_eop = 1'b1;
      emit_null = 1'b1;
      mask_all = (pending == '0);
      mask_idx = (pending == '0) ? 5'd0 : 5'({pending, 2'b00} - 5'd1);
      close = 1'b1;
      pending_next = '0;
    end else if (d_valid && seg_first && act == ActNullOpen) begin
      // a TLP that opens and ends at once reaches the port as one beat
      emit = 1'b1;
      emit_sop = 1'b1;
      emit_eop = 1'b1;
      emit_null = 1'b1;
      mask_all = 1'b1;
      mask_idx = '0;
      close = 1'b1;
    end else if (stream) begin
      if (data_done && ends_pkt) begin
        emit = 1'b1;
        if (real_dws <= 5'd8) begin
          emit_eop = 1'b1;
          emit_null = end_null;
          mask_idx = end_idx;
          close = 1'b1;
          pending_next = '0;
        end else begin
          pending_next = 3'(total - 5'd8);
        end
      end else if (total >= 5'd8) begin
        emit = 1'b1;
        pending_next = 3'(total - 5'd8);
      end else begin
        pending_next = 3'(total);
      end
    end
  end

  always_comb begin
    logic [2*BeatBits-1:0] window;
    beat_t cur;
    cur = seg_first ? {32'd0, d.data[BeatBits-1:32]} : d.data;
    window = {cur, prev};
    aligned = window[32*(8-int'(pending))+:BeatBits];
  end

  // The head beat goes unless it waits behind an end, a spill or a clear.
  // Only a 3h waits for the end of the open TLP, so the decode register's
  // enable is formed from that alone and not from the whole decision.
  assign wait_open = d.sop && d.pdf == PcieTlp && (d.poison || !d.pre_reject);
  assign d_take = d_valid && !spill && !clear && !(t_open && !s_busy && (abort || wait_open));

  // ---------------------------------------------------------------------
  // State

  always_ff @(posedge clk) begin
    if (rst || clear) begin
      s_busy <= 1'b0;
      s_drop <= 1'b0;
      s_dws <= '0;
      s_ends <= 1'b0;
      s_null <= 1'b0;
      s_last_idx <= '0;
    end else if (d_take) begin
      s_busy <= !d.eop;
      if (seg_first) begin
        s_drop <= !stream || (data_done && ends_pkt);
        s_ends <= ends_pkt;
        s_null <= end_null;
        s_last_idx <= end_idx;
      end else if (stream && data_done) begin
        s_drop <= 1'b1;
      end
      s_dws <= dws_left - 6'(take_dws);
    end
  end

  always_ff @(posedge clk) begin
    if (rst || clear) begin
      t_open <= 1'b0;
      t_started <= 1'b0;
      t_kind <= 1'b0;
      t_tag <= '0;
      t_next <= '0;
      t_final_index <= '0;
      t_next_len <= '0;
      t_last_bytes <= '0;
      t_len <= '0;
      t_last_idx <= '0;
      tunnel_fell <= 1'b0;
      pending <= '0;
      spill <= 1'b0;
      spill_null <= 1'b0;
      spill_idx <= '0;
    end else begin
      pending <= pending_next;
      spill <= stream && data_done && ends_pkt && (real_dws > 5'd8);
      spill_null <= end_null;
      spill_idx <= end_idx;

      if (opening) begin
        t_open <= 1'b1;
        t_kind <= d.pre_kind;
        t_tag <= d.pre_tag;
        t_next <= 5'd1;
        t_final_index <= d.pre_segs - 5'd1;
        t_next_len <= d.pre_next_len;
        t_last_bytes <= d.pre_last_bytes;
        t_len <= d.pre_len;
        t_last_idx <= d.pre_last_idx;
      end else if (stream && seg_first) begin
        t_next <= t_next + 1'b1;
        t_next_len <= (t_next + 5'd1 == t_final_index) ? len_t'(t_last_bytes) + len_t'(4) : FullLen;
      end

      if (tunnel_q && !tunnel_up && pe && (t_open || opening)) tunnel_fell <= 1'b1;

      if (emit) t_started <= 1'b1;
      if (close) begin
        t_open <= 1'b0;
        t_started <= 1'b0;
        tunnel_fell <= 1'b0;
      end
    end
  end

  // The carry may take a segment that is then dropped, because every such
  // case ends the open TLP from the carry in the same cycle
  always_ff @(posedge clk) begin
    if (d_take && (seg_first ? (d.pdf inside {PcieTlp, PcieNext}) : !s_drop)) prev <= d.data;
  end

  // ---------------------------------------------------------------------
  // Port side registers

  // The beat and its framing are registered once before the bytes past
  // the end are cleared, which keeps the packet decisions off the wide
  // output path.
  always_ff @(posedge clk) begin
    if (rst) begin
      port_valid <= 1'b0;
      port_sop <= 1'b0;
      port_eop <= 1'b0;
      port_nullify <= 1'b0;
    end else begin
      port_valid <= emit;
      port_sop <= emit && emit_sop;
      port_eop <= emit && emit_eop;
      port_nullify <= emit && emit_null;
    end
  end

  always_ff @(posedge clk) begin
    port_kind <= pkt_kind;
    port_len  <= pkt_len;
    port_data <= aligned;
    port_last <= mask_idx;
    port_zero <= mask_all;
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      out_valid <= 1'b0;
      out_sop <= 1'b0;
      out_eop <= 1'b0;
      out_nullify <= 1'b0;
    end else begin
      out_valid <= port_valid;
      out_sop <= port_sop;
      out_eop <= port_eop;
      out_nullify <= port_nullify;
    end
  end

  always_ff @(posedge clk) begin
    out_kind <= port_kind;
    out_len  <= port_len;
    out_last <= port_last;
    for (int b = 0; b < int'(BeatBytes); b++) begin
      out_data[32*(b/4)+31-8*(b%4)-:8] <=
          (port_zero || b > int'(port_last)) ? 8'd0 : port_data[32*(b/4)+31-8*(b%4)-:8];
    end
  end

  // ---------------------------------------------------------------------
  // Control packets

  always_ff @(posedge clk) begin
    if (rst) os_out_valid <= 1'b0;
    else os_out_valid <= d_take && seg_first && act == ActOrdSet;
  end

  always_ff @(posedge clk) begin
    if (d_take && seg_first && act == ActOrdSet) os_out_data <= d.data[127:0];
  end

  // PERST# of an Upstream adapter is released only by a 6h with PE set,
  // outside Sleep. PE is taken here before its register, so that a 6h in
  // the cycle PE clears cannot release PERST# for a cycle.
  always_ff @(posedge clk) begin
    if (rst || clear || !pe || !pe_now) begin
      ei_out <= 1'b1;
      perst  <= 1'b1;
    end else begin
      if (d_take && seg_first && act == ActEi) ei_out <= d.data[0];
      if (sleep || (d_take && seg_first && act == ActPerstOn)) perst <= 1'b1;
      else if (d_take && seg_first && act == ActPerstOff) perst <= 1'b0;
    end
  end

  // Counts, at most one a cycle: an ended TLP takes its cycle alone
  always_ff @(posedge clk) begin
    count_e event_q;
    if (abort && end_now) event_q = abort_count;
    else if (end_now && d_valid && act == ActEndWait) event_q = count;
    else if (d_take && seg_first) event_q = count;
    else event_q = CountNone;
    if (rst || clear) begin
      drop_nopath  <= 1'b0;
      drop_framing <= 1'b0;
      drop_poison  <= 1'b0;
      drop_link    <= 1'b0;
    end else begin
      drop_nopath  <= (event_q == CountNoPath);
      drop_framing <= (event_q == CountFraming);
      drop_poison  <= (event_q == CountPoisoned);
      drop_link    <= (event_q == CountLink);
    end
  end

  // An open TLP waiting for its next segment does not keep the adapter busy
  assign idle = (fifo_count == '0) && !m_valid && !skid_valid && !d_valid && !s_busy && !spill
      && !emit && !port_valid && !out_valid;

endmodule
