// Lane egress. Internal beats from the crossbar land in an output buffer, a
// sequencer cuts each packet into chunks (header and head DW first, then the
// beat-aligned payload), and a packer places the chunks at the next free DW
// of the lane beat under one start and one end per beat (hu_lane_tx_pack).
// A link drop or Recovery discards what the link can no longer take, and
// credits live in hu_lane_tx_credit.
module hu_lane_tx
  import hu_pkg::*;
  import hu_own_pkg::*;
  import hu_build_pkg::*;
  import hu_lane_tx_pkg::*;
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
    input logic link_up_pin,
    input logic link_recovery_pin,
    hu_cnt_if.src cnt,
    output logic empty,
    output logic credits_clear
);

  localparam int unsigned BufBeats = tx_buf_beats(Build, Adp);
  localparam int unsigned PtrBits = $clog2(BufBeats);
  localparam int unsigned CountBits = $clog2(BufBeats + 1);
  localparam int unsigned HalfBits = BeatBits / 2;

  // Packet as queued, and with the values that the sequencer and packer
  // need worked out, as the head register and the bypass hold it
  typedef struct packed {
    logic [3:0] pdf;
    logic       suppid;
    len_t       len;
    logic       head_valid;
    dw_t        head;
    hopid_t     hopid;
    logic       poison;
    logic       doomed;
    epoch_t     epoch;
  } pkt_entry_t;

  typedef struct packed {
    hdr_t       hdr;
    len_t       len;
    logic       head_valid;
    dw_t        head;
    hopid_t     hopid;
    logic       poison;
    logic       doomed;
    epoch_t     epoch;
    chunkdws_t  first_dws;
    logic       first_fits;
    dwidx_t     first_last_dw;
    logic [6:0] rest;
    pktdws_t    total;
  } pkt_info_t;

  function automatic pkt_info_t info_of(input pkt_entry_t entry);
    pkt_info_t info;
    logic [6:0] pay_dws;
    pay_dws = len_dws(entry.len);
    info = '0;
    info.hdr = '{
        pdf: entry.pdf,
        suppid: entry.suppid,
        rsvd: '0,
        hopid: entry.hopid,
        length: entry.len[7:0],
        hec: '0
    };
    info.len = entry.len;
    info.head_valid = entry.head_valid;
    info.head = entry.head;
    info.hopid = entry.hopid;
    info.poison = entry.poison;
    info.doomed = entry.doomed;
    info.epoch = entry.epoch;
    info.total = pay_dws + 7'd1;
    // payload DWs in the beats after the first
    if (pay_dws > 7'(BeatDws) + 7'(entry.head_valid))
      info.rest = pay_dws - 7'(BeatDws) - 7'(entry.head_valid);
    else info.rest = '0;

    // Header, head DW and up to a beat of payload, which is the whole
    // packet when it fits. Sized from Length by a compare and a 4-bit add,
    // because a bypassed descriptor arrives late.
    if (entry.len > len_t'(4 * BeatDws) + (entry.head_valid ? len_t'(4) : len_t'(0)))
      info.first_dws = chunkdws_t'(BeatDws + 1) + chunkdws_t'(entry.head_valid);
    else
      info.first_dws = chunkdws_t'(entry.len[5:2]) + chunkdws_t'(1)
          + chunkdws_t'(entry.len[1:0] != 2'd0);

    // The same from Length straight: the chunk fits a beat up to 28 bytes,
    // whatever the form, and then ends in DW ceil(len/4)
    info.first_fits = (entry.len <= len_t'(4 * (BeatDws - 1)));
    info.first_last_dw = dwidx_t'(entry.len[4:2]) + dwidx_t'(entry.len[1:0] != 2'd0);
    return info;
  endfunction

  // The router clear fans out to every unit, so we register it here and use
  // only the copy, which every other unit takes in the same cycle.
  logic clear_q;

  always_ff @(posedge clk) begin
    if (rst) clear_q <= 1'b0;
    else clear_q <= clear;
  end

  // ---------------------------------------------------------------------
  // Output buffer write

  // Pointers carry a wrap bit, so the fill is their difference and no
  // count waits for the late take
  logic [PtrBits:0] wr_ptr;
  logic [PtrBits:0] rd_ptr;
  logic [PtrBits-1:0] wr_slot;
  logic [PtrBits-1:0] rd_slot;
  logic [CountBits-1:0] count;
  logic buf_empty;
  logic slot_sop[BufBeats];
  logic slot_eop[BufBeats];
  logic slot_poison[BufBeats];
  logic wr_en;
  logic room_back;
  beat_t ram_rdata;
  epoch_t epoch;

  pkt_entry_t entry_in;
  pkt_info_t info_in;
  pkt_info_t info_head;
  logic info_head_valid;
  logic info_push;
  logic info_pop;
  logic info_head_free;
  logic tail_push;
  logic tail_pop;
  logic tail_valid;
  pkt_entry_t tail_head;
  pkt_entry_t tail_mem[BufBeats];
  logic [PtrBits:0] tail_wr;
  logic [PtrBits:0] tail_rd;

  logic take;
  logic chunk_take;
  logic buf_take;
  logic buf_chunk_take;
  logic in_take;
  logic in_chunk_take;
  logic bypass;
  logic slot_free;
  logic seq_in_pkt;

  assign wr_en = egr.valid && !clear_q;

  always_ff @(posedge clk) begin
    if (wr_en) begin
      slot_sop[wr_slot] <= egr.sop;
      slot_eop[wr_slot] <= egr.eop;
      slot_poison[wr_slot] <= egr.poison;
    end
  end

  // The store is read whenever the packer's chunk register is free. A read
  // that no take follows is never used, and the read port stays off the
  // take, which waits on the link inputs.
  for (genvar half = 0; half < 2; half++) begin : g_store
    hu_ram_1r1w #(
        .Depth(BufBeats),
        .Width(HalfBits)
    ) u_store (
        .clk  (clk),
        .we   (wr_en),
        .waddr(wr_slot),
        .wdata(egr.data[half*HalfBits+:HalfBits]),
        .re   (slot_free && !bypass),
        .raddr(rd_slot),
        .rdata(ram_rdata[half*HalfBits+:HalfBits])
    );
  end

  // A packet that starts while the link is down was decided before the
  // drop, so it is marked for discard along with everything older.
  assign entry_in = '{
          pdf: egr.desc.pdf,
          suppid: egr.desc.suppid,
          len: egr.desc.len,
          head_valid: egr.desc.head_valid,
          head: egr.desc.head,
          hopid: egr.desc.out_hopid,
          poison: egr.poison,
          doomed: !link.up,
          epoch: epoch
      };

  // The bypass works its values out apart from the queue, so the late
  // descriptor's chunk size does not also drive the queue's inputs
  assign info_in = info_of(entry_in);

  assign info_push = wr_en && egr.sop && !(bypass && in_take);
  assign info_pop = !bypass && buf_take && slot_sop[rd_slot] && !seq_in_pkt;

  // Packet info queue. Its head is a register of its own, refilled from the
  // tail queue or straight from the crossbar, so the sequencer reads the
  // head packet and its worked-out values from flops. With the buffer empty
  // the head register and the tail are empty too, so a bypassed start never
  // goes to the tail.
  assign info_head_free = !info_head_valid || info_pop;
  assign tail_pop = info_head_free && tail_valid;
  assign tail_push = wr_en && egr.sop && !bypass && !(info_head_free && !tail_valid);

  // The entry at the tail's write pointer is written in every cycle, and
  // only the pointer waits for the push, which follows the crossbar and
  // link inputs. That slot is always free, because the tail holds fewer
  // packets than the buffer holds beats.
  always_ff @(posedge clk) begin
    tail_mem[tail_wr[PtrBits-1:0]] <= entry_in;
  end

  always_ff @(posedge clk) begin
    if (rst || clear_q) begin
      tail_wr <= '0;
      tail_rd <= '0;
    end else begin
      if (tail_push) tail_wr <= tail_wr + 1'b1;
      if (tail_pop) tail_rd <= tail_rd + 1'b1;
    end
  end

  assign tail_valid = (tail_wr != tail_rd);
  assign tail_head  = tail_mem[tail_rd[PtrBits-1:0]];

  always_ff @(posedge clk) begin
    if (rst || clear_q) info_head_valid <= 1'b0;
    else if (info_head_free) info_head_valid <= tail_valid || info_push;
  end

  always_ff @(posedge clk) begin
    if (info_head_free) info_head <= info_of(tail_valid ? tail_head : entry_in);
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      epoch <= '0;
    end else if (link.went_down) begin
      epoch <= epoch + 1'b1;
    end
  end

  // The buffer's empty flag is a register of its own, because it steers
  // every bypass select of the sequencer
  assign wr_slot = wr_ptr[PtrBits-1:0];
  assign rd_slot = rd_ptr[PtrBits-1:0];
  assign count   = CountBits'(wr_ptr - rd_ptr);

  always_ff @(posedge clk) begin
    if (rst || clear_q) begin
      wr_ptr <= '0;
      rd_ptr <= '0;
      buf_empty <= 1'b1;
    end else begin
      if (wr_en) wr_ptr <= wr_ptr + 1'b1;
      if (take) rd_ptr <= rd_ptr + 1'b1;
      buf_empty <= (wr_en == take) ? (count == '0) : (take && count == CountBits'(1));
    end
  end

  // Room goes back a cycle after the beat leaves the buffer, so the
  // crossbar reads it from a flop.
  always_ff @(posedge clk) begin
    if (rst) room_back <= 1'b0;
    else room_back <= take && !clear_q;
  end

  assign egr.room_ret = room_back;

  // ---------------------------------------------------------------------
  // Sequencer

  logic head_eop;
  logic head_poison;
  pkt_info_t head_info;
  logic head_drop;
  logic buf_drop;
  logic buf_start;
  logic in_drop;
  logic link_ok;
  logic ready_cont;
  logic ready_new;
  logic drop_cont;
  logic direct_take;
  logic synced;

  logic seq_drop;
  logic [6:0] seq_rem;
  logic seq_poison;
  pkt_info_t seq_info;

  // poison and doomed of the packet are taken from the head beat instead
  /* verilator lint_off UNUSEDSIGNAL */
  pkt_info_t cur_info;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [3:0] cur_dws;
  logic [6:0] rem_after;
  logic cur_poison;
  logic drop_eop;
  logic drop_eop_q;
  chunk_t s_chunk;

  // An empty buffer hands the arriving beat straight to the packer
  assign bypass = buf_empty;
  assign head_eop = bypass ? egr.eop : slot_eop[rd_slot];
  assign head_poison = bypass ? egr.poison : slot_poison[rd_slot];
  assign head_info = bypass ? info_in : info_head;

  // The takes are sums of terms from registers and a few late ones (the
  // crossbar beat and the link state), so the late inputs pass only a few
  // gates on their way to the packer. A chunk of the crossbar goes straight
  // to an empty packer unless it starts a packet without a head DW.
  //
  // While the credits are not synced only HopID 0 may start, and we leave
  // such a packet in the buffer for a cycle instead of testing the
  // descriptor's HopID on the late path. It leaves up to two cycles later
  // than it would have.
  assign link_ok = link.up && !link.recovery;
  assign ready_cont = !clear_q && seq_in_pkt && !seq_drop && slot_free;
  assign ready_new = !clear_q && !seq_in_pkt && slot_free;
  assign drop_cont = !clear_q && seq_in_pkt && seq_drop;
  assign buf_start = !info_head.doomed && (info_head.epoch == epoch) && slot_sop[rd_slot]
      && ((info_head.hopid == '0) || synced);
  assign buf_drop = info_head.doomed || (info_head.epoch != epoch) || !link.up || !slot_sop[rd_slot];
  assign in_drop = !link.up || !egr.sop;
  assign head_drop = bypass ? in_drop : buf_drop;

  assign buf_chunk_take = !bypass && (ready_cont || (ready_new && buf_start && link_ok));
  assign in_chunk_take = bypass && egr.valid
      && (ready_cont || (ready_new && egr.sop && synced && link_ok));
  assign buf_take = buf_chunk_take || (!bypass && (drop_cont || (!clear_q && !seq_in_pkt && buf_drop)));
  assign in_take = in_chunk_take
      || (bypass && egr.valid && (drop_cont || (!clear_q && !seq_in_pkt && in_drop)));
  assign chunk_take = buf_chunk_take || in_chunk_take;
  assign take = buf_take || in_take;
  assign direct_take = bypass && egr.valid
      && (ready_cont || (ready_new && egr.sop && egr.desc.head_valid && synced && link_ok));

  // Payload DWs that the beats of a packet still carry, and those of this
  // chunk. The crossbar sends exactly the beats of the packet's form, with
  // zeros past a short packet's delivered end, so the last chunk is the eop
  // beat. A first chunk is sized by its info alone, so Length reaches the
  // chunk size through no subtract.
  always_comb begin
    cur_info = seq_in_pkt ? seq_info : head_info;
    cur_dws = (seq_rem > 7'(BeatDws)) ? 4'(BeatDws) : 4'(seq_rem);
    rem_after = seq_in_pkt ? seq_rem - 7'(cur_dws) : head_info.rest;
    cur_poison = (seq_in_pkt ? seq_poison : head_info.poison) || head_poison;
  end

  always_comb begin
    logic first;
    first = !seq_in_pkt;
    s_chunk = '0;
    s_chunk.first = first;
    s_chunk.last = head_eop;
    s_chunk.ram = !bypass;
    s_chunk.dws = first ? cur_info.first_dws : cur_dws;
    s_chunk.fits = first ? cur_info.first_fits : 1'b1;
    s_chunk.last_dw = first ? cur_info.first_last_dw : dwidx_t'(cur_dws - 4'd1);
    s_chunk.len = cur_info.len;
    s_chunk.hdr = cur_info.hdr;
    s_chunk.head_valid = first && cur_info.head_valid;
    s_chunk.head = cur_info.head;
    s_chunk.meta = '{
        hopid: cur_info.hopid,
        fc: (cur_info.hopid != '0),
        poison: cur_poison,
        epoch: cur_info.epoch,
        total: cur_info.total
    };
  end

  assign drop_eop = take && !chunk_take && head_eop && (seq_in_pkt ? seq_drop : head_drop);

  // A drop at the buffer read is counted a cycle late, so the take reaches
  // a flop and not the owed count's adder
  always_ff @(posedge clk) begin
    if (rst || clear_q) drop_eop_q <= 1'b0;
    else drop_eop_q <= drop_eop;
  end

  always_ff @(posedge clk) begin
    if (rst || clear_q) begin
      seq_in_pkt <= 1'b0;
      seq_drop   <= 1'b0;
      seq_rem    <= '0;
      seq_poison <= 1'b0;
      seq_info   <= '0;
    end else if (take) begin
      if (!seq_in_pkt) begin
        seq_info <= head_info;
        seq_drop <= head_drop;
      end
      seq_in_pkt <= !head_eop;
      seq_rem <= rem_after;
      seq_poison <= cur_poison;
    end
  end

  // ---------------------------------------------------------------------
  // Packer

  logic pack_valid;
  lane_beat_t pack_beat;
  logic pack_take;
  logic pack_busy;

  hu_lane_tx_pack u_pack (
      .clk        (clk),
      .rst        (rst),
      .clear      (clear_q),
      .chunk_take (chunk_take),
      .direct_take(direct_take),
      .chunk      (s_chunk),
      .in_data    (egr.data),
      .ram_data   (ram_rdata),
      .slot_free  (slot_free),
      .out_valid  (pack_valid),
      .out_beat   (pack_beat),
      .out_take   (pack_take),
      .busy       (pack_busy)
  );

  // ---------------------------------------------------------------------
  // Output register

  logic o_valid;
  lane_beat_t o_beat;
  logic o_load;
  logic o_drop;
  logic present;
  logic accept;
  logic shown;
  logic filling;
  logic lane_open;
  logic lane_valid;
  pktdws_t fill_left;
  lane_beat_t fill_beat;
  logic tx_in_pkt;
  pktdws_t lane_rest;
  logic cut;
  logic cut_now;
  logic cut_keep;
  logic cut_trim;
  logic o_stale;
  logic o_ready;
  logic lost_start;
  hopid_t pkt_hopid;
  logic pkt_fc;

  assign filling = (fill_left != '0);
  // DWs of the packet still open after a beat, were the beat taken now
  function automatic pktdws_t rest_after(input logic sop, input dwidx_t sop_dw, input logic eop,
                                         input dwidx_t eop_dw, input pktdws_t total,
                                         input logic open, input pktdws_t rest);
    if (sop && !(eop && eop_dw >= sop_dw)) return total - pktdws_t'(BeatDws) + pktdws_t'(sop_dw);
    if (open && !eop) return rest - pktdws_t'(BeatDws);
    return '0;
  endfunction

  pktdws_t o_rest;

  assign o_rest = rest_after(
      o_beat.sop, o_beat.sop_dw, o_beat.eop, o_beat.eop_dw, o_beat.start_total, tx_in_pkt, lane_rest
  );

  // A beat of a packet cut by Recovery is dropped, except the one that holds
  // its end and the next start: that beat loses the old DWs and stays, so
  // the next packet goes out whole.
  assign cut_keep = cut && o_beat.eop && o_beat.sop;
  assign o_stale = (o_beat.epoch != epoch) || (cut && !cut_keep);
  assign o_drop = o_valid && (!link.up || o_stale);
  assign cut_trim = o_valid && cut_keep && !o_drop;

  // A start kept through a clear and then withdrawn by Recovery is dropped
  // with the rest of its zero fill, and so is the end of an open packet in
  // its beat. The clear has written the packet off, so it must not go out
  // after Recovery, where it would reach the partner before SYNC_DONE.
  assign lost_start = o_valid && o_beat.sop && o_beat.filler && link.recovery;

  // In a clear cycle only a beat already on the lane stays up, so nothing
  // new starts while the buffers empty. A flow-controlled packet does not
  // start before the credits are resynchronized.
  assign o_ready = o_valid && !o_stale && !cut && (!clear_q || shown)
      && !(o_beat.sop && o_beat.start_fc && !synced);
  assign present = o_ready && link.up && !link.recovery;

  // The link state above comes a cycle after the pins, so the pins gate the
  // beat once more. A beat withdrawn this way is not taken, whatever
  // tx_ready says, and the drop or cut of the next cycle handles it. The
  // load is written out in the late inputs so that they pass few gates.
  assign lane_open = link_up_pin && !link_recovery_pin;
  assign lane_valid = present && lane_open;
  assign accept = lane_valid && lane.ready;
  assign o_load = !o_valid || o_drop
      || (o_ready && link.up && !link.recovery && lane_open && lane.ready);
  assign pack_take = o_load && !filling && !clear_q && !lost_start;

  always_comb begin
    fill_beat = '0;
    fill_beat.eop = (fill_left <= pktdws_t'(BeatDws));
    fill_beat.eop_dw = dwidx_t'(fill_left - pktdws_t'(1));
    fill_beat.poison = 1'b1;
    fill_beat.filler = 1'b1;
    fill_beat.epoch = epoch;
  end

  // beat on the lane and not taken
  always_ff @(posedge clk) begin
    if (rst) shown <= 1'b0;
    else shown <= lane_valid && !lane.ready;
  end

  // A clear completes a started packet with zero DWs up to its Length,
  // poisoned, so the logical layer drops it. A beat still waiting on the
  // lane must stay as it is, so it is kept and the zeros follow it. Kept
  // beats are marked as filler because the clear has already settled their
  // credit.
  always_ff @(posedge clk) begin
    if (rst) begin
      o_valid   <= 1'b0;
      o_beat    <= '0;
      fill_left <= '0;
    end else if (clear_q) begin
      if (lane_valid && !lane.ready) begin
        o_beat.filler <= 1'b1;
        o_beat.end_fc <= 1'b0;
        o_beat.start_fc <= 1'b0;
        fill_left <= link.up ? o_rest : '0;
      end else begin
        o_valid <= 1'b0;
        if (!link.up) fill_left <= '0;
        else if (accept) fill_left <= o_rest;
        else fill_left <= (tx_in_pkt && !cut) ? lane_rest : '0;
      end
    end else if (lost_start) begin
      o_valid   <= 1'b0;
      fill_left <= '0;
    end else if (o_load) begin
      o_valid <= filling || pack_valid;
      o_beat  <= filling ? fill_beat : pack_beat;
      if (!link.up) fill_left <= '0;
      else if (filling)
        fill_left <= (fill_left > pktdws_t'(BeatDws)) ? fill_left - pktdws_t'(BeatDws) : '0;
    end else begin
      if (!link.up) fill_left <= '0;
      // a beat that stays is not dropped, so this is cut_trim without the
      // link input
      if (o_valid && cut_keep) begin
        for (int j = 0; j < BeatDws; j++) begin
          if (dwidx_t'(j) <= o_beat.eop_dw) o_beat.data[32*j+:32] <= '0;
        end
        o_beat.eop <= 1'b0;
        o_beat.poison <= 1'b0;
        o_beat.end_fc <= 1'b0;
      end
    end
  end

  // The packet open on the lane, whose pending count Recovery releases. A
  // clear has already written it off, so a later cut must not hand it over.
  always_ff @(posedge clk) begin
    if (accept && o_beat.sop) pkt_hopid <= o_beat.start_hopid;
  end

  always_ff @(posedge clk) begin
    if (rst || clear_q) pkt_fc <= 1'b0;
    else if (accept && o_beat.sop) pkt_fc <= o_beat.start_fc;
  end

  assign cut_now = link.up && link.recovery && tx_in_pkt && !cut;

  always_ff @(posedge clk) begin
    if (rst || !link.up || (clear_q && cut)) begin
      tx_in_pkt <= 1'b0;
      lane_rest <= '0;
      cut <= 1'b0;
    end else begin
      if (accept) begin
        lane_rest <= o_rest;
        tx_in_pkt <= (o_rest != '0);
      end
      if (lost_start) begin
        cut <= 1'b0;
        tx_in_pkt <= 1'b0;
        lane_rest <= '0;
      end else if (cut_now) begin
        cut <= 1'b1;
      end else if (cut && o_valid && o_beat.eop && (cut_keep || o_drop)) begin
        cut <= 1'b0;
        tx_in_pkt <= 1'b0;
        lane_rest <= '0;
      end
    end
  end

  assign lane.valid = lane_valid;
  assign lane.sop = o_beat.sop;
  assign lane.sop_dw = o_beat.sop_dw;
  assign lane.eop = o_beat.eop;
  assign lane.eop_dw = o_beat.eop_dw;
  // The header travels with a zero HEC, which goes in from the output
  // register, so the descriptor reaches no HEC logic on its way in
  always_comb begin
    logic [23:0] covered;
    covered   = o_beat.data[32*o_beat.sop_dw+8+:24];
    lane.data = o_beat.data;
    if (o_beat.sop) lane.data[32*o_beat.sop_dw+:8] = hec_calc(covered);
  end
  assign lane.poison = o_beat.poison && o_beat.eop;

  // ---------------------------------------------------------------------
  // Credits

  logic delivered_q;
  logic delivered_poison_q;
  hopid_t delivered_hopid_q;
  logic [NumHopIds-1:0] ded_credit;
  logic [NumHopIds-1:0] ded_credit_last;
  logic control_ok;
  logic link_hold;
  logic link_down;

  // The credit side of a delivered packet follows its last beat by a cycle,
  // so tx_ready reaches only the output stage and the credit select starts
  // from a register. A delivery in a clear cycle is dropped, as the clear
  // returns every count to its link-down value.
  always_ff @(posedge clk) begin
    if (rst) begin
      delivered_q <= 1'b0;
      delivered_poison_q <= 1'b0;
    end else begin
      delivered_q <= accept && o_beat.eop && o_beat.end_fc && !clear_q;
      delivered_poison_q <= accept && o_beat.eop && o_beat.poison && o_beat.end_fc;
    end
  end

  always_ff @(posedge clk) begin
    if (accept) delivered_hopid_q <= o_beat.end_hopid;
  end

  // A packet cut by Recovery stops being pending as Recovery starts, before
  // the partner's SYNC counts what it holds. Its cut can meet the delivery
  // of the packet that ended in the beat where it started, so the two
  // reach the counters on ports of their own.
  hu_lane_tx_credit u_credit (
      .clk              (clk),
      .rst              (rst),
      .clear            (clear_q),
      .link_up          (link.up),
      .link_recovery    (link.recovery),
      .link_up_pin      (link_up_pin),
      .crec_valid       (crec.valid),
      .crec             (crec.rec),
      .debit_valid      (egr.debit_valid),
      .debit_hopid      (egr.debit_hopid),
      .refund_valid     (egr.refund_valid),
      .refund_hopid     (egr.refund_hopid),
      .self_refund_valid(delivered_poison_q),
      .self_refund_hopid(delivered_hopid_q),
      .handover_valid   (delivered_q),
      .handover_hopid   (delivered_hopid_q),
      .cut_valid        (cut_now && pkt_fc),
      .cut_hopid        (pkt_hopid),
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

  // The owed count grows only in a cycle that drops a packet at the buffer
  // read and another at the output stage, so it stays below the number of
  // packets held, at most one per buffer beat plus the packer and output
  // stage. Six bits leave margin, and the checker holds it to the buffer size.
  logic [5:0] discard_owed;
  logic poisoned_q;
  logic discard_event_out;

  // Beats left over from a clear are not counted, since the counters were
  // cleared with everything else.
  assign discard_event_out = (o_drop && o_beat.eop && !o_beat.filler) || cut_trim;

  always_ff @(posedge clk) begin
    if (rst || clear_q) poisoned_q <= 1'b0;
    else poisoned_q <= accept && o_beat.eop && o_beat.poison && !o_beat.filler;
  end

  // Counts owed from before a clear are dropped with it
  always_ff @(posedge clk) begin
    if (rst || clear_q) begin
      discard_owed <= '0;
    end else begin
      discard_owed <= discard_owed + 6'(drop_eop_q) + 6'(discard_event_out) - 6'(discard_owed != '0);
    end
  end

  always_comb begin
    cnt.err_inc = '0;
    cnt.err_inc[ErrLinkDiscard] = (discard_owed != '0) && !clear_q;
    cnt.err_inc[ErrPoisoned] = poisoned_q && !clear_q;
  end

  // ---------------------------------------------------------------------
  // Empty status

  logic quiet;

  // Nothing moves in a quiet unit without a new beat, so a quiet cycle
  // without egr.valid leaves the next one quiet as well. The flag rises a
  // cycle after the last beat leaves.
  assign quiet = (count == '0) && !seq_in_pkt && !pack_busy && !o_valid && !filling && !tx_in_pkt
      && !cut;

  always_ff @(posedge clk) begin
    if (rst) empty <= 1'b1;
    else empty <= quiet && !egr.valid;
  end

  assign cnt.set_valid = 1'b0;
  assign cnt.set_id = '0;
  assign cnt.set_kind = SetPackets;

endmodule
