// Router to USB3 link. Tunneled packets wait in the counted output buffer,
// leave it through the head DW merge, and a writer moves them into the
// reassembly store, where a data packet is put together from its Start,
// Middles and End and becomes visible to the link reader only once complete.
// Anything out of sequence, or a data packet whose length at its End is not
// the one its DPH gives, rolls the store back to the last complete item. A
// Start or Middle that ends halfway through a beat leaves its upper half in a
// holding register, so the store always takes whole beats.
module hu_usb3_rsm
  import hu_pkg::*;
  import hu_own_pkg::*;
  import hu_build_pkg::*;
#(
    parameter int unsigned InBeats = ProtoTxBufBeats
) (
    input logic clk,
    input logic rst,
    input logic clear,
    input logic active,
    input logic keep,

    input  logic      in_valid,
    input  logic      in_sop,
    input  logic      in_eop,
    input  beat_t     in_data,
    // only PDF, Length and the head DW of the descriptor matter on the way out
    /* verilator lint_off UNUSEDSIGNAL */
    input  pkt_desc_t in_desc,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic      in_poison,
    output logic      room_ret,

    output logic        out_valid,
    input  logic        out_ready,
    output logic        out_sop,
    output logic        out_eop,
    output logic  [3:0] out_kind,
    output beat_t       out_data,
    output logic  [5:0] out_bytes,

    output logic drop_inactive,
    output logic drop_framing,
    output logic drop_poison,
    output logic idle,
    output logic clear_cuts
);

  localparam int unsigned StoreBeats = 128;
  localparam int unsigned PtrBits = $clog2(StoreBeats) + 1;
  localparam int unsigned MaxDataBytes = 1024 + 16 + 4;
  localparam int unsigned OutDepth = 4;
  localparam int unsigned HalfBits = BeatBits / 2;
  localparam int unsigned HalfBytes = BeatBytes / 2;
  localparam int unsigned SideBits = 64;

  typedef logic [PtrBits-1:0] ptr_t;

  typedef struct packed {
    beat_t      data;
    logic       sop;
    logic       eop;
    logic       poison;
    logic [3:0] pdf;
    len_t       len;
  } in_t;

  // Counted buffer entry, in either form
  typedef struct packed {
    beat_t      data;
    logic       sop;
    logic       eop;
    logic       poison;
    logic [3:0] pdf;
    len_t       len;
    logic       head_valid;
    dw_t        head;
  } entry_t;

  typedef struct packed {
    logic       sop;
    logic       eop;
    logic [3:0] kind;
    logic [5:0] bytes;
  } side_t;

  typedef struct packed {
    beat_t      data;
    logic       sop;
    logic       eop;
    logic [3:0] kind;
    logic [5:0] bytes;
  } out_t;

  // output buffer
  entry_t in_entry;
  entry_t fifo_head;
  logic fifo_valid;
  logic fifo_pop;
  logic room_ret_q;
  logic merge_ready;
  pkt_desc_t merge_in_desc;
  // the merge output carries only PDF and Length on from the descriptor
  /* verilator lint_off UNUSEDSIGNAL */
  pkt_desc_t merge_out_desc;
  logic merge_busy_unused;
  /* verilator lint_on UNUSEDSIGNAL */
  in_t head;
  logic head_valid;
  logic head_pop;
  // The crossbar sends only into counted room and the reader reserves
  // output space before it reads, so neither FIFO can overflow.
  /* verilator lint_off UNUSEDSIGNAL */
  logic in_ready;
  logic out_in_ready;
  logic [$clog2(InBeats+1)-1:0] in_count;
  /* verilator lint_on UNUSEDSIGNAL */

  // writer
  ptr_t wr_ptr;
  ptr_t commit_ptr;
  ptr_t rd_ptr;
  ptr_t used;
  logic in_data_pkt;
  logic half;
  logic [HalfBits-1:0] hold;
  logic seg_drop;
  logic seg_data;
  logic pkt_first;
  logic [10:0] pkt_bytes;
  logic [10:0] pkt_total;
  logic [10:0] want_bytes;
  logic [15:0] dph_length;
  logic length_bad;
  logic length_bad_q;
  logic n_length_bad;
  len_t seg_left;
  logic flush_pending;
  logic [5:0] flush_bytes;
  logic can_write;
  logic room_q;
  logic is_data_pdf;
  logic is_item_pdf;
  logic start_bad;
  logic wr_en;
  logic [PtrBits-2:0] wr_addr;
  beat_t wr_data;
  side_t wr_side;
  logic step;
  logic rollback;
  logic commit;
  logic [5:0] beat_bytes;
  logic drop_this;
  logic begin_data;
  logic seq_error;
  logic [3:0] pdf;
  logic [3:0] seg_pdf;
  ptr_t n_wr_ptr;
  ptr_t n_commit_ptr;
  logic n_in_data_pkt;
  logic n_half;
  logic n_pkt_first;
  logic [10:0] n_pkt_bytes;
  logic [10:0] n_want_bytes;
  logic n_flush_pending;
  logic [5:0] n_flush_bytes;
  logic n_seg_drop;
  logic n_seg_data;
  logic [3:0] n_seg_pdf;
  len_t n_seg_left;
  logic discard_partial;
  logic abort;
  logic seg_open;
  logic [6:0] pkt_segs;
  logic [6:0] n_pkt_segs;
  logic [6:0] segs_now;
  logic [6:0] framing_add;
  logic [6:0] framing_add_q;
  logic framing_segs;
  logic framing_segs_q;
  logic [6:0] segs_q;
  logic [6:0] framing_sum;
  logic [7:0] framing_owed;

  // reader
  logic re;
  // A copy of the read pointer drives the macro addresses alone
  logic [PtrBits-2:0] rd_addr;
  logic [BeatBits+SideBits-1:0] store_rdata;
  logic unused_side;
  logic f_valid;
  beat_t rdata;
  side_t rside;
  logic space;
  logic [$clog2(OutDepth+1)-1:0] out_count;
  out_t f_out;
  out_t out_head;
  logic o_mid;
  logic term_pending;
  logic out_valid_fifo;

  // ---------------------------------------------------------------------
  // Counted output buffer

  assign in_entry = '{
          data: in_data,
          sop: in_sop,
          eop: in_eop,
          poison: in_poison,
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
      .in_ready (in_ready),
      .in_data  (in_entry),
      .out_valid(fifo_valid),
      .out_ready(fifo_pop),
      .out_data (fifo_head),
      .count    (in_count)
  );

  // Head DW merge. Its output register is the writer's head register, which
  // keeps the FIFO read mux off the writer's decisions, and those reach the
  // side memory write in the same cycle.
  assign fifo_pop = fifo_valid && merge_ready;

  // Room goes back a cycle after the pop, from a register, one per beat the
  // crossbar sent. The crossbar restarts its count of this room a cycle
  // before our registered clear, so a pop in that cycle or the clear cycle
  // returns nothing.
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
      .in_valid  (fifo_valid),
      .in_ready  (merge_ready),
      .in_sop    (fifo_head.sop),
      .in_eop    (fifo_head.eop),
      .in_data   (fifo_head.data),
      .in_desc   (merge_in_desc),
      .in_poison (fifo_head.poison),
      .out_valid (head_valid),
      .out_ready (head_pop),
      .out_sop   (head.sop),
      .out_eop   (head.eop),
      .out_data  (head.data),
      .out_desc  (merge_out_desc),
      .out_poison(head.poison),
      .busy_next (merge_busy_unused)
  );

  assign head.pdf = merge_out_desc.pdf;
  assign head.len = merge_out_desc.len;

  // ---------------------------------------------------------------------
  // Writer

  assign used = wr_ptr - rd_ptr;
  // Room is judged from the previous cycle's fill, one entry short, to keep
  // the pointer subtraction off the writer's path. The fill grows by at most
  // one a cycle, so two entries are still free for a trailing half beat.
  always_ff @(posedge clk) begin
    if (rst || clear) room_q <= 1'b0;
    else room_q <= (used <= ptr_t'(StoreBeats - 3));
  end

  assign can_write = room_q && !clear;
  assign step = head_valid && !flush_pending && !abort && (drop_this || can_write) && !clear;
  assign head_pop = step;

  assign is_data_pdf = head.pdf inside {U3DataStart, U3DataMid, U3DataEnd};
  assign is_item_pdf = head.pdf inside {U3Lfps, U3OrdSet, U3LinkCmd, U3Header, U3NullDph, U3Pm};

  // Start and Middle must end on a half beat, because the store realigns by
  // half beats only.
  assign start_bad = (head.pdf != U3DataEnd) && (head.len[3:0] != '0);

  // Data Length of the DPH, bytes 6 (low) and 7 of a Start's first beat
  assign dph_length = {head.data[39:32], head.data[47:40]};

  // Decisions at the first beat of a packet. Discarding a partial data
  // packet counts each of its segments once.
  always_comb begin
    begin_data = 1'b0;
    seq_error = 1'b0;
    drop_this = 1'b0;
    discard_partial = 1'b0;
    if (head.sop) begin
      if (!active) begin
        drop_this = 1'b1;
      end else if (head.pdf == U3DataStart) begin
        discard_partial = in_data_pkt;
        seq_error = start_bad;
        drop_this = start_bad;
        begin_data = !start_bad;
      end else if (head.pdf inside {U3DataMid, U3DataEnd}) begin
        discard_partial = in_data_pkt && start_bad;
        seq_error = !in_data_pkt || start_bad;
        drop_this = !in_data_pkt || start_bad;
      end else if (is_item_pdf) begin
        discard_partial = in_data_pkt;
      end else begin
        seq_error = 1'b1;
        drop_this = 1'b1;
      end
    end else begin
      drop_this = seg_drop;
    end
  end

  // The stored beat is chosen from registers alone, so the writer's
  // decisions drive only the write enable and not the 256 data bits. In a
  // cycle that writes nothing the choice does not matter, and a Start always
  // takes its beat whole.
  logic wr_shift;

  assign wr_shift = half && (head.sop ? (head.pdf inside {U3DataMid, U3DataEnd}) : seg_data);
  assign wr_data = flush_pending ? {{HalfBits{1'b0}}, hold} :
      wr_shift ? {head.data[HalfBits-1:0], hold} : head.data;

  // A data packet cut by the path going inactive is discarded at once,
  // in a cycle of its own. So is one whose End brought another length than
  // its DPH gives, after its last write. The length check only holds back
  // the commit, to keep it off the write decisions, which are the adapter's
  // longest path.
  assign abort = in_data_pkt && (!keep || length_bad_q) && !flush_pending && !clear;

  // one step of the writer: next state of every register below
  always_comb begin
    logic data_beat;
    logic first_write;
    logic seg_bad;
    ptr_t base;
    len_t left;

    left = head.sop ? head.len : seg_left;
    beat_bytes = (left >= len_t'(BeatBytes)) ? 6'(BeatBytes) : 6'(left);
    pdf = head.sop ? head.pdf : seg_pdf;
    data_beat = head.sop ? is_data_pdf : seg_data;
    first_write = begin_data || pkt_first;
    pkt_total = (begin_data ? 11'd0 : pkt_bytes) + 11'(beat_bytes);
    length_bad = pkt_total != want_bytes;

    wr_en = 1'b0;
    wr_side = '0;
    rollback = 1'b0;
    seg_bad = 1'b0;
    commit = 1'b0;

    n_in_data_pkt = in_data_pkt;
    n_half = half;
    n_pkt_first = pkt_first;
    n_pkt_bytes = pkt_bytes;
    n_want_bytes = want_bytes;
    n_length_bad = length_bad_q;
    n_flush_pending = 1'b0;
    n_flush_bytes = flush_bytes;
    n_seg_drop = seg_drop;
    n_seg_data = seg_data;
    n_seg_pdf = seg_pdf;
    n_seg_left = seg_left;

    framing_add = '0;
    framing_segs = 1'b0;
    n_pkt_segs = pkt_segs;
    segs_now = pkt_segs;

    if (abort) begin
      rollback = 1'b1;
      n_in_data_pkt = 1'b0;
      n_half = 1'b0;
      n_seg_drop = seg_open;
      n_seg_data = 1'b0;
      n_length_bad = 1'b0;
      framing_add = pkt_segs;
    end else if (flush_pending) begin
      // last half beat of an End
      wr_en = 1'b1;
      wr_side = '{sop: 1'b0, eop: 1'b1, kind: U3DataStart, bytes: flush_bytes};
      commit = !length_bad_q;
      n_half = 1'b0;
      n_in_data_pkt = length_bad_q;
    end else if (step) begin
      if (head.sop) begin
        n_seg_drop = drop_this;
        n_seg_data = data_beat && !drop_this;
        n_seg_pdf  = head.pdf;
      end
      n_seg_left = left - len_t'(beat_bytes);

      segs_now   = (begin_data ? '0 : pkt_segs) + 7'(head.sop && data_beat && !drop_this);
      n_pkt_segs = segs_now;
      if (discard_partial) begin
        rollback = 1'b1;
        n_in_data_pkt = 1'b0;
        n_half = 1'b0;
        framing_add = pkt_segs;
      end
      if (head.sop && seq_error) framing_add = framing_add + 7'd1;
      if (begin_data) begin
        n_in_data_pkt = 1'b1;
        n_half = 1'b0;
        n_pkt_bytes = '0;
        // zero stands for a Data Length past 1024, which no length matches
        n_want_bytes = (dph_length <= 16'd1024) ? 11'(dph_length + 16'd20) : '0;
      end

      if (drop_this) begin
        // nothing stored
      end else if (!data_beat) begin
        wr_side = '{sop: head.sop, eop: head.eop, kind: head.pdf, bytes: beat_bytes};
        if (head.eop && head.poison) begin
          rollback = 1'b1;
        end else begin
          wr_en  = 1'b1;
          commit = head.eop;
        end
      end else if (head.eop && head.poison) begin
        rollback = 1'b1;
        seg_bad = 1'b1;
        n_in_data_pkt = 1'b0;
        n_half = 1'b0;
        framing_segs = 1'b1;
      end else if (pkt_total > 11'(MaxDataBytes)) begin
        // longer than the largest data packet
        rollback = 1'b1;
        seg_bad = 1'b1;
        n_in_data_pkt = 1'b0;
        n_half = 1'b0;
        n_seg_drop = !head.eop;
        framing_segs = 1'b1;
      end else if (!(begin_data ? 1'b0 : half)) begin
        if (head.eop && pdf != U3DataEnd && beat_bytes == 6'(HalfBytes)) begin
          n_half = 1'b1;
        end else begin
          wr_en = 1'b1;
          wr_side = '{
              sop: first_write,
              eop: head.eop && pdf == U3DataEnd,
              kind: U3DataStart,
              bytes: beat_bytes
          };
        end
      end else begin
        wr_en = 1'b1;
        wr_side = '{
            sop: first_write,
            eop: head.eop && pdf == U3DataEnd && beat_bytes <= 6'(HalfBytes),
            kind: U3DataStart,
            bytes: (beat_bytes <= 6'(HalfBytes)) ? 6'(HalfBytes) + beat_bytes : 6'(BeatBytes)
        };
        if (head.eop && beat_bytes <= 6'(HalfBytes)) n_half = 1'b0;
        if (head.eop && pdf == U3DataEnd && beat_bytes > 6'(HalfBytes)) begin
          n_flush_pending = 1'b1;
          n_flush_bytes   = beat_bytes - 6'(HalfBytes);
        end
      end

      // A Start that rolls back the partial before it still writes its own
      // first beat, so only a fault of this segment skips the bookkeeping.
      if (data_beat && !drop_this && !seg_bad) begin
        n_pkt_first = first_write && !wr_en;
        n_pkt_bytes = pkt_total;
        if (head.eop && pdf == U3DataEnd) n_length_bad = length_bad;
        if (wr_side.eop) begin
          commit = !length_bad;
          n_in_data_pkt = length_bad;
          n_half = 1'b0;
        end
      end
    end

    if (!n_in_data_pkt) n_pkt_segs = '0;

    base = rollback ? commit_ptr : wr_ptr;
    wr_addr = base[PtrBits-2:0];
    n_wr_ptr = base + ptr_t'(wr_en);
    n_commit_ptr = commit ? n_wr_ptr : commit_ptr;
  end

  always_ff @(posedge clk) begin
    if (rst || clear) begin
      wr_ptr <= '0;
      commit_ptr <= '0;
      in_data_pkt <= 1'b0;
      half <= 1'b0;
      seg_drop <= 1'b0;
      seg_data <= 1'b0;
      seg_pdf <= '0;
      seg_left <= '0;
      pkt_first <= 1'b0;
      pkt_bytes <= '0;
      want_bytes <= '0;
      length_bad_q <= 1'b0;
      flush_pending <= 1'b0;
      flush_bytes <= '0;
    end else begin
      wr_ptr <= n_wr_ptr;
      commit_ptr <= n_commit_ptr;
      in_data_pkt <= n_in_data_pkt;
      half <= n_half;
      seg_drop <= n_seg_drop;
      seg_data <= n_seg_data;
      seg_pdf <= n_seg_pdf;
      seg_left <= n_seg_left;
      pkt_first <= n_pkt_first;
      pkt_bytes <= n_pkt_bytes;
      want_bytes <= n_want_bytes;
      length_bad_q <= n_length_bad;
      flush_pending <= n_flush_pending;
      flush_bytes <= n_flush_bytes;
    end
  end

  // The holding register also loads from registers alone. With no half beat
  // waiting it may load in any cycle, and with one waiting only a data beat
  // of the packet replaces it.
  logic hold_load;

  assign hold_load = !half || (step && !drop_this && (head.sop ? is_data_pdf : seg_data));

  always_ff @(posedge clk) begin
    if (hold_load) hold <= wr_shift ? head.data[BeatBits-1-:HalfBits] : head.data[HalfBits-1:0];
  end

  // Both RAM writes are registered, because the writer's decisions take
  // most of the cycle before the write enable reaches every entry. The
  // reader sees a commit a cycle later, once its last write has landed.
  logic store_we_q;
  logic [PtrBits-2:0] store_waddr_q;
  beat_t store_wdata_q;
  side_t side_wdata_q;
  ptr_t read_limit_q;

  always_ff @(posedge clk) begin
    if (rst || clear) begin
      store_we_q   <= 1'b0;
      read_limit_q <= '0;
    end else begin
      store_we_q   <= wr_en;
      read_limit_q <= commit_ptr;
    end
  end

  always_ff @(posedge clk) begin
    store_waddr_q <= wr_addr;
    store_wdata_q <= wr_data;
    side_wdata_q  <= wr_side;
  end

  // The side bits take a macro column of their own next to the beat. As a
  // flop array of their own, the 128-way read mux missed the clock.
  hu_ram_1r1w #(
      .Depth(StoreBeats),
      .Width(BeatBits + SideBits)
  ) u_store (
      .clk  (clk),
      .we   (store_we_q),
      .waddr(store_waddr_q),
      .wdata({SideBits'(side_wdata_q), store_wdata_q}),
      .re   (re),
      .raddr(rd_addr),
      .rdata(store_rdata)
  );

  assign rdata = store_rdata[BeatBits-1:0];
  assign rside = side_t'(store_rdata[BeatBits+:$bits(side_t)]);
  assign unused_side = ^store_rdata[BeatBits+$bits(side_t)+:SideBits-$bits(side_t)];

  assign drop_inactive = step && head.sop && !active;
  assign drop_poison = step && !drop_this && head.eop && head.poison && !(head.sop ? is_data_pdf : seg_data);

  // Framing counts can come several at once, and leave one per cycle. The
  // segments of a faulty data packet are added a cycle later, because the
  // length check that finds the fault leaves no time for the sum.
  always_ff @(posedge clk) begin
    if (rst || clear) begin
      framing_add_q  <= '0;
      framing_segs_q <= 1'b0;
      framing_owed   <= '0;
    end else begin
      framing_add_q  <= framing_add;
      framing_segs_q <= framing_segs;
      framing_owed   <= framing_owed + 8'(framing_sum) - 8'(framing_owed != '0);
    end
  end

  always_ff @(posedge clk) begin
    segs_q <= segs_now;
  end

  assign framing_sum = framing_add_q + (framing_segs_q ? segs_q : '0);

  assign drop_framing = (framing_owed != '0);

  always_ff @(posedge clk) begin
    if (rst || clear) begin
      pkt_segs <= '0;
      seg_open <= 1'b0;
    end else begin
      pkt_segs <= n_pkt_segs;
      if (abort) seg_open <= 1'b0;
      else if (step) seg_open <= !head.eop;
    end
  end

  // ---------------------------------------------------------------------
  // Link reader

  assign space = (out_count + 3'(f_valid)) < 3'(OutDepth);
  assign re = (rd_ptr != read_limit_q) && space && !clear && !term_pending;

  always_ff @(posedge clk) begin
    if (rst || clear) begin
      rd_ptr  <= '0;
      rd_addr <= '0;
      f_valid <= 1'b0;
    end else begin
      if (re) rd_ptr <= rd_ptr + 1'b1;
      if (re) rd_addr <= rd_addr + 1'b1;
      f_valid <= re;
    end
  end

  always_comb begin
    f_out.data  = rdata;
    f_out.sop   = rside.sop;
    f_out.eop   = rside.eop;
    f_out.kind  = rside.kind;
    f_out.bytes = rside.bytes;
  end

  hu_fifo #(
      .Width($bits(out_t)),
      .Depth(OutDepth)
  ) u_out (
      .clk      (clk),
      .rst      (rst),
      .flush    (clear),
      .in_valid (f_valid && !clear),
      .in_ready (out_in_ready),
      .in_data  (f_out),
      .out_valid(out_valid_fifo),
      .out_ready(out_ready && !term_pending),
      .out_data (out_head),
      .count    (out_count)
  );

  // An item half sent when the store is cleared is ended with a zero beat,
  // which the link rejects by its CRC. A beat taken in the clear cycle
  // itself counts.
  assign clear_cuts = (out_valid && out_ready) ? !out_eop : (o_mid || term_pending);

  always_ff @(posedge clk) begin
    if (rst) begin
      o_mid <= 1'b0;
      term_pending <= 1'b0;
    end else if (clear) begin
      term_pending <= clear_cuts;
      o_mid <= 1'b0;
    end else if (out_valid && out_ready) begin
      if (term_pending) term_pending <= 1'b0;
      else o_mid <= !out_eop;
    end
  end

  // ---------------------------------------------------------------------
  // Nothing held or in progress

  assign idle = (in_count == '0) && !head_valid && (wr_ptr == rd_ptr) && !in_data_pkt && !half
      && !flush_pending && !seg_open && !store_we_q && !f_valid && (out_count == '0)
      && !term_pending && !o_mid;

  assign out_valid = term_pending || out_valid_fifo;
  // The queue's storage is not reset, so the framing bits are masked with
  // its valid to leave reset known
  assign out_sop = term_pending ? 1'b0 : out_valid_fifo && out_head.sop;
  assign out_eop = term_pending ? 1'b1 : out_valid_fifo && out_head.eop;
  assign out_kind = term_pending ? U3DataStart : out_head.kind;
  assign out_data = term_pending ? '0 : out_head.data;
  assign out_bytes = term_pending ? 6'(BeatBytes) : out_head.bytes;

endmodule
