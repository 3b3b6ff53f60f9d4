// USB3 link to router. Link items are collected a segment at a time (up to
// eight beats) in one of two banks, and the other bank is sent meanwhile as
// one tunneled packet. A data packet goes as Start, Middles and End of 256
// bytes each, except that one of 256 bytes or less is split after its DPH,
// and its End is then realigned by half a beat.
module hu_usb3_seg
  import hu_pkg::*;
  import hu_own_pkg::*;
(
    input logic clk,
    input logic rst,
    input logic clear,
    input logic active,

    input  logic        in_valid,
    output logic        in_ready,
    input  logic        in_sop,
    input  logic        in_eop,
    input  logic  [3:0] in_kind,
    input  beat_t       in_data,
    input  logic  [5:0] in_bytes,

    output logic drop_nopath,
    output logic drop_framing,

    output logic        out_valid,
    input  logic        out_ready,
    output logic        out_sop,
    output logic        out_eop,
    output beat_t       out_data,
    output logic  [3:0] out_pdf,
    output len_t        out_len,
    output logic        out_poison
);

  localparam int unsigned SegBeats = MaxIntBeats;
  localparam int unsigned NumBanks = 2;
  localparam int unsigned IdxBits = $clog2(SegBeats);
  localparam int unsigned AddrBits = $clog2(SegBeats * NumBanks);
  localparam int unsigned OutDepth = 4;
  localparam int unsigned HalfBits = BeatBits / 2;
  localparam len_t DphBytes = len_t'(16);
  localparam int unsigned MaxDataBytes = 1024 + 16 + 4;

  typedef struct packed {
    logic [3:0] pdf;
    logic       poison;
    logic       split;
    logic [3:0] beats;
    len_t       len;
  } seg_t;

  typedef struct packed {
    beat_t      data;
    logic       sop;
    logic       eop;
    logic [3:0] pdf;
    len_t       len;
    logic       poison;
  } out_t;

  typedef enum logic [1:0] {
    PartWhole,
    PartSplitStart,
    PartSplitEnd
  } part_e;

  // writer
  logic w_bank;
  logic [IdxBits-1:0] w_idx;
  logic w_first_seg;
  logic [3:0] w_kind;
  logic accept;
  logic item_start;
  logic kind_ok;
  len_t beat_bytes;
  logic start_nopath;
  logic start_bad;
  logic drop_now;
  logic overflow;
  logic w_drop;
  logic [5:0] w_beats;
  logic [3:0] w_kind_cur;
  logic f_poison;
  logic close;
  logic bank_busy[NumBanks];
  seg_t close_seg;
  seg_t seg_head;
  logic seg_valid;
  logic seg_ready;

  // reader
  logic r_bank;
  logic r_busy;
  seg_t r_seg;
  part_e r_part;
  logic [3:0] r_slot;
  logic [3:0] r_slots;
  len_t r_left;
  logic issue;
  logic issue_last;
  logic issue_read;
  logic f_valid;
  logic f_first;
  logic f_last;
  part_e f_part;
  logic f_read;
  len_t f_left;
  logic [3:0] f_pdf;
  len_t f_len;
  logic [HalfBits-1:0] prev_hi;
  beat_t rdata;
  out_t f_out;
  logic space;
  logic [$clog2(OutDepth+1)-1:0] out_count;

  // A bank is queued only once it is free and the reader reserves output
  // space before it reads, so neither FIFO can overflow.
  /* verilator lint_off UNUSEDSIGNAL */
  logic seg_in_ready;
  logic out_in_ready;
  logic [$clog2(NumBanks+1)-1:0] seg_count;
  /* verilator lint_on UNUSEDSIGNAL */
  out_t out_head;

  // ---------------------------------------------------------------------
  // Segment writer

  // item checks at the first beat
  assign item_start = in_sop && (w_idx == '0) && !w_drop;
  assign kind_ok = in_kind inside {U3Lfps, U3OrdSet, U3LinkCmd, U3Header, U3DataStart, U3NullDph,
                                   U3Pm};
  assign beat_bytes = (in_bytes == '0) ? len_t'(BeatBytes) : len_t'(in_bytes);

  always_comb begin
    start_nopath = 1'b0;
    start_bad = 1'b0;
    if (item_start) begin
      if (!active) start_nopath = 1'b1;
      else if (!kind_ok) start_bad = 1'b1;
      else if (in_kind != U3DataStart) start_bad = !in_eop;
      else start_bad = in_eop && (beat_bytes <= DphBytes);
    end
  end

  assign drop_now = w_drop || start_nopath || start_bad;
  assign in_ready = !rst && !clear && (drop_now || !bank_busy[w_bank]);
  assign accept = in_valid && in_ready && !drop_now;
  assign w_kind_cur = item_start ? in_kind : w_kind;

  // A data item that runs past the largest data packet ends its segment
  // poisoned here, which makes the far end drop what was already sent.
  assign overflow = accept && (w_kind_cur == U3DataStart)
      && ((11'(item_start ? 6'd0 : w_beats) * 11'(BeatBytes) + 11'(beat_bytes)) > 11'(MaxDataBytes));
  assign close = accept && (in_eop || (w_idx == IdxBits'(SegBeats - 1)) || overflow);

  always_comb begin
    logic first_seg;
    len_t bytes_in;

    first_seg = item_start ? 1'b1 : w_first_seg;
    bytes_in = len_t'(w_idx) * len_t'(BeatBytes) + beat_bytes;

    close_seg.beats = 4'(w_idx) + 4'd1;
    close_seg.split = 1'b0;
    close_seg.poison = overflow;
    close_seg.len = (in_eop || overflow) ? bytes_in : len_t'(MaxPayloadBytes);
    if (w_kind_cur != U3DataStart) begin
      close_seg.pdf = w_kind_cur;
    end else if (first_seg) begin
      close_seg.pdf   = U3DataStart;
      close_seg.split = in_eop;
    end else begin
      close_seg.pdf = (in_eop || overflow) ? U3DataEnd : U3DataMid;
    end
  end

  always_ff @(posedge clk) begin
    if (rst || clear) begin
      w_bank <= 1'b0;
      w_idx <= '0;
      w_first_seg <= 1'b0;
      w_kind <= '0;
      w_drop <= 1'b0;
      w_beats <= '0;
      bank_busy[0] <= 1'b0;
      bank_busy[1] <= 1'b0;
    end else begin
      if (in_valid && in_ready && (drop_now || overflow)) w_drop <= !in_eop;
      if (accept) begin
        if (item_start) begin
          w_kind <= in_kind;
          w_first_seg <= 1'b1;
        end
        w_beats <= item_start ? 6'd1 : w_beats + 6'd1;
        if (close) begin
          w_idx <= '0;
          w_bank <= !w_bank;
          w_first_seg <= 1'b0;
        end else begin
          w_idx <= w_idx + 1'b1;
        end
      end
      for (int b = 0; b < NumBanks; b++) begin
        if (close && (w_bank == b[0])) bank_busy[b] <= 1'b1;
        else if (issue && issue_last && (r_bank == b[0])) bank_busy[b] <= 1'b0;
      end
    end
  end

  assign drop_nopath  = in_valid && in_ready && start_nopath;
  assign drop_framing = (in_valid && in_ready && start_bad) || overflow;

  hu_ram_1r1w #(
      .Depth(SegBeats * NumBanks),
      .Width(BeatBits)
  ) u_store (
      .clk  (clk),
      .we   (accept),
      .waddr({w_bank, w_idx}),
      .wdata(in_data),
      .re   (issue_read),
      .raddr(AddrBits'({r_bank, r_slot[IdxBits-1:0]})),
      .rdata(rdata)
  );

  hu_fifo #(
      .Width($bits(seg_t)),
      .Depth(NumBanks)
  ) u_segs (
      .clk      (clk),
      .rst      (rst),
      .flush    (clear),
      .in_valid (close),
      .in_ready (seg_in_ready),
      .in_data  (close_seg),
      .out_valid(seg_valid),
      .out_ready(seg_ready),
      .out_data (seg_head),
      .count    (seg_count)
  );

  // ---------------------------------------------------------------------
  // Segment reader

  assign space = (out_count + 3'(f_valid)) < 3'(OutDepth);
  assign seg_ready = !r_busy && seg_valid && !clear;
  assign issue = r_busy && space && !clear;
  assign issue_last = (r_slot == r_slots - 1'b1);

  // slots: whole segments read one beat each; a split segment sends its
  // Start from beat 0 and then one End beat per slot from beats k and k+1
  assign issue_read = issue && (r_slot < r_seg.beats);

  always_ff @(posedge clk) begin
    if (rst || clear) begin
      r_busy  <= 1'b0;
      r_bank  <= 1'b0;
      r_seg   <= '0;
      r_slot  <= '0;
      r_slots <= '0;
      r_left  <= '0;
    end else if (seg_ready) begin
      r_busy <= 1'b1;
      r_seg  <= seg_head;
      r_slot <= '0;
      if (seg_head.split) begin
        r_slots <= 4'd1 + 4'(len_beats(seg_head.len - DphBytes));
        r_left  <= DphBytes;
      end else begin
        r_slots <= seg_head.beats;
        r_left  <= seg_head.len;
      end
    end else if (issue) begin
      r_slot <= r_slot + 1'b1;
      if (r_seg.split && r_slot == '0) r_left <= r_seg.len - DphBytes;
      else r_left <= (r_left > len_t'(BeatBytes)) ? r_left - len_t'(BeatBytes) : '0;
      if (issue_last) begin
        r_busy <= 1'b0;
        r_bank <= !r_bank;
      end
    end
  end

  always_comb begin
    r_part = PartWhole;
    if (r_seg.split) r_part = (r_slot == '0) ? PartSplitStart : PartSplitEnd;
  end

  always_ff @(posedge clk) begin
    if (rst || clear) begin
      f_valid <= 1'b0;
      f_first <= 1'b0;
      f_last <= 1'b0;
      f_part <= PartWhole;
      f_read <= 1'b0;
      f_left <= '0;
      f_pdf <= '0;
      f_len <= '0;
      f_poison <= 1'b0;
    end else begin
      f_poison <= r_seg.poison && issue_last;
      f_valid  <= issue;
      f_first  <= (r_slot == '0) || (r_part == PartSplitEnd && r_slot == 4'd1);
      f_last   <= issue_last || (r_part == PartSplitStart);
      f_part   <= r_part;
      f_read   <= issue_read;
      f_left   <= r_left;
      unique case (r_part)
        PartSplitStart: begin
          f_pdf <= U3DataStart;
          f_len <= DphBytes;
        end
        PartSplitEnd: begin
          f_pdf <= U3DataEnd;
          f_len <= r_seg.len - DphBytes;
        end
        default: begin
          f_pdf <= r_seg.pdf;
          f_len <= r_seg.len;
        end
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (f_valid && f_read) prev_hi <= rdata[BeatBits-1-:HalfBits];
  end

  always_comb begin
    beat_t beat;

    if (f_part == PartSplitEnd) beat = {(f_read ? rdata[HalfBits-1:0] : {HalfBits{1'b0}}), prev_hi};
    else beat = rdata;

    // zero the bytes past the packet
    for (int dw = 0; dw < BeatDws; dw++) begin
      for (int j = 0; j < 4; j++) begin
        if (len_t'(4 * dw + j) >= f_left) beat[32*dw+31-8*j-:8] = '0;
      end
    end

    f_out.data = beat;
    f_out.sop = f_first;
    f_out.eop = f_last;
    f_out.pdf = f_pdf;
    f_out.len = f_len;
    f_out.poison = f_poison;
  end

  hu_fifo #(
      .Width($bits(out_t)),
      .Depth(OutDepth)
  ) u_out (
      .clk      (clk),
      .rst      (rst),
      .flush    (clear),
      .in_valid (f_valid),
      .in_ready (out_in_ready),
      .in_data  (f_out),
      .out_valid(out_valid),
      .out_ready(out_ready),
      .out_data (out_head),
      .count    (out_count)
  );

  assign out_sop = out_head.sop;
  assign out_eop = out_head.eop;
  assign out_data = out_head.data;
  assign out_pdf = out_head.pdf;
  assign out_len = out_head.len;
  assign out_poison = out_head.poison && out_head.eop;

endmodule
