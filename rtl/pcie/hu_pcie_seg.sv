// PCIe port to tunneled segments. Each packet from the port is checked
// against the length it gave on its first beat, then cut into segments of
// 252 bytes, each sent after a Pre-Header (3h) or a segment DW (4h). Every
// segment moves its bytes one DW further along the output beats than the
// last, so a rotator picks each output beat from the current and previous
// port beats. A segment becomes visible to the sender only once it is
// complete, which is when we know whether it ends a nullified packet.
module hu_pcie_seg
  import hu_pkg::*;
  import hu_own_pkg::*;
#(
    parameter int unsigned MaxPktBytes = PcieMaxPktBytes,
    parameter int unsigned DataDepth   = 2 * MaxIntBeats,
    parameter int unsigned DescDepth   = 4
) (
    input logic clk,
    input logic rst,
    input logic clear,
    input logic active,
    input logic count_full,
    // the port's link is down or its PERST# asserted
    input logic stop,

    input  logic            in_valid,
    output logic            in_ready,
    input  logic            in_sop,
    input  logic            in_eop,
    input  logic            in_kind,
    input  pcie_len_t       in_len,
    input  beat_t           in_data,
    input  logic      [4:0] in_last,
    input  logic            in_nullify,

    output logic drop_nopath,
    output logic drop_framing,
    output logic idle,
    // a beat taken this cycle that is not of a rest being dropped
    output logic intake,

    // complete segments, beats and one descriptor each
    output logic beat_valid,
    input logic beat_pop,
    output beat_t beat_data,
    output logic seg_valid,
    input logic seg_pop,
    output pcie_fate_e seg_fate,
    output logic [3:0] seg_pdf,
    output len_t seg_len,
    output logic [3:0] seg_beats
);

  localparam int unsigned BeatIdxBits = $clog2((MaxPktBytes + BeatBytes - 1) / BeatBytes + 1);
  localparam int unsigned DataCountBits = $clog2(DataDepth + 1);
  localparam int unsigned DescCountBits = $clog2(DescDepth + 1);

  typedef logic [BeatIdxBits-1:0] beat_idx_t;

  typedef struct packed {
    logic       cut;
    logic       sop;
    logic       eop;
    logic       kind;
    pcie_len_t  len;
    logic [4:0] last;
    logic       nullify;
    beat_t      data;
  } port_t;

  typedef struct packed {
    pcie_fate_e fate;
    logic [3:0] pdf;
    len_t       len;
    logic [3:0] beats;
  } desc_t;

  // input queue
  port_t port_in;
  port_t head;
  logic head_valid;
  logic head_pop;
  logic [1:0] queue_count;
  logic head_rest;
  logic queue_rest;
  logic in_rest;

  // framing
  logic in_pkt;
  logic skip;
  beat_idx_t p_beat;
  beat_idx_t p_last_beat;
  logic [4:0] p_last_idx;
  logic p_kind;
  pcie_len_t last_byte;
  logic start;
  logic start_bad;
  logic stray;
  logic keep;
  logic restart;
  logic restart_now;
  logic stop_q;
  logic cut_now;
  logic cut_pending;
  logic cut_here;
  logic cut_close;
  logic close_now;
  logic f_room;
  logic port_mid;
  beat_idx_t beat_idx;
  logic at_last;
  logic [4:0] last_idx;
  logic [4:0] bytes_idx;
  logic beat_end;
  logic beat_framing;
  logic beat_skip;
  beat_t masked;

  logic f_valid;
  logic f_ready;
  logic f_sop;
  logic f_end;
  logic f_null;
  logic f_kind;
  pcie_len_t f_len;
  logic [3:0] f_dws;
  beat_t f_data;

  // rotator
  logic r_open;
  logic [2:0] r_pending;
  logic [2:0] r_beat;
  pcie_seg_idx_t r_seg;
  logic r_done_in;
  logic [3:0] r_left;
  logic r_kind;
  pcie_len_t r_len;
  pcie_len_t r_rest;
  logic r_null;
  beat_t prev;
  logic room;
  logic first;
  logic [3:0] need;
  logic want;
  logic take;
  logic step;
  logic [3:0] available;
  logic [3:0] emit;
  logic done_in;
  logic pkt_done;
  logic seg_done;
  logic [3:0] shift;
  pcie_len_t pkt_len;
  pcie_len_t pkt_rest;
  logic pkt_kind;
  logic pkt_null;
  dw_t header;
  beat_t rotated;

  logic o_valid;
  logic o_seg_end;
  beat_t o_data;
  desc_t o_desc;

  // staging
  logic [DataCountBits-1:0] data_count;
  logic [DescCountBits-1:0] desc_count;
  // The rotator counts the room of both queues before it steps
  /* verilator lint_off UNUSEDSIGNAL */
  logic data_in_ready;
  logic desc_in_ready;
  /* verilator lint_on UNUSEDSIGNAL */
  desc_t desc_head;

  // ---------------------------------------------------------------------
  // Input queue

  // Port beats land in a two-entry queue, so the ready comes from its count
  // and the framing checks start from flops.
  assign port_in = '{
          cut: cut_now || cut_pending,
          sop: in_sop,
          eop: in_eop,
          kind: in_kind,
          len: in_len,
          last: in_last,
          nullify: in_nullify,
          data: in_data
      };

  hu_fifo #(
      .Width($bits(port_t)),
      .Depth(2)
  ) u_port (
      .clk      (clk),
      .rst      (rst),
      .flush    (clear),
      .in_valid (in_valid),
      .in_ready (in_ready),
      .in_data  (port_in),
      .out_valid(head_valid),
      .out_ready(head_pop),
      .out_data (head),
      .count    (queue_count)
  );

  // ---------------------------------------------------------------------
  // Framing against the length of the first beat

  assign last_byte = head.len - 1'b1;
  assign start = !in_pkt && head.sop;
  assign start_bad = (head.len == '0) || (head.len > pcie_len_t'(MaxPktBytes))
      || (head.kind && head.len > pcie_len_t'(PcieMaxDllpBytes));
  assign stray = !in_pkt && !skip && !head.sop;
  assign keep = (in_pkt && !head.sop) || (start && active && !start_bad);

  // A start inside a packet ends that packet first, with an end marker of
  // no data, and is taken in the next cycle
  assign restart = in_pkt && head.sop;
  assign f_room = !f_valid || f_ready;

  assign beat_idx = start ? '0 : p_beat;
  assign at_last = start ? (last_byte[12:5] == '0) : (p_beat == p_last_beat);
  assign last_idx = start ? last_byte[4:0] : p_last_idx;

  // A beat that ends early or runs past the length ends the packet there,
  // nullified. Beats after an overrun are dropped up to the port's end or
  // its next start.
  always_comb begin
    beat_end = 1'b0;
    beat_framing = 1'b0;
    beat_skip = 1'b0;
    bytes_idx = 5'd31;
    if (at_last) begin
      beat_end  = 1'b1;
      bytes_idx = last_idx;
      if (!head.eop || head.last > last_idx) begin
        beat_framing = 1'b1;
        beat_skip = !head.eop;
      end else if (head.last < last_idx) begin
        beat_framing = 1'b1;
        bytes_idx = head.last;
      end
    end else if (head.eop) begin
      beat_end = 1'b1;
      beat_framing = 1'b1;
      bytes_idx = head.last;
    end
  end

  always_comb begin
    masked = head.data;
    for (int b = 0; b < int'(BeatBytes); b++) begin
      if (b > int'(bytes_idx)) masked[32*(b/4)+31-8*(b%4)-:8] = '0;
    end
  end

  // Every beat taken can count, so none is taken while the adapter's count
  // backlog is full
  assign head_pop = head_valid && !count_full && !restart && !(cut_here && in_pkt)
      && (!keep || f_room);
  assign restart_now = head_valid && !count_full && restart && !cut_here && f_room;

  // Link down, or PERST# at an Upstream adapter, stops the port, which may
  // never finish its packet. The beats taken before the stop are the whole
  // packet, so the cut rides on the first beat after it, or waits here
  // while no beat follows, and closes an open packet once it reaches the
  // head. It counts nothing. A pending cut that closes in the cycle a beat
  // carries it off finds no packet open when that beat reaches the head.
  assign cut_now = stop && !stop_q;
  assign cut_here = head_valid ? head.cut : cut_pending;
  assign cut_close = cut_here && in_pkt && f_room;
  assign close_now = restart_now || cut_close;

  always_ff @(posedge clk) begin
    if (rst) stop_q <= 1'b1;
    else stop_q <= stop;
  end

  always_ff @(posedge clk) begin
    if (rst || clear) cut_pending <= 1'b0;
    else if (in_valid && in_ready) cut_pending <= 1'b0;
    else if (cut_now) cut_pending <= 1'b1;
    else if (!head_valid && (!in_pkt || f_room)) cut_pending <= 1'b0;
  end

  // The port's own framing, so that the rest of a packet cut by a clear is
  // dropped without a count
  always_ff @(posedge clk) begin
    if (rst) port_mid <= 1'b0;
    else if (in_valid && in_ready) port_mid <= !in_eop;
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      in_pkt <= 1'b0;
      skip <= 1'b0;
      p_beat <= '0;
      p_last_beat <= '0;
      p_last_idx <= '0;
      p_kind <= 1'b0;
    end else if (clear) begin
      in_pkt <= 1'b0;
      skip   <= (in_valid && in_ready) ? !in_eop : port_mid;
    end else if (close_now) begin
      in_pkt <= 1'b0;
      skip   <= cut_close;
    end else if (head_pop) begin
      if (keep) begin
        in_pkt <= !beat_end;
        skip   <= beat_skip;
        p_beat <= beat_idx + 1'b1;
      end else begin
        in_pkt <= 1'b0;
        skip   <= (skip || start) && !head.eop;
      end
      if (start) begin
        p_last_beat <= beat_idx_t'(last_byte[12:5]);
        p_last_idx <= last_byte[4:0];
        p_kind <= head.kind;
      end
    end
  end

  assign drop_nopath = head_pop && start && !active;
  assign drop_framing = (head_pop && (stray || (start && active && start_bad)
      || (keep && beat_framing))) || restart_now;

  always_ff @(posedge clk) begin
    if (rst || clear) f_valid <= 1'b0;
    else if (f_room) f_valid <= (head_pop && keep) || close_now;
  end

  always_ff @(posedge clk) begin
    if (close_now) begin
      f_sop  <= 1'b0;
      f_end  <= 1'b1;
      f_null <= 1'b1;
      f_dws  <= '0;
      f_data <= '0;
    end else if (head_pop && keep) begin
      f_sop  <= start;
      f_end  <= beat_end;
      // a DLLP cannot be nullified, so its flag is read on framing only
      f_null <= beat_framing || (head.nullify && !(start ? head.kind : p_kind));
      f_kind <= start ? head.kind : p_kind;
      f_len  <= head.len;
      f_dws  <= 4'(bytes_idx[4:2]) + 4'd1;
      f_data <= masked;
    end
  end

  // ---------------------------------------------------------------------
  // Rotator

  // The previous port beat holds r_pending DWs, at its top, that are not out
  // yet. Output beat 0 of a segment carries the first DW and 7 data DWs,
  // the others 8, so a new port beat is taken whenever the pending DWs fall
  // short. The output beat is the 16-DW window {current, previous} read
  // from DW 8 - r_pending - (beat 0).
  assign room = (32'(data_count) + 32'(o_valid) < DataDepth)
      && (32'(desc_count) + 32'(o_valid && o_seg_end) < DescDepth);

  assign first = !r_open;
  assign need = (r_beat == '0) ? 4'd7 : 4'd8;
  assign want = !r_done_in && (4'(r_pending) < need);
  assign take = want && f_valid && room && (r_open || f_sop);
  assign step = room && (r_open ? (!want || f_valid) : (f_valid && f_sop));
  assign f_ready = take;

  always_comb begin
    if (take) available = f_end ? 4'(r_pending) + f_dws : 4'(r_pending) + 4'd8;
    else if (r_done_in) available = r_left;
    else available = 4'(r_pending);
  end

  assign emit = (available < need) ? available : need;
  assign done_in = r_done_in || (take && f_end);
  assign pkt_done = done_in && (available == emit);
  assign seg_done = pkt_done || (r_beat == 3'd7);

  assign pkt_len = first ? f_len : r_len;
  assign pkt_rest = first ? f_len : r_rest;
  assign pkt_kind = first ? f_kind : r_kind;
  assign pkt_null = (take && f_end) ? f_null : (!first && r_null);

  // The tag fields stay zero here. The sender fills them in, since only it
  // knows whether a TLP's 3h leaves.
  always_comb begin
    pcie_prehdr_t pre;
    pcie_seg_dw_t seg;
    pre = '0;
    pre.kind = pkt_kind;
    pre.len = pkt_len;
    seg = '0;
    seg.index = r_seg;
    header = (r_seg == '0) ? dw_t'(pre) : dw_t'(seg);
  end

  assign shift = 4'd8 - 4'(r_pending) - 4'(r_beat == '0);

  always_comb begin
    logic [2*BeatBits-1:0] window;
    window  = {(r_done_in ? '0 : f_data), prev};
    rotated = BeatBits'(window >> (32 * shift));
    if (r_beat == '0) rotated[31:0] = header;
  end

  always_ff @(posedge clk) begin
    if (rst || clear) begin
      r_open <= 1'b0;
      r_pending <= '0;
      r_beat <= '0;
      r_seg <= '0;
      r_done_in <= 1'b0;
      r_left <= '0;
      r_kind <= 1'b0;
      r_len <= '0;
      r_rest <= '0;
      r_null <= 1'b0;
    end else if (step) begin
      r_kind <= pkt_kind;
      r_len  <= pkt_len;
      r_rest <= (seg_done && !pkt_done) ? pkt_rest - pcie_len_t'(PcieSegBytes) : pkt_rest;
      r_null <= pkt_null;
      r_left <= available - emit;
      if (pkt_done) begin
        r_open <= 1'b0;
        r_pending <= '0;
        r_beat <= '0;
        r_seg <= '0;
        r_done_in <= 1'b0;
      end else begin
        r_open <= 1'b1;
        r_pending <= 3'(4'(r_pending) + (take ? 4'd8 : 4'd0) - need);
        r_beat <= r_beat + 1'b1;
        if (seg_done) r_seg <= r_seg + 1'b1;
        r_done_in <= done_in;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (take) prev <= f_data;
  end

  // Output register, then the staging queues
  always_ff @(posedge clk) begin
    if (rst || clear) begin
      o_valid   <= 1'b0;
      o_seg_end <= 1'b0;
    end else begin
      o_valid   <= step;
      o_seg_end <= step && seg_done;
    end
  end

  always_ff @(posedge clk) begin
    if (step) begin
      o_data <= rotated;
      o_desc.pdf <= (r_seg == '0) ? PcieTlp : PcieNext;
      // bytes of the segment, 252 but for the last
      o_desc.len <= pkt_done ? len_t'(pkt_rest) + len_t'(4) : len_t'(4 + PcieSegBytes);
      o_desc.beats <= 4'(r_beat) + 4'd1;
      // A TLP of 253 to 256 bytes ends in the port beat that completes
      // segment 0, so a bad end there drops the 3h and, behind it, the rest
      if (pkt_done && pkt_null) o_desc.fate <= (r_seg == '0) ? PcieFateDrop : PcieFateEdb;
      else if (seg_done && done_in && pkt_null && r_seg == '0) o_desc.fate <= PcieFateDrop;
      else o_desc.fate <= PcieFateSend;
    end
  end

  // ---------------------------------------------------------------------
  // Staging of complete segments

  hu_fifo #(
      .Width(BeatBits),
      .Depth(DataDepth)
  ) u_beats (
      .clk      (clk),
      .rst      (rst),
      .flush    (clear),
      .in_valid (o_valid),
      .in_ready (data_in_ready),
      .in_data  (o_data),
      .out_valid(beat_valid),
      .out_ready(beat_pop),
      .out_data (beat_data),
      .count    (data_count)
  );

  hu_fifo #(
      .Width($bits(desc_t)),
      .Depth(DescDepth)
  ) u_descs (
      .clk      (clk),
      .rst      (rst),
      .flush    (clear),
      .in_valid (o_seg_end),
      .in_ready (desc_in_ready),
      .in_data  (o_desc),
      .out_valid(seg_valid),
      .out_ready(seg_pop),
      .out_data (desc_head),
      .count    (desc_count)
  );

  assign seg_fate = desc_head.fate;
  assign seg_pdf = desc_head.pdf;
  assign seg_len = desc_head.len;
  assign seg_beats = desc_head.beats;

  // Idle

  // The rest of a packet being dropped holds no data, so neither a skip nor
  // its beats in the queue or at the port keep us busy. After a clear the
  // port may stream that rest for a long time, or never finish it. A second
  // queued beat, or a head that cannot pop, could be the start of the next
  // packet, so those still count.
  assign head_rest = skip && !head.sop;
  assign queue_rest = (queue_count == '0) || ((queue_count == 2'd1) && head_rest);
  assign in_rest = skip && !in_sop
      && ((queue_count == '0) || ((queue_count == 2'd1) && head_rest && !head.eop && !count_full));
  assign intake = in_valid && in_ready && !in_rest;

  assign idle = queue_rest && !in_pkt && !f_valid && !r_open && !o_valid
      && (data_count == '0) && (desc_count == '0);

endmodule
