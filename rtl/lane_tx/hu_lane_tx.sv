// Lane egress. Internal beats from the crossbar land in an output buffer, and
// a sequencer reads them back one per cycle into a two-stage formatter that
// rewrites the header with the output HopID and a fresh HEC, shifts the
// payload one DW behind it and pads the last DW. A link drop or Recovery
// discards what the link can no longer take, and credits live in
// hu_lane_tx_credit.
module hu_lane_tx
  import hu_pkg::*;
  import hu_own_pkg::*;
  import hu_build_pkg::*;
#(
    parameter build_e Build = BuildHost,
    parameter int unsigned Adp = 1
) (
    input logic clk,
    input logic rst,
    input logic clear,
    hu_egr_if.egress egr,
    hu_lane_tx_if.src lane,
    hu_crec_if.dst crec,
    hu_link_if.user link,
    hu_cnt_if.src cnt,
    output logic empty,
    output logic credits_clear
);

  localparam int unsigned BufBeats = tx_buf_beats(Build, Adp);
  localparam int unsigned PtrBits = $clog2(BufBeats);
  localparam int unsigned CountBits = $clog2(BufBeats + 1);
  localparam int unsigned HalfBits = BeatBits / 2;
  localparam int unsigned OutDepth = 4;
  localparam int unsigned EpochBits = 2;
  localparam int unsigned LaneBytesBits = 10;

  typedef logic [EpochBits-1:0] epoch_t;
  typedef logic [LaneBytesBits-1:0] lane_bytes_t;

  typedef struct packed {
    logic [3:0] pdf;
    logic       suppid;
    len_t       len;
    hopid_t     hopid;
    logic       poison;
    logic       doomed;
    epoch_t     epoch;
  } pkt_info_t;

  typedef enum logic [1:0] {
    SlotFirst,
    SlotMiddle,
    SlotTail
  } slot_e;

  typedef struct packed {
    slot_e      kind;
    logic       bypass;
    logic       sop;
    logic       eop;
    logic       poison;
    logic [5:0] bytes;
    hdr_t       hdr;
    hopid_t     hopid;
    epoch_t     epoch;
  } slot_t;

  typedef struct packed {
    beat_t  data;
    logic   sop;
    logic   eop;
    dwcnt_t dws;
    logic   poison;
    logic   filler;
    hopid_t hopid;
    epoch_t epoch;
  } lane_beat_t;

  // write side
  logic [PtrBits-1:0] wr_ptr;
  logic [PtrBits-1:0] rd_ptr;
  logic [CountBits-1:0] count;
  logic slot_sop[BufBeats];
  logic slot_eop[BufBeats];
  logic slot_poison[BufBeats];
  logic wr_en;
  logic room_back;
  beat_t egr_data_q;
  epoch_t epoch;

  pkt_info_t info_in;
  pkt_info_t info_head;
  logic info_push;
  logic info_pop;
  // The packet FIFO and the output queue cannot overflow, because the
  // crossbar sends only into counted room and the sequencer reserves
  // output space before it reads, so their ready and fill outputs are unused.
  /* verilator lint_off UNUSEDSIGNAL */
  logic info_ready;
  logic info_valid;
  logic [$clog2(BufBeats+1)-1:0] info_count;
  logic out_fifo_in_ready;
  /* verilator lint_on UNUSEDSIGNAL */

  // sequencer
  logic avail;
  logic bypass;
  logic head_sop;
  logic head_eop;
  logic head_poison;
  pkt_info_t head_info;
  logic space;
  logic head_drop;
  logic start_ok;
  logic take;
  logic take_tail;
  logic pop;
  logic seq_in_pkt;
  logic seq_drop;
  logic seq_tail;
  pkt_info_t seq_info;
  beatcnt_t seq_beats;
  lane_bytes_t seq_left;
  logic seq_poison;
  // poison and doomed of the packet are taken from the head beat instead
  /* verilator lint_off UNUSEDSIGNAL */
  pkt_info_t cur_info;
  /* verilator lint_on UNUSEDSIGNAL */
  beatcnt_t cur_beats;
  lane_bytes_t cur_left;
  logic cur_poison;
  logic cur_short;
  logic cur_need_tail;
  logic [2:0] last_dw;
  logic drop_eop;

  // formatter and output
  logic f_valid;
  slot_t f_slot;
  logic slot_new;
  logic direct;
  logic fmt_valid;
  slot_t fmt_slot;
  beat_t fmt_raw;
  slot_t s_slot;
  beat_t ram_rdata;
  beat_t f_raw;
  beat_t f_beat;
  logic [31:0] carry;
  lane_beat_t f_out;
  logic out_fifo_in_valid;
  logic out_fifo_valid;
  logic out_fifo_pop;
  lane_beat_t out_fifo_data;
  logic [$clog2(OutDepth+1)-1:0] out_fifo_count;
  logic o_valid;
  lane_beat_t o_beat;
  logic o_load;
  logic o_drop;
  logic o_fc;
  logic present;
  logic accept;
  logic shown;
  logic complete;
  logic fill;
  lane_beat_t fill_beat;
  logic tx_in_pkt;
  logic cut;
  logic cut_now;
  hopid_t pkt_hopid;
  logic pkt_fc;

  // credits
  logic delivered_q;
  logic delivered_poison_q;
  hopid_t delivered_hopid_q;
  logic handover_valid;
  hopid_t handover_hopid;
  logic self_refund_valid;
  logic synced;
  logic [NumHopIds-1:0] ded_credit;
  logic [NumHopIds-1:0] ded_credit_last;
  logic control_ok;
  logic link_hold;
  logic link_down;

  // counters
  logic [2:0] discard_owed;
  logic poisoned_q;
  logic discard_event_seq;
  logic discard_event_out;

  // status
  logic quiet;

  // ---------------------------------------------------------------------
  // Output buffer write

  assign wr_en = egr.valid && !clear;

  always_ff @(posedge clk) begin
    if (wr_en) begin
      slot_sop[wr_ptr] <= egr.sop;
      slot_eop[wr_ptr] <= egr.eop;
      slot_poison[wr_ptr] <= egr.poison;
    end
    if (egr.valid) egr_data_q <= egr.data;
  end

  for (genvar half = 0; half < 2; half++) begin : g_store
    hu_ram_1r1w #(
        .Depth(BufBeats),
        .Width(HalfBits)
    ) u_store (
        .clk  (clk),
        .we   (wr_en),
        .waddr(wr_ptr),
        .wdata(egr.data[half*HalfBits+:HalfBits]),
        .re   (take && !bypass),
        .raddr(rd_ptr),
        .rdata(ram_rdata[half*HalfBits+:HalfBits])
    );
  end

  // A packet that starts while the link is down was decided before the
  // drop, so it is marked for discard along with everything older.
  assign info_in = '{
          pdf: egr.desc.pdf,
          suppid: egr.desc.suppid,
          len: egr.desc.len,
          hopid: egr.desc.out_hopid,
          poison: egr.poison,
          doomed: !link.up,
          epoch: epoch
      };

  assign info_push = wr_en && egr.sop && !(take && bypass);
  assign info_pop = take && !bypass && head_sop && !seq_in_pkt;

  hu_fifo #(
      .Width($bits(pkt_info_t)),
      .Depth(BufBeats)
  ) u_info (
      .clk      (clk),
      .rst      (rst),
      .flush    (clear),
      .in_valid (info_push),
      .in_ready (info_ready),
      .in_data  (info_in),
      .out_valid(info_valid),
      .out_ready(info_pop),
      .out_data (info_head),
      .count    (info_count)
  );

  always_ff @(posedge clk) begin
    if (rst) begin
      epoch <= '0;
    end else if (link.went_down) begin
      epoch <= epoch + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (rst || clear) begin
      wr_ptr <= '0;
      rd_ptr <= '0;
      count  <= '0;
    end else begin
      if (wr_en) wr_ptr <= wr_ptr + 1'b1;
      if (pop) rd_ptr <= rd_ptr + 1'b1;
      count <= count + CountBits'(wr_en) - CountBits'(pop);
    end
  end

  // Room goes back a cycle after the beat leaves the buffer, so the
  // crossbar reads it from a flop.
  always_ff @(posedge clk) begin
    if (rst) room_back <= 1'b0;
    else room_back <= pop && !clear;
  end

  assign egr.room_ret = room_back;

  // ---------------------------------------------------------------------
  // Sequencer

  // An empty buffer hands the arriving beat straight to the formatter, which
  // takes its data from the input register instead of the store.
  assign bypass = (count == '0);
  assign avail = !bypass || wr_en;
  assign head_sop = bypass ? egr.sop : slot_sop[rd_ptr];
  assign head_eop = bypass ? egr.eop : slot_eop[rd_ptr];
  assign head_poison = bypass ? egr.poison : slot_poison[rd_ptr];
  assign head_info = bypass ? info_in : info_head;

  assign space = (CountBits'(out_fifo_count) + CountBits'(f_valid)) < CountBits'(OutDepth);
  assign head_drop = head_info.doomed || (head_info.epoch != epoch) || !link.up || !head_sop;
  assign start_ok = !link.recovery && ((head_info.hopid == '0) || synced);

  always_comb begin
    take = 1'b0;
    take_tail = 1'b0;
    if (seq_tail) begin
      take_tail = space && !clear;
    end else if (seq_in_pkt) begin
      take = avail && (seq_drop || space) && !clear;
    end else if (avail && !clear) begin
      take = head_drop || (start_ok && space);
    end
  end

  assign pop = take;

  // packet bookkeeping of the beat taken now
  always_comb begin
    if (seq_in_pkt) begin
      cur_info   = seq_info;
      cur_beats  = seq_beats + 1'b1;
      cur_left   = seq_left;
      cur_poison = seq_poison || head_poison;
    end else begin
      cur_info   = head_info;
      cur_beats  = beatcnt_t'(1);
      cur_left   = lane_bytes_t'(head_info.len) + lane_bytes_t'(4);
      cur_poison = head_info.poison || head_poison;
    end
    last_dw = 3'((cur_info.len + len_t'(3)) >> 2);
    cur_short = (cur_beats != len_beats(cur_info.len));

    // the last DW fills its beat, so one more lane beat carries it
    cur_need_tail = !cur_short && (last_dw == '0);
  end

  always_comb begin
    s_slot = '0;
    s_slot.kind = seq_in_pkt ? SlotMiddle : SlotFirst;
    s_slot.bypass = bypass;
    s_slot.sop = !seq_in_pkt;
    s_slot.eop = head_eop && !cur_need_tail;
    s_slot.poison = cur_poison || (head_eop && cur_short);
    s_slot.bytes = (cur_left > lane_bytes_t'(BeatBytes)) ? 6'(BeatBytes) : 6'(cur_left);
    s_slot.hdr = '{
        pdf: cur_info.pdf,
        suppid: cur_info.suppid,
        rsvd: '0,
        hopid: cur_info.hopid,
        length: cur_info.len[7:0],
        hec: '0
    };
    s_slot.hopid = cur_info.hopid;
    s_slot.epoch = cur_info.epoch;
    if (seq_tail) begin
      s_slot = '0;
      s_slot.kind = SlotTail;
      s_slot.eop = 1'b1;
      s_slot.poison = seq_poison;
      s_slot.bytes = (seq_left > lane_bytes_t'(BeatBytes)) ? 6'(BeatBytes) : 6'(seq_left);
      s_slot.hopid = seq_info.hopid;
      s_slot.epoch = seq_info.epoch;
    end
  end

  assign drop_eop = take && head_eop && (seq_in_pkt ? seq_drop : head_drop);
  assign discard_event_seq = drop_eop;

  always_ff @(posedge clk) begin
    if (rst || clear) begin
      seq_in_pkt <= 1'b0;
      seq_drop   <= 1'b0;
      seq_tail   <= 1'b0;
      seq_info   <= '0;
      seq_beats  <= '0;
      seq_left   <= '0;
      seq_poison <= 1'b0;
    end else if (take_tail) begin
      seq_tail <= 1'b0;
    end else if (take) begin
      if (!seq_in_pkt) begin
        seq_info <= head_info;
        seq_drop <= head_drop;
      end
      seq_in_pkt <= !head_eop;
      seq_tail <= head_eop && cur_need_tail && !(seq_in_pkt ? seq_drop : head_drop);
      seq_beats <= cur_beats;
      seq_left <= (cur_left > lane_bytes_t'(BeatBytes)) ? cur_left - lane_bytes_t'(BeatBytes) : '0;
      seq_poison <= s_slot.poison;
    end
  end

  // ---------------------------------------------------------------------
  // Formatter

  always_ff @(posedge clk) begin
    if (rst || clear) begin
      f_valid <= 1'b0;
      f_slot  <= '0;
    end else begin
      f_valid <= slot_new && !direct;
      f_slot  <= s_slot;
    end
  end

  assign f_raw = f_slot.bypass ? egr_data_q : ram_rdata;

  // A slot that needs no store read (an arriving beat on an empty buffer,
  // or a tail) is formatted in its own cycle when the formatter is free,
  // which saves a cycle of idle latency.
  assign slot_new = take_tail || (take && !(seq_in_pkt ? seq_drop : head_drop));
  assign direct = slot_new && !f_valid && (take_tail || bypass);
  assign fmt_valid = f_valid || direct;
  assign fmt_slot = f_valid ? f_slot : s_slot;
  assign fmt_raw = f_valid ? f_raw : egr.data;

  always_comb begin
    hdr_t header;

    header = fmt_slot.hdr;
    header.hec = hec_calc(header[31:8]);

    unique case (fmt_slot.kind)
      SlotFirst: f_beat = {fmt_raw[BeatBits-33:0], header};
      SlotMiddle: f_beat = {fmt_raw[BeatBits-33:0], carry};
      default: f_beat = {{(BeatBits - 32) {1'b0}}, carry};
    endcase

    // zero the bytes past the payload, padding included
    for (int dw = 0; dw < BeatDws; dw++) begin
      for (int j = 0; j < 4; j++) begin
        if (4 * dw + j >= int'(fmt_slot.bytes)) f_beat[32*dw+31-8*j-:8] = '0;
      end
    end

    f_out.data = f_beat;
    f_out.sop = fmt_slot.sop;
    f_out.eop = fmt_slot.eop;
    f_out.dws = (fmt_slot.bytes == '0) ? dwcnt_t'(BeatDws) : dwcnt_t'((fmt_slot.bytes + 6'd3) >> 2);
    f_out.poison = fmt_slot.poison;
    f_out.filler = 1'b0;
    f_out.hopid = fmt_slot.hopid;
    f_out.epoch = fmt_slot.epoch;
  end

  always_ff @(posedge clk) begin
    if (fmt_valid && (fmt_slot.kind != SlotTail)) carry <= fmt_raw[BeatBits-1-:32];
  end

  // ---------------------------------------------------------------------
  // Output register with a small queue behind it

  assign out_fifo_in_valid = fmt_valid && !(o_load && !out_fifo_valid && !fill);

  hu_fifo #(
      .Width($bits(lane_beat_t)),
      .Depth(OutDepth)
  ) u_out (
      .clk      (clk),
      .rst      (rst),
      .flush    (clear),
      .in_valid (out_fifo_in_valid),
      .in_ready (out_fifo_in_ready),
      .in_data  (f_out),
      .out_valid(out_fifo_valid),
      .out_ready(out_fifo_pop),
      .out_data (out_fifo_data),
      .count    (out_fifo_count)
  );

  // A beat is dropped here when its link epoch has passed, or when it is the
  // rest of a packet cut by Recovery. A flow-controlled packet does not start
  // before the credits are resynchronized, because the partner's SYNC counts
  // only what it has already received.
  assign o_fc = (o_beat.hopid != '0) && !o_beat.filler;
  assign o_drop = o_valid && (!link.up || (o_beat.epoch != epoch) || cut);

  // In a clear cycle only a beat already on the lane stays up, so nothing
  // new starts while the buffers empty.
  assign present = o_valid && !o_drop && (!clear || shown) && !link.recovery
      && !(o_beat.sop && o_fc && !synced);
  assign accept = present && lane.ready;
  assign o_load = !o_valid || accept || o_drop;
  assign fill = complete && link.up;
  assign out_fifo_pop = o_load && out_fifo_valid && !clear && !fill;

  always_comb begin
    fill_beat = '0;
    fill_beat.eop = 1'b1;
    fill_beat.dws = dwcnt_t'(BeatDws);
    fill_beat.poison = 1'b1;
    fill_beat.filler = 1'b1;
    fill_beat.epoch = epoch;
  end

  // beat on the lane and not taken
  always_ff @(posedge clk) begin
    if (rst) shown <= 1'b0;
    else shown <= present && !lane.ready;
  end

  // A clear completes a started packet with a poisoned zero beat, so the
  // logical layer drops it. A beat still waiting on the lane must stay as it
  // is, so it is kept and the zero beat follows it. Kept beats are marked as
  // filler because the clear has already settled their credit.
  always_ff @(posedge clk) begin
    if (rst) begin
      o_valid  <= 1'b0;
      o_beat   <= '0;
      complete <= 1'b0;
    end else if (clear) begin
      if (present && !lane.ready) begin
        o_beat.filler <= 1'b1;
        complete <= !o_beat.eop && link.up;
      end else begin
        o_valid  <= (accept ? !o_beat.eop : (tx_in_pkt && !cut)) && link.up;
        o_beat   <= fill_beat;
        complete <= 1'b0;
      end
    end else if (o_load) begin
      o_valid  <= fill || out_fifo_valid || fmt_valid;
      o_beat   <= fill ? fill_beat : (out_fifo_valid ? out_fifo_data : f_out);
      complete <= 1'b0;
    end else if (!link.up) begin
      complete <= 1'b0;
    end
  end

  // The packet on the lane, whose pending count Recovery releases
  always_ff @(posedge clk) begin
    if (accept && o_beat.sop) pkt_hopid <= o_beat.hopid;
  end

  // A clear has already written off the packet on the lane, so a later cut
  // must not hand it over again.
  always_ff @(posedge clk) begin
    if (rst || clear) pkt_fc <= 1'b0;
    else if (accept && o_beat.sop) pkt_fc <= o_fc;
  end

  assign cut_now = link.up && link.recovery && tx_in_pkt && !cut;

  always_ff @(posedge clk) begin
    if (rst || !link.up || (clear && cut)) begin
      tx_in_pkt <= 1'b0;
      cut <= 1'b0;
    end else begin
      if (accept) tx_in_pkt <= !o_beat.eop;
      if (link.recovery && tx_in_pkt && !cut) cut <= 1'b1;
      else if (o_drop && cut && o_beat.eop) begin
        cut <= 1'b0;
        tx_in_pkt <= 1'b0;
      end
    end
  end

  assign lane.valid = present;
  assign lane.sop = o_beat.sop;
  assign lane.eop = o_beat.eop;
  assign lane.data = o_beat.data;
  assign lane.dws = o_beat.dws;
  assign lane.poison = o_beat.poison && o_beat.eop;

  // ---------------------------------------------------------------------
  // Credits

  // The credit side of a delivered packet follows its last beat by a cycle,
  // so tx_ready reaches only the output stage and the credit select starts
  // from a register. A delivery in a clear cycle is dropped, as the clear
  // returns every count to its link-down value.
  always_ff @(posedge clk) begin
    if (rst) begin
      delivered_q <= 1'b0;
      delivered_poison_q <= 1'b0;
    end else begin
      delivered_q <= accept && o_beat.eop && o_fc && !clear;
      delivered_poison_q <= accept && o_beat.eop && o_beat.poison && o_fc;
    end
  end

  always_ff @(posedge clk) begin
    if (accept) delivered_hopid_q <= o_beat.hopid;
  end

  // A packet cut by Recovery stops being pending as Recovery starts, before
  // the partner's SYNC counts what it holds. A cut needs a packet still on
  // the lane, so it never meets the delivery of an eop beat.
  assign handover_valid = delivered_q || (cut_now && pkt_fc);
  assign handover_hopid = cut_now ? pkt_hopid : delivered_hopid_q;
  assign self_refund_valid = delivered_poison_q;

  hu_lane_tx_credit u_credit (
      .clk              (clk),
      .rst              (rst),
      .clear            (clear),
      .link_up          (link.up),
      .link_recovery    (link.recovery),
      .crec_valid       (crec.valid),
      .crec             (crec.rec),
      .debit_valid      (egr.debit_valid),
      .debit_hopid      (egr.debit_hopid),
      .refund_valid     (egr.refund_valid),
      .refund_hopid     (egr.refund_hopid),
      .self_refund_valid(self_refund_valid),
      .self_refund_hopid(delivered_hopid_q),
      .handover_valid   (handover_valid),
      .handover_hopid   (handover_hopid),
      .ded_ok           (ded_credit),
      .ded_last         (ded_credit_last),
      .shared_ok        (egr.shared_ok),
      .synced           (synced),
      .credits_clear    (credits_clear)
  );

  // Flow-controlled flows wait for the resync through ded_ok and
  // shared_ok, which stay low until SYNC_DONE, so HopID 0 is held only in
  // Recovery. The link state reaches the crossbar through flops, a cycle
  // late, and a packet decided in that cycle is handled like one decided
  // just before the change.
  always_ff @(posedge clk) begin
    if (rst) begin
      control_ok <= 1'b0;
      link_hold  <= 1'b0;
      link_down  <= 1'b1;
    end else begin
      control_ok <= link.up && !link.recovery;
      link_hold  <= link.up && link.recovery;
      link_down  <= !link.up;
    end
  end

  assign egr.hold = link_hold;
  assign egr.discard = link_down;

  // HopID 0 needs no credit and waits only for Recovery to end
  always_comb begin
    egr.ded_ok = ded_credit;
    egr.ded_ok[0] = control_ok;
  end

  assign egr.ded_last = ded_credit_last;

  // ---------------------------------------------------------------------
  // Counters

  // Beats left over from a clear are not counted, since the counters were
  // cleared with everything else.
  assign discard_event_out = o_drop && o_beat.eop && !o_beat.filler;

  always_ff @(posedge clk) begin
    if (rst) poisoned_q <= 1'b0;
    else poisoned_q <= accept && o_beat.eop && o_beat.poison && !o_beat.filler;
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      discard_owed <= '0;
    end else begin
      discard_owed <= discard_owed + 3'(discard_event_seq) + 3'(discard_event_out)
          - 3'(discard_owed != '0);
    end
  end

  always_comb begin
    cnt.err_inc = '0;
    cnt.err_inc[ErrLinkDiscard] = (discard_owed != '0);
    cnt.err_inc[ErrPoisoned] = poisoned_q;
  end

  // ---------------------------------------------------------------------
  // Empty status

  // Nothing moves in a quiet unit without a new beat, so a quiet cycle
  // without egr.valid leaves the next one quiet as well. The flag rises a
  // cycle after the last beat leaves.
  assign quiet = (count == '0) && !seq_in_pkt && !seq_tail && !f_valid && (out_fifo_count == '0)
      && !o_valid && !complete && !tx_in_pkt && !cut;

  always_ff @(posedge clk) begin
    if (rst) empty <= 1'b1;
    else empty <= quiet && !egr.valid;
  end

  assign cnt.set_valid = 1'b0;
  assign cnt.set_id = '0;
  assign cnt.set_kind = SetPackets;

endmodule
