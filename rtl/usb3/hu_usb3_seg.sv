// USB3 link to router. Every link item is stored whole and checked before
// any of it is sent, so a malformed item is dropped without a trace. A
// reader then cuts each stored item into tunneled packets: non-data items
// go as one packet, and a data packet as Start, Middles and End of 256
// bytes, except that one of 256 bytes or less is split after its DPH and
// its End is realigned by half a beat.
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
    output logic idle,

    output logic        out_valid,
    input  logic        out_ready,
    output logic        out_sop,
    output logic        out_eop,
    output beat_t       out_data,
    output logic  [3:0] out_pdf,
    output len_t        out_len
);

  localparam int unsigned StoreBeats = 128;
  localparam int unsigned PtrBits = $clog2(StoreBeats) + 1;
  localparam int unsigned AddrBits = $clog2(StoreBeats);
  localparam int unsigned OutDepth = 4;
  localparam int unsigned TailPtrBits = $clog2(OutDepth - 1);
  localparam int unsigned HalfBits = BeatBits / 2;
  localparam int unsigned SegBeats = MaxIntBeats;
  localparam int unsigned ItemBits = 11;
  localparam int unsigned MaxDataBytes = 1024 + 16 + 4;
  localparam int unsigned DphBytes = 16;

  typedef logic [PtrBits-1:0] ptr_t;
  typedef logic [ItemBits-1:0] item_len_t;

  typedef struct packed {
    logic [3:0] kind;
    item_len_t  len;
  } item_t;

  typedef struct packed {
    beat_t      data;
    logic       sop;
    logic       eop;
    logic [3:0] pdf;
    len_t       len;
  } out_t;

  typedef struct packed {
    logic       sop;
    logic       eop;
    logic [3:0] kind;
    beat_t      data;
    logic [5:0] bytes;
  } link_t;

  // input register
  link_t link_in;
  link_t link_head;
  logic link_valid;
  logic link_ready;
  logic link_sop;
  logic link_eop;
  logic [3:0] link_kind;
  beat_t link_data;
  logic [5:0] link_bytes;
  logic skid_ready;
  logic [1:0] skid_count;

  // writer
  ptr_t wr_ptr;
  ptr_t commit_ptr;
  ptr_t rd_ptr;
  ptr_t used;
  logic w_in_item;
  logic w_drop;
  logic [3:0] w_kind;
  item_len_t w_len;
  logic item_start;
  logic kind_ok;
  item_len_t beat_bytes;
  item_len_t len_now;
  logic start_nopath;
  logic start_bad;
  logic too_long;
  logic drop_now;
  logic accept;
  logic commit;
  logic rollback;

  // registered RAM writes
  logic store_we_q;
  logic [AddrBits-1:0] store_waddr_q;
  beat_t store_wdata_q;
  logic item_we_q;
  logic [AddrBits-1:0] item_waddr_q;
  item_t item_wdata_q;

  // committed item list
  logic [AddrBits-1:0] iw_ptr;
  logic [AddrBits-1:0] ir_ptr;
  logic [AddrBits:0] items;
  logic info_re;
  logic info_pending;
  item_t info_rdata;
  logic next_valid;
  item_t next_item;
  logic next_avail;
  item_t next_cur;
  logic next_take;

  // reader
  logic r_busy;
  logic [5:0] take_beats;
  logic [5:0] take_slots;
  logic take_split;
  item_t r_item;
  logic r_split;
  logic [5:0] r_slot;
  logic [5:0] r_slots;
  logic r_at_last;
  logic [5:0] r_beats;
  item_len_t r_left;
  logic [2:0] r_seg_beat;
  logic [5:0] r_seg;
  logic [5:0] r_last_seg;
  logic space;
  logic issue;
  logic issue_last;
  logic issue_read;
  logic [AddrBits-1:0] issue_addr;
  logic slot_sop;
  logic slot_eop;
  logic [3:0] slot_pdf;
  len_t slot_len;
  logic [5:0] slot_bytes;
  logic slot_end_part;

  // formatter
  logic f_valid;
  logic f_sop;
  logic f_eop;
  logic [3:0] f_pdf;
  len_t f_len;
  logic [5:0] f_bytes;
  logic f_end_part;
  logic f_read;
  beat_t rdata;
  logic [HalfBits-1:0] prev_hi;
  out_t f_out;

  // output queue
  out_t out_head;
  logic head_valid;
  logic head_free;
  logic out_pop;
  logic [OutDepth-2:0][$bits(out_t)-1:0] tail_mem;
  logic [TailPtrBits-1:0] tail_wr;
  logic [TailPtrBits-1:0] tail_rd;
  logic [TailPtrBits:0] tail_count;
  logic tail_empty;
  logic tail_push;
  logic tail_pop;
  logic [$clog2(OutDepth+1)-1:0] out_count;

  // ---------------------------------------------------------------------
  // Input register

  // Link beats land in a two-entry queue first, because the link's valid and
  // sideband arrive late and the item checks below would not fit behind them.
  assign link_in = '{sop: in_sop, eop: in_eop, kind: in_kind, data: in_data, bytes: in_bytes};

  hu_fifo #(
      .Width($bits(link_t)),
      .Depth(2)
  ) u_link (
      .clk      (clk),
      .rst      (rst),
      .flush    (clear),
      .in_valid (in_valid),
      .in_ready (skid_ready),
      .in_data  (link_in),
      .out_valid(link_valid),
      .out_ready(link_ready),
      .out_data (link_head),
      .count    (skid_count)
  );

  // The ready comes from the queue's count alone. A beat taken in a clear
  // cycle goes with the flush, like the beats already queued.
  assign in_ready = skid_ready;
  assign link_sop = link_head.sop;
  assign link_eop = link_head.eop;
  assign link_kind = link_head.kind;
  assign link_data = link_head.data;
  assign link_bytes = link_head.bytes;

  // ---------------------------------------------------------------------
  // Item writer

  assign item_start = link_sop && !w_in_item;
  assign kind_ok = link_kind inside {U3Lfps, U3OrdSet, U3LinkCmd, U3Header, U3DataStart, U3NullDph,
                                   U3Pm};
  assign beat_bytes = (link_bytes == '0) ? item_len_t'(BeatBytes) : item_len_t'(link_bytes);
  assign len_now = (item_start ? '0 : w_len) + beat_bytes;

  always_comb begin
    start_nopath = 1'b0;
    start_bad = 1'b0;
    if (item_start) begin
      if (!active) start_nopath = 1'b1;
      else if (!kind_ok) start_bad = 1'b1;
      else if (link_kind != U3DataStart) start_bad = !link_eop;
      else start_bad = link_eop && (beat_bytes <= item_len_t'(DphBytes));
    end
  end

  assign used = wr_ptr - rd_ptr;
  assign drop_now = w_drop || start_nopath || start_bad || (!w_in_item && !link_sop);
  assign link_ready = !clear && (drop_now || (used < ptr_t'(StoreBeats)));
  assign accept = link_valid && link_ready && !drop_now;

  // a data item past the largest data packet is dropped from that beat on
  assign too_long = accept && (item_start ? link_kind : w_kind) == U3DataStart
      && (len_now > item_len_t'(MaxDataBytes));
  assign rollback = too_long;
  assign commit = accept && link_eop && !too_long;

  always_ff @(posedge clk) begin
    if (rst || clear) begin
      wr_ptr <= '0;
      commit_ptr <= '0;
      w_in_item <= 1'b0;
      w_drop <= 1'b0;
      w_kind <= '0;
      w_len <= '0;
    end else begin
      if (link_valid && link_ready) begin
        if (drop_now) begin
          w_drop <= !link_eop;
          w_in_item <= 1'b0;
        end else if (too_long) begin
          w_drop <= !link_eop;
          w_in_item <= 1'b0;
        end else begin
          w_in_item <= !link_eop;
        end
      end
      if (accept && item_start) w_kind <= link_kind;
      if (accept) w_len <= len_now;

      if (rollback) wr_ptr <= commit_ptr;
      else if (accept) wr_ptr <= wr_ptr + 1'b1;
      if (commit) commit_ptr <= wr_ptr + 1'b1;
    end
  end

  // Both RAM writes are registered, because the input port arrives late in
  // the cycle and the write enable and data reach all 128 entries. An item
  // is counted only once its write has landed, and the reader starts at
  // least two cycles later, so nothing reads an entry before it is written.
  always_ff @(posedge clk) begin
    if (rst) begin
      store_we_q <= 1'b0;
      item_we_q  <= 1'b0;
    end else begin
      store_we_q <= accept;
      item_we_q  <= commit;
    end
  end

  always_ff @(posedge clk) begin
    store_waddr_q <= wr_ptr[AddrBits-1:0];
    store_wdata_q <= link_data;
    item_waddr_q  <= iw_ptr;
    item_wdata_q  <= {(item_start ? link_kind : w_kind), len_now};
  end

  hu_ram_1r1w #(
      .Depth(StoreBeats),
      .Width(BeatBits)
  ) u_store (
      .clk  (clk),
      .we   (store_we_q),
      .waddr(store_waddr_q),
      .wdata(store_wdata_q),
      .re   (issue_read),
      .raddr(issue_addr),
      .rdata(rdata)
  );

  assign drop_nopath  = link_valid && link_ready && start_nopath;
  assign drop_framing = (link_valid && link_ready && start_bad) || too_long;

  // ---------------------------------------------------------------------
  // Committed items, with the next one read ahead into a register

  hu_ram_1r1w #(
      .Depth(StoreBeats),
      .Width($bits(item_t))
  ) u_items (
      .clk  (clk),
      .we   (item_we_q),
      .waddr(item_waddr_q),
      .wdata(item_wdata_q),
      .re   (info_re),
      .raddr(ir_ptr),
      .rdata(info_rdata)
  );

  assign next_avail = next_valid || info_pending;
  assign next_cur = next_valid ? next_item : info_rdata;
  // A clear resets every register these steer, so they leave it out
  assign next_take = next_avail && (!r_busy || (issue && issue_last));
  assign info_re = (items != '0) && (!next_avail || next_take);

  always_ff @(posedge clk) begin
    if (rst || clear) begin
      iw_ptr <= '0;
      ir_ptr <= '0;
      items <= '0;
      info_pending <= 1'b0;
      next_valid <= 1'b0;
      next_item <= '0;
    end else begin
      if (commit) iw_ptr <= iw_ptr + 1'b1;
      if (info_re) ir_ptr <= ir_ptr + 1'b1;
      items <= items + (AddrBits + 1)'(item_we_q) - (AddrBits + 1)'(info_re);
      info_pending <= info_re;
      next_valid <= next_avail && !next_take;
      next_item <= next_cur;
    end
  end

  // ---------------------------------------------------------------------
  // Segment reader

  // Straight slots read one beat each, and a new packet starts every eight
  // beats. A split item sends its Start from beat 0 and then one End beat
  // per slot from the halves of beats k and k+1.
  assign space = (out_count + 3'(f_valid)) < 3'(OutDepth);
  assign issue = r_busy && space;
  assign issue_last = r_at_last;
  assign issue_read = issue && (r_slot < r_beats);
  assign issue_addr = rd_ptr[AddrBits-1:0] + AddrBits'(r_slot);

  always_comb begin
    item_len_t left;
    left = r_left;
    slot_bytes = (left >= item_len_t'(BeatBytes)) ? 6'(BeatBytes) : 6'(left);
    slot_end_part = r_split && (r_slot != '0);
    if (r_item.kind != U3DataStart) begin
      slot_sop = 1'b1;
      slot_eop = 1'b1;
      slot_pdf = r_item.kind;
      slot_len = len_t'(r_item.len);
    end else if (r_split) begin
      slot_sop = (r_slot <= 6'd1);
      slot_eop = (r_slot == '0) || issue_last;
      slot_pdf = (r_slot == '0) ? U3DataStart : U3DataEnd;
      slot_len = (r_slot == '0) ? len_t'(DphBytes) : len_t'(r_item.len - item_len_t'(DphBytes));
    end else begin
      slot_sop = (r_seg_beat == '0);
      slot_eop = (r_seg_beat == 3'(SegBeats - 1)) || issue_last;
      slot_pdf = (r_seg == '0) ? U3DataStart : (r_seg == r_last_seg) ? U3DataEnd : U3DataMid;
      slot_len = (r_seg == r_last_seg) ?
          len_t'(r_item.len - item_len_t'({r_seg, 8'd0})) : len_t'(MaxPayloadBytes);
    end
  end

  always_ff @(posedge clk) begin
    if (rst || clear) begin
      r_busy <= 1'b0;
      r_item <= '0;
      r_split <= 1'b0;
      r_slot <= '0;
      r_slots <= '0;
      r_at_last <= 1'b0;
      r_beats <= '0;
      r_left <= '0;
      r_seg_beat <= '0;
      r_seg <= '0;
      r_last_seg <= '0;
      rd_ptr <= '0;
    end else begin
      if (issue && issue_last) rd_ptr <= rd_ptr + ptr_t'(r_beats);

      if (next_take) begin
        r_busy <= 1'b1;
        r_item <= next_cur;
        r_split <= take_split;
        r_slot <= '0;
        r_beats <= take_beats;
        r_slots <= take_slots;
        r_at_last <= (take_slots == 6'd1);
        r_left <= take_split ? item_len_t'(DphBytes) : next_cur.len;
        r_seg_beat <= '0;
        r_seg <= '0;
        r_last_seg <= 6'((next_cur.len - 1'b1) >> 8);
      end else if (issue) begin
        r_slot <= r_slot + 1'b1;
        r_at_last <= (r_slot + 6'd2 == r_slots);
        r_seg_beat <= r_seg_beat + 1'b1;
        if (r_seg_beat == 3'(SegBeats - 1)) r_seg <= r_seg + 1'b1;
        if (r_split && r_slot == '0) r_left <= r_item.len - item_len_t'(DphBytes);
        else r_left <= (r_left > item_len_t'(BeatBytes)) ? r_left - item_len_t'(BeatBytes) : '0;
        if (issue_last) r_busy <= 1'b0;
      end
    end
  end

  assign take_beats = 6'((next_cur.len + item_len_t'(BeatBytes - 1)) >> 5);
  assign take_slots = take_split ?
      6'd1 + 6'((next_cur.len + item_len_t'(BeatBytes - DphBytes - 1)) >> 5) : take_beats;
  assign take_split = (next_cur.kind == U3DataStart) && (next_cur.len <= item_len_t'(MaxPayloadBytes));

  // ---------------------------------------------------------------------
  // Formatter

  always_ff @(posedge clk) begin
    if (rst || clear) begin
      f_valid <= 1'b0;
      f_sop <= 1'b0;
      f_eop <= 1'b0;
      f_pdf <= '0;
      f_len <= '0;
      f_bytes <= '0;
      f_end_part <= 1'b0;
      f_read <= 1'b0;
    end else begin
      f_valid <= issue;
      f_sop <= slot_sop;
      f_eop <= slot_eop;
      f_pdf <= slot_pdf;
      f_len <= slot_len;
      f_bytes <= slot_bytes;
      f_end_part <= slot_end_part;
      f_read <= issue_read;
    end
  end

  always_ff @(posedge clk) begin
    if (f_valid && f_read) prev_hi <= rdata[BeatBits-1-:HalfBits];
  end

  always_comb begin
    beat_t beat;

    if (f_end_part) beat = {(f_read ? rdata[HalfBits-1:0] : {HalfBits{1'b0}}), prev_hi};
    else beat = rdata;

    // zero the bytes past the packet
    for (int dw = 0; dw < BeatDws; dw++) begin
      for (int j = 0; j < 4; j++) begin
        if (4 * dw + j >= int'(f_bytes)) beat[32*dw+31-8*j-:8] = '0;
      end
    end

    f_out.data = beat;
    f_out.sop  = f_sop;
    f_out.eop  = f_eop;
    f_out.pdf  = f_pdf;
    f_out.len  = f_len;
  end

  // The queue's head is a register of its own, so the beat and descriptor
  // leave the adapter straight from flops and no read mux sits in front of
  // the buffer's input. A beat goes to the head whenever the head frees and
  // nothing waits behind it, which keeps one beat per cycle.
  assign out_pop = head_valid && out_ready;
  assign head_free = !head_valid || out_ready;
  assign tail_empty = (tail_count == '0);
  assign tail_pop = head_free && !tail_empty;
  assign tail_push = f_valid && !(head_free && tail_empty);

  always_ff @(posedge clk) begin
    if (rst || clear) begin
      head_valid <= 1'b0;
      tail_wr <= '0;
      tail_rd <= '0;
      tail_count <= '0;
      out_count <= '0;
    end else begin
      if (head_free) head_valid <= !tail_empty || f_valid;
      if (tail_push) tail_wr <= (tail_wr == TailPtrBits'(OutDepth - 2)) ? '0 : tail_wr + 1'b1;
      if (tail_pop) tail_rd <= (tail_rd == TailPtrBits'(OutDepth - 2)) ? '0 : tail_rd + 1'b1;
      tail_count <= tail_count + (TailPtrBits + 1)'(tail_push) - (TailPtrBits + 1)'(tail_pop);
      out_count  <= out_count + $bits(out_count)'(f_valid) - $bits(out_count)'(out_pop);
    end
  end

  always_ff @(posedge clk) begin
    if (head_free) out_head <= tail_empty ? f_out : out_t'(tail_mem[tail_rd]);
    if (tail_push) tail_mem[tail_wr] <= f_out;
  end

  // ---------------------------------------------------------------------
  // Nothing held or in progress

  assign idle = (skid_count == '0) && (wr_ptr == rd_ptr) && !w_in_item && !w_drop && !store_we_q
      && !item_we_q && (items == '0) && !info_pending && !next_valid && !r_busy && !f_valid
      && (out_count == '0);

  assign out_valid = head_valid;
  assign out_sop = out_head.sop;
  assign out_eop = out_head.eop;
  assign out_data = out_head.data;
  assign out_pdf = out_head.pdf;
  assign out_len = out_head.len;

endmodule
