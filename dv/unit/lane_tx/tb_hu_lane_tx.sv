// Testbench of the lane egress: packed framing, HEC and the credit protocol
module tb_hu_lane_tx;
  import hu_pkg::*;
  import hu_own_pkg::*;
  import hu_build_pkg::*;

  localparam int unsigned Adp = 1;
  localparam int unsigned RoomBeats = LaneTxBufBeats;
  localparam int unsigned Watchdog = 1_000_000;
  localparam int unsigned Pool = LaneSharedCells;

  typedef byte unsigned bytes_t[$];

  typedef struct {
    int unsigned id;
    hopid_t      hopid;
    logic [3:0]  pdf;
    logic        suppid;
    bytes_t      data;
    logic        poison;
    bit          head_form;
  } pkt_t;

  logic clk = 1'b0;
  logic rst = 1'b1;
  logic clear = 1'b0;
  // The egress registers the clear and acts on it in the next cycle
  logic clear_act = 1'b0;

  always @(posedge clk) clear_act <= !rst && clear;

  hu_egr_if egr ();
  hu_lane_tx_if lane ();
  hu_crec_if crec ();
  hu_link_if link ();
  hu_cnt_if cnt ();
  logic empty;
  logic credits_clear;

  // The link unit registers the pins, so the link state follows them by a
  // cycle. With +pins the stand-in below moves the pins a cycle ahead of the
  // state, and otherwise they move together.
  bit   pin_lead = 1'b0;
  logic pin_up_early = 1'b0;
  logic pin_recovery_early = 1'b0;
  logic link_up_pin;
  logic link_recovery_pin;

  assign link_up_pin = pin_lead ? pin_up_early : link.up;
  assign link_recovery_pin = pin_lead ? pin_recovery_early : link.recovery;

  hu_lane_tx #(
      .Build(BuildHost),
      .Adp  (Adp)
  ) dut (
      .clk(clk),
      .rst(rst),
      .clear(clear),
      .egr(egr),
      .lane(lane),
      .crec(crec),
      .link(link),
      .link_up_pin(link_up_pin),
      .link_recovery_pin(link_recovery_pin),
      .cnt(cnt),
      .empty(empty),
      .credits_clear(credits_clear)
  );

  always #1 clk = !clk;

  int unsigned checks = 0;
  int unsigned errors = 0;
  int unsigned cycle = 0;
  int unsigned ready_pct = 100;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > Watchdog) $fatal(1, "watchdog: no progress after %0d cycles", cycle);
  end

  task automatic check(input bit ok, input string what);
    checks++;
    if (!ok) begin
      errors++;
      $error("%s", what);
    end
  endtask

  // HEC written from its parameters: CRC-8, poly 07h, init 00h, xorout 55h,
  // over header bits 31 down to 8
  function automatic logic [7:0] model_hec(input logic [31:0] header);
    logic [7:0] crc;
    crc = 8'h00;
    for (int i = 31; i >= 8; i--) begin
      logic feedback;
      feedback = crc[7] ^ header[i];
      crc = {crc[6:0], 1'b0};
      if (feedback) crc = crc ^ 8'h07;
    end
    return crc ^ 8'h55;
  endfunction

  function automatic beat_t pack(input bytes_t q, input int first);
    beat_t b;
    b = '0;
    for (int k = 0; k < BeatBytes; k++) begin
      if (first + k < q.size()) b[32*(k/4)+31-8*(k%4)-:8] = q[first+k];
    end
    return b;
  endfunction

  function automatic byte unsigned beat_byte(input beat_t b, input int k);
    return b[32*(k/4)+31-8*(k%4)-:8];
  endfunction

  // -----------------------------------------------------------------------
  // Credit model

  int credit[NumHopIds];
  int alloc[NumHopIds];
  int pending[NumHopIds];
  int shared_free;
  bit synced;
  bit syncing;
  bit hop_synced[NumHopIds];
  bit ese[NumHopIds];

  function automatic int overdraft(input int value);
    return (value < 0) ? -value : 0;
  endfunction

  function automatic void model_add(input int h, input int n);
    shared_free += (n < overdraft(credit[h])) ? n : overdraft(credit[h]);
    credit[h] += n;
  endfunction

  // sender leaves the synced state: link down or Recovery
  function automatic void model_unsync();
    synced  = 1'b0;
    syncing = 1'b0;
    for (int h = 0; h < NumHopIds; h++) hop_synced[h] = 1'b0;
  endfunction

  function automatic bit model_all_synced();
    for (int h = 1; h < NumHopIds; h++) if (!hop_synced[h]) return 1'b0;
    return 1'b1;
  endfunction

  function automatic bit model_at_zero();
    if (shared_free != 0) return 1'b0;
    for (int h = 1; h < NumHopIds; h++) if (credit[h] != 0 || pending[h] != 0) return 1'b0;
    return 1'b1;
  endfunction

  function automatic void model_clear();
    for (int h = 0; h < NumHopIds; h++) begin
      credit[h]  = 0;
      alloc[h]   = 0;
      pending[h] = 0;
    end
    shared_free = 0;
    model_unsync();
  endfunction

  // -----------------------------------------------------------------------
  // Sideband drivers

  initial begin
    crec.valid = 1'b0;
    crec.rec = '0;
    egr.valid = 1'b0;
    egr.sop = 1'b0;
    egr.eop = 1'b0;
    egr.data = '0;
    egr.desc = '0;
    egr.poison = 1'b0;
    egr.debit_valid = 1'b0;
    egr.debit_hopid = '0;
    egr.refund_valid = 1'b0;
    egr.refund_hopid = '0;
    link.up = 1'b0;
    link.recovery = 1'b0;
    link.went_down = 1'b0;
    link.came_up = 1'b0;
    link.resync = 1'b0;
  end

  // Two threads may send records, one record at a time
  bit crec_busy = 1'b0;

  task automatic send_rec(input crec_op_e op, input int h, input int count, input int held);
    while (crec_busy) @(negedge clk);
    crec_busy  = 1'b1;
    crec.valid = 1'b1;
    crec.rec   = '{op: op, hopid: hopid_t'(h), count: 8'(count), held: 8'(held)};
    @(negedge clk);
    crec.valid = 1'b0;
    crec_busy  = 1'b0;
    unique case (op)
      CrecAdd: if (hop_synced[h]) model_add(h, count);
      CrecSet:
      if (hop_synced[h]) begin
        credit[h] += count - alloc[h];
        alloc[h] = count;
        shared_free = Pool;
        for (int i = 1; i < NumHopIds; i++) shared_free -= overdraft(credit[i]);
      end
      CrecSharedSet: begin
        for (int i = 0; i < NumHopIds; i++) begin
          credit[i] = 0;
          alloc[i]  = 0;
        end
        shared_free = count;
        model_unsync();
        syncing = 1'b1;
      end
      CrecSync:
      if (syncing && h != 0 && !hop_synced[h]) begin
        credit[h] = count - held - pending[h];
        alloc[h]  = count;
        shared_free -= overdraft(credit[h]);
        hop_synced[h] = 1'b1;
      end
      default:
      if (syncing && model_all_synced()) begin
        syncing = 1'b0;
        synced  = 1'b1;
      end
    endcase
  endtask

  task automatic resync(input int count_of[NumHopIds], input int held_of[NumHopIds]);
    send_rec(CrecSharedSet, 0, Pool, 0);
    for (int h = 1; h < NumHopIds; h++) send_rec(CrecSync, h, count_of[h], held_of[h]);
    send_rec(CrecSyncDone, 0, 0, 0);
  endtask

  task automatic debit(input int h);
    egr.debit_valid = 1'b1;
    egr.debit_hopid = hopid_t'(h);
    @(negedge clk);
    egr.debit_valid = 1'b0;
    if (credit[h] <= 0) shared_free--;
    credit[h]--;
    pending[h]++;
  endtask

  task automatic refund(input int h);
    egr.refund_valid = 1'b1;
    egr.refund_hopid = hopid_t'(h);
    @(negedge clk);
    egr.refund_valid = 1'b0;
    if (hop_synced[h]) model_add(h, 1);
    pending[h]--;
  endtask

  // refund of a debit that a link drop has already written off
  task automatic stale_refund(input int h);
    egr.refund_valid = 1'b1;
    egr.refund_hopid = hopid_t'(h);
    @(negedge clk);
    egr.refund_valid = 1'b0;
  endtask

  // DUT eligibility against the model, once the last event has settled. A
  // record reaches shared_ok in the fifth cycle after it is presented.
  task automatic compare_credits(input string where);
    repeat (4) @(negedge clk);
    for (int h = 1; h < NumHopIds; h++) begin
      check(egr.ded_ok[h] == (synced && credit[h] > 0), $sformatf(
            "%s: ded_ok[%0d] %0b, model credit %0d", where, h, egr.ded_ok[h], credit[h]));
    end
    check(egr.shared_ok == (synced && shared_free > 0), $sformatf(
          "%s: shared_ok %0b, model shared count %0d", where, egr.shared_ok, shared_free));
    check(egr.hold == (link.up && link.recovery), $sformatf("%s: hold", where));
    check(credits_clear == model_at_zero(), $sformatf(
          "%s: credits_clear %0b against the model", where, credits_clear));
    check(egr.discard == !link.up, $sformatf("%s: discard", where));
  endtask

  // Debit h until the DUT says no, compare the count with the model, and
  // give it all back.
  task automatic probe(input int h, input string where);
    int n;
    int expect_n;
    expect_n = (credit[h] > 0) ? credit[h] : 0;
    n = 0;
    repeat (3) @(negedge clk);
    while (egr.ded_ok[h] && n < 300) begin
      debit(h);
      @(negedge clk);
      n++;
    end
    check(n == expect_n, $sformatf(
          "%s: HopID %0d took %0d dedicated debits, model %0d", where, h, n, expect_n));
    repeat (n) refund(h);
  endtask

  // -----------------------------------------------------------------------
  // Crossbar stand-in: packets within counted room

  pkt_t expect_q[$];
  int room = RoomBeats;
  int unsigned sent = 0;
  int unsigned next_id = 1;
  int unsigned drive_id = 0;
  int head_mode = 2;  // 0 no head DW, 1 head DW, 2 either
  int gap_pct = 12;
  bit wait_sync = 1'b0;  // decide only while synced, as a crossbar in Recovery holds

  always @(posedge clk) begin
    if (rst || clear_act) room = RoomBeats;
    else if (egr.room_ret) room++;
    if (!rst) check(room <= RoomBeats, "room returned beyond the output buffer");
  end

  // One cycle of clear, after which the model forgets every packet and
  // credit as the sender does
  task automatic pulse_clear();
    clear = 1'b1;
    @(negedge clk);
    clear = 1'b0;
    @(negedge clk);
    expect_q.delete();
    model_clear();
  endtask

  function automatic pkt_t random_pkt(input int h, input int len);
    pkt_t p;
    p.id = 0;
    p.hopid = hopid_t'(h);
    p.pdf = 4'($urandom);
    p.suppid = 1'($urandom);
    p.poison = 1'b0;
    p.head_form = (head_mode == 2) ? 1'($urandom) : (head_mode == 1);
    for (int i = 0; i < len; i++) p.data.push_back(byte'($urandom));
    return p;
  endfunction

  // Internal beats of a packet in its form, from the internal stream rules
  function automatic int model_beats(input int len, input bit head_form);
    int dws;
    dws = (len + 3) / 4;
    if (!head_form) return (len + BeatBytes - 1) / BeatBytes;
    return (dws <= 9) ? 1 : (dws + 6) / 8;
  endfunction

  // DWs of a packet on the lane
  function automatic int model_lane_dws(input int len);
    return 1 + (len + 3) / 4;
  endfunction

  // Sends a packet the crossbar has already decided on. A poisoned packet
  // carries poison on its last beat, as a short packet completed by the
  // buffer does.
  task automatic xbar_send(input pkt_t p_in, input bit expect_out);
    pkt_t p;
    int   beats;
    int   first;
    dw_t  head;
    p = p_in;
    p.id = next_id++;
    beats = model_beats(p.data.size(), p.head_form);
    first = p.head_form ? 4 : 0;
    head = dw_t'($urandom);
    if (p.head_form) begin
      for (int j = 0; j < 4; j++) head[31-8*j-:8] = (j < p.data.size()) ? p.data[j] : 8'h00;
    end
    if (expect_out) expect_q.push_back(p);
    for (int b = 0; b < beats; b++) begin
      while (room == 0 || $urandom_range(
          99
      ) < gap_pct) begin
        egr.valid = 1'b0;
        @(negedge clk);
      end
      room--;
      drive_id = p.id;
      egr.valid = 1'b1;
      egr.sop = (b == 0);
      egr.eop = (b == beats - 1);
      egr.data = pack(p.data, first + b * BeatBytes);
      egr.poison = p.poison && (b == beats - 1);
      egr.desc = '{
          head_valid: p.head_form,
          head: head,
          pdf: p.pdf,
          suppid: p.suppid,
          len: len_t'(p.data.size()),
          in_adp: adp_t'(3),
          in_hopid: hopid_t'($urandom),
          out_adp: adp_t'(Adp),
          out_hopid: p.hopid
      };
      @(negedge clk);
    end
    egr.valid = 1'b0;
    egr.sop   = 1'b0;
    egr.eop   = 1'b0;
    sent++;
  endtask

  // decide by the model, debit, send
  task automatic send_flow(input pkt_t p);
    int h;
    h = p.hopid;
    if (h != 0) begin
      while (wait_sync && !synced) @(negedge clk);
      while (!(credit[h] > 0 || (ese[h] && shared_free > 0))) send_rec(CrecAdd, h, 1, 0);
      debit(h);
    end
    xbar_send(p, 1'b1);
  endtask

  // A packet is ready for the beat that holds the end of the packet before
  // it when its first beat is already in the output buffer as that end's
  // last internal beat leaves the buffer. The egress must then pack it
  // right behind that end unless the rules of the beat forbid it.
  typedef struct packed {
    int unsigned id;
    logic        last;
  } beat_tag_t;

  beat_tag_t beat_tags[$];
  bit ready_after[int unsigned];

  always @(posedge clk) begin
    if (rst || clear_act) begin
      beat_tags.delete();
    end else begin
      if (egr.room_ret && beat_tags.size() > 0) begin
        beat_tag_t tag;
        tag = beat_tags.pop_front();
        if (tag.last) ready_after[tag.id] = (beat_tags.size() > 0);
      end
      if (egr.valid) beat_tags.push_back('{id: drive_id, last: egr.eop});
    end
  end

  // -----------------------------------------------------------------------
  // Logical layer stand-in

  dw_t rx_dws[$];
  bit rx_mid = 1'b0;
  bit rx_loose = 1'b0;
  bit rx_resumed = 1'b0;
  bit rx_resumed_end = 1'b0;
  int loose_from = 0;
  bit kept_pending = 1'b0;
  int unsigned rx_beat = 0;
  bit stall_shared = 1'b0;
  bit strict = 1'b0;
  bit last_valid = 1'b0;
  int unsigned last_beat;
  int last_dw;
  bit last_had_start;
  int unsigned last_id;
  int unsigned joins = 0;
  int unsigned dense_checks = 0;
  bit seen_sop_dw[BeatDws];
  bit seen_eop_dw[BeatDws];
  bit hold_q = 1'b0;
  logic [267:0] hold_beat_q;
  int unsigned received = 0;
  int unsigned discard_count = 0;
  int unsigned poison_count = 0;

  function automatic bit shared_beat();
    return lane.valid && lane.sop && lane.eop && rx_mid;
  endfunction

  // Ready is driven for the beat on the lane, so a test can hold a beat
  // that ends one packet and starts the next.
  always @(negedge clk) begin
    lane.ready = !rst && ($urandom_range(99) < ready_pct) && !(stall_shared && shared_beat());
  end

  always @(posedge clk) begin
    if (!rst) begin
      discard_count += cnt.err_inc[ErrLinkDiscard];
      poison_count += cnt.err_inc[ErrPoisoned];
    end
  end

  function automatic logic [267:0] lane_beat();
    return {lane.sop, lane.sop_dw, lane.eop, lane.eop_dw, lane.poison, lane.data};
  endfunction

  // A beat on the lane stays, unchanged, until it is taken, unless the link
  // goes down or enters Recovery in that cycle.
  always @(posedge clk) begin
    if (!rst && hold_q && link_up_pin && !link_recovery_pin) begin
      check(lane.valid && lane_beat() == hold_beat_q,
            "transmit beat withdrawn or changed before it was taken");
    end
    hold_q = !rst && lane.valid && !lane.ready;
    hold_beat_q = lane_beat();
  end

  // The logical layer takes nothing once the pins show the link down or in
  // Recovery, so the beat must be gone in that cycle.
  always @(posedge clk) begin
    if (!rst && (!link_up_pin || link_recovery_pin)) begin
      check(!lane.valid, $sformatf(
            "transmit beat presented with link_up %0b, link_recovery %0b",
            link_up_pin,
            link_recovery_pin
            ));
    end
  end

  function automatic dw_t lane_dw(input int k);
    return lane.data[32*k+:32];
  endfunction

  // Where the next packet must start, by the rules of the transmit stream
  task automatic check_placement();
    pkt_t next;
    int   total;
    bit   dense_ok;
    bit   required;
    if (!last_valid || rx_loose || expect_q.size() == 0) return;
    next = expect_q[0];
    total = model_lane_dws(next.data.size());
    dense_ok = (last_dw < 7) && !last_had_start && (total > 7 - last_dw);
    required = strict && dense_ok && next.id == last_id + 1 && ready_after.exists(last_id) &&
        ready_after[last_id];
    if (last_beat == rx_beat) begin
      joins++;
      check(dense_ok, $sformatf(
            "packet of %0d DWs joined a beat ending at DW %0d (start there %0b)",
            total,
            last_dw,
            last_had_start
            ));
      if (required) dense_checks++;
    end else if (required) begin
      dense_checks++;
      check(
          1'b0, $sformatf(
          "packet %0d of %0d DWs was ready but DWs %0d to 7 went idle", next.id, total, last_dw + 1
          ));
    end
  endtask

  task automatic note_end(input bit had_start, input int unsigned id);
    last_valid = !rx_resumed_end;
    last_beat = rx_beat;
    last_dw = lane.eop_dw;
    last_had_start = had_start;
    last_id = id;
  endtask

  always @(posedge clk) begin
    if (!rst && lane.valid && lane.ready) begin
      bit open_before;
      bit one_beat;
      bit in_kept;
      int last_k;
      open_before = rx_mid;
      one_beat = lane.sop && lane.eop && !open_before;
      in_kept = kept_pending;
      kept_pending = 1'b0;
      if (lane.sop) seen_sop_dw[lane.sop_dw] = 1'b1;
      if (lane.eop) seen_eop_dw[lane.eop_dw] = 1'b1;
      check(!lane.poison || lane.eop, "poison without an end");
      if (lane.sop && open_before) begin
        check(lane.eop && lane.sop_dw == lane.eop_dw + 3'd1, $sformatf(
              "start at DW %0d in a beat of an open packet that ends at DW %0d (eop %0b)",
              lane.sop_dw,
              lane.eop_dw,
              lane.eop
              ));
      end
      if (lane.eop && !open_before) begin
        check(lane.sop && lane.eop_dw >= lane.sop_dw, "end with no packet open");
      end
      if (lane.sop && !open_before && !rx_resumed) begin
        check(lane.sop_dw == 0, $sformatf("start at DW %0d behind idle DWs", lane.sop_dw));
      end

      // idle DWs are zero
      for (int k = 0; k < BeatDws; k++) begin
        bit owned;
        owned = (open_before && (!lane.eop || k <= lane.eop_dw))
            || (lane.sop && k >= lane.sop_dw && (!one_beat || k <= lane.eop_dw));
        if (!owned) check(lane_dw(k) == '0, $sformatf("idle DW %0d is not zero", k));
      end

      if (open_before) begin
        last_k = lane.eop ? int'(lane.eop_dw) : BeatDws - 1;
        for (int k = 0; k <= last_k; k++) rx_dws.push_back(lane_dw(k));
        if (in_kept) loose_from = rx_dws.size();
        if (lane.eop) begin
          rx_mid = 1'b0;
          finish_packet(lane.poison, in_kept);
          note_end(1'b0, last_id);
        end
      end
      if (lane.sop) begin
        check_placement();
        rx_dws.delete();
        rx_loose = in_kept;
        last_k   = one_beat ? int'(lane.eop_dw) : BeatDws - 1;
        for (int k = lane.sop_dw; k <= last_k; k++) rx_dws.push_back(lane_dw(k));
        if (in_kept) loose_from = rx_dws.size();
        if (one_beat) begin
          finish_packet(lane.poison, in_kept);
          note_end(1'b1, last_id);
        end else begin
          rx_mid = 1'b1;
        end
      end
      rx_resumed = 1'b0;
      rx_resumed_end = 1'b0;
      rx_beat++;
    end

    // A packet under way at a clear, or started in the beat that waits on
    // the lane, is completed with zeros and poisoned, unless that beat
    // holds its end.
    if (!rst && clear_act) begin
      kept_pending = lane.valid && !lane.ready;
      rx_loose = rx_mid;
      loose_from = rx_dws.size();
      last_valid = 1'b0;
    end
    if (!rst && (!link_up_pin || link_recovery_pin || !link.up || link.recovery)) begin
      last_valid = 1'b0;
    end
  end

  task automatic finish_packet(input logic poison, input bit in_kept);
    logic [31:0] header;
    pkt_t exp;
    int len;
    int header_len;
    header = rx_dws[0];
    header_len = (header[15:8] == 0) ? 256 : int'(header[15:8]);
    received++;
    check(header[7:0] == model_hec(header), $sformatf("HEC of header %08h", header));
    check(rx_dws.size() == model_lane_dws(header_len), $sformatf(
          "header length %0d sent as %0d DWs", header_len, rx_dws.size()));
    if (rx_loose) begin
      rx_loose = 1'b0;
      if (!in_kept) begin
        check(poison, "packet completed after a clear is not poisoned");
        for (int i = loose_from; i < rx_dws.size(); i++) begin
          check(rx_dws[i] == '0, $sformatf("DW %0d of a completion after a clear is not zero", i));
        end
      end
      return;
    end
    if (expect_q.size() == 0) begin
      check(1'b0, "unexpected packet on the lane");
      return;
    end
    exp = expect_q.pop_front();
    last_id = exp.id;
    len = exp.data.size();
    check(poison == exp.poison, $sformatf("poison %0b, expected %0b", poison, exp.poison));
    if (exp.hopid != 0) begin
      pending[exp.hopid]--;
      if (poison && hop_synced[exp.hopid]) model_add(exp.hopid, 1);
    end
    check(
        header[31:28] == exp.pdf && header[27] == exp.suppid && header[26:23] == 0
              && header[22:16] == exp.hopid && header[15:8] == 8'(len),
        $sformatf("header %08h for HopID %0d PDF %0h length %0d", header, exp.hopid, exp.pdf, len));
    check(rx_dws.size() == model_lane_dws(len), $sformatf(
          "length %0d sent as %0d lane DWs", len, rx_dws.size()));
    for (int i = 0; i < 4 * (rx_dws.size() - 1); i++) begin
      byte unsigned got;
      got = rx_dws[1+i/4][31-8*(i%4)-:8];
      check(got == ((i < len) ? exp.data[i] : 8'h00), $sformatf(
            "payload byte %0d of a %0d-byte packet (head DW %0b)", i, len, exp.head_form));
    end
  endtask

  task automatic wait_drained();
    int quiet;
    quiet = 0;
    while (quiet < 100) begin
      @(negedge clk);
      if (expect_q.size() == 0 && !lane.valid) quiet++;
      else quiet = 0;
    end
    check(empty, "empty low with every packet sent");
  endtask

  // An empty egress has returned all its room and shows nothing on the
  // lane. Room comes back a cycle after its beat leaves, and a beat arriving
  // now has already been taken off the room.
  always @(posedge clk) begin
    if (!rst && empty) begin
      check(
          room + int'(egr.valid) == RoomBeats && !lane.valid, $sformatf(
          "empty with room %0d, a beat arriving %0b and lane valid %0b", room, egr.valid, lane.valid
          ));
    end
  end

  // -----------------------------------------------------------------------
  // Link stand-in

  task automatic link_come_up();
    if (pin_lead) begin
      pin_up_early = 1'b1;
      @(negedge clk);
    end
    link.up = 1'b1;
    link.came_up = 1'b1;
    @(negedge clk);
    link.came_up = 1'b0;
  endtask

  task automatic link_go_down();
    if (pin_lead) begin
      pin_up_early = 1'b0;
      pin_recovery_early = 1'b0;
      @(negedge clk);
    end
    link.up = 1'b0;
    link.recovery = 1'b0;
    link.went_down = 1'b1;
    @(negedge clk);
    link.went_down = 1'b0;
    model_clear();
  endtask

  task automatic bring_up(input int allocation);
    int count_of[NumHopIds];
    int held_of [NumHopIds];
    for (int h = 0; h < NumHopIds; h++) begin
      count_of[h] = allocation;
      held_of[h]  = 0;
    end
    link_come_up();
    repeat (3) @(negedge clk);
    compare_credits("after link up");
    resync(count_of, held_of);
    compare_credits("after the first resync");
  endtask

  // -----------------------------------------------------------------------
  // Phases

  // Every payload length in both forms, so every start and end DW
  task automatic phase_frame();
    int order[$];
    for (int len = 1; len <= 2 * MaxPayloadBytes; len++) order.push_back(len);
    order.shuffle();
    foreach (order[i]) begin
      pkt_t p;
      p = random_pkt($urandom_range(NumHopIds - 1), (order[i] - 1) % MaxPayloadBytes + 1);
      p.head_form = (order[i] > MaxPayloadBytes);
      send_flow(p);
    end
    // a 256-byte packet followed directly by a 4-byte one, and HopID 0
    send_flow(random_pkt(5, 256));
    send_flow(random_pkt(5, 4));
    for (int i = 0; i < 20; i++) send_flow(random_pkt(0, $urandom_range(256, 1)));
    wait_drained();
    check(received == sent, $sformatf("%0d packets sent, %0d received", sent, received));
    // an idle lane takes each packet as it comes, so only ends cover every DW
    check_dw_coverage(ready_pct < 100);
  endtask

  task automatic check_dw_coverage(input bit starts);
    for (int k = 0; k < BeatDws; k++) begin
      if (starts) check(seen_sop_dw[k], $sformatf("no packet started at DW %0d", k));
      check(seen_eop_dw[k], $sformatf("no packet ended at DW %0d", k));
    end
  endtask

  // Back to back behind a slow lane: the output buffer stays full, so each
  // packet is ready in time and must be packed right behind the one before
  // it unless the beat already holds a start or it would end there too.
  task automatic phase_pack(input int min_len, input int max_len, input int count,
                            input int min_checks);
    int unsigned dws;
    int unsigned beats;
    int unsigned taken_before;
    ready_pct = 0;
    strict = 1'b1;
    fork
      begin
        for (int i = 0; i < count; i++) begin
          send_flow(random_pkt($urandom_range(4, 1), $urandom_range(max_len, min_len)));
        end
      end
      begin
        while (room > 0) @(negedge clk);
        ready_pct = 40 + $urandom_range(50);
      end
    join
    wait_drained();
    strict = 1'b0;
    check(dense_checks >= min_checks, $sformatf(
          "only %0d of %0d packets had their placement checked", dense_checks, count));
    $display("packing: %0d joins, %0d placements checked", joins, dense_checks);
    check_dw_coverage(1'b1);
  endtask

  // The packet open on the lane when Recovery starts is discarded there and
  // is no longer pending. The next start may sit behind idle DWs.
  int unsigned cuts = 0;

  function automatic void cut_open_packet();
    pkt_t p;
    if (!rx_mid) return;
    p = expect_q.pop_front();
    if (p.hopid != 0) pending[p.hopid]--;
    rx_mid = 1'b0;
    rx_dws.delete();
    rx_resumed = 1'b1;
    cuts++;
  endfunction

  // A beat kept through a clear and not yet taken is withdrawn for good
  task automatic enter_recovery();
    if (pin_lead) begin
      pin_recovery_early = 1'b1;
      @(negedge clk);
    end
    link.recovery = 1'b1;
    model_unsync();
    cut_open_packet();
    kept_pending = 1'b0;
  endtask

  task automatic end_recovery();
    if (pin_lead) begin
      pin_recovery_early = 1'b0;
      @(negedge clk);
    end
    link.recovery = 1'b0;
    link.resync   = 1'b1;
    @(negedge clk);
    link.resync = 1'b0;
  endtask

  task automatic leave_recovery(input int allocation);
    int count_of[NumHopIds];
    int held_of [NumHopIds];
    end_recovery();
    for (int h = 0; h < NumHopIds; h++) begin
      count_of[h] = allocation;
      held_of[h]  = 0;
    end
    resync(count_of, held_of);
  endtask

  // Sends packets of HopID h until a beat that ends one packet and starts
  // the next waits on the lane, and holds that beat there.
  bit sender_done;
  bit shared_found;

  task automatic reach_shared_beat(input int h);
    sender_done  = 1'b0;
    shared_found = 1'b0;
    stall_shared = 1'b1;
    fork
      begin
        for (int i = 0; i < 40 && !shared_found; i++) begin
          send_flow(random_pkt(h, $urandom_range(120, 20)));
        end
        sender_done = 1'b1;
      end
    join_none
    while (!shared_beat() && !sender_done) @(negedge clk);
    shared_found = 1'b1;
    check(shared_beat(), "no beat ended one packet and started the next");
  endtask

  // Recovery while the beat on the lane ends the open packet and starts the
  // next: the open one is cut and counted, the next goes out whole later.
  // Odd rounds leave the beat on the lane for a cycle first, so Recovery
  // withdraws a beat the logical layer has already seen.
  task automatic phase_recovery_shared();
    int count_before;
    int rounds;
    int unsigned cuts_before;
    ready_pct = 30;
    cuts_before = cuts;
    rounds = 0;
    for (int round = 0; round < 6; round++) begin
      reach_shared_beat(14);
      count_before = discard_count;
      if (round % 2 == 1) begin
        @(negedge clk);
        check(shared_beat(),
              "the held beat that ends one packet and starts the next left the lane");
      end
      enter_recovery();
      stall_shared = 1'b0;
      repeat ($urandom_range(12, 3)) @(negedge clk);
      check(discard_count == count_before + 1, "the cut packet is not counted once");
      wait fork;
      leave_recovery(30);
      compare_credits("after Recovery on a shared beat");
      wait_drained();
      probe(14, "HopID 14 after Recovery on a shared beat");
      rounds++;
    end
    check(cuts - cuts_before == rounds, $sformatf(
          "%0d cuts in %0d rounds", cuts - cuts_before, rounds));
  endtask

  // Link down while the beat on the lane ends one packet and starts the
  // next: both are dropped with the buffer and counted.
  task automatic phase_down_shared();
    int count_before;
    int lost;
    ready_pct = 30;
    reach_shared_beat(15);
    wait fork;
    count_before = discard_count;
    lost = expect_q.size();
    link_go_down();
    stall_shared = 1'b0;
    expect_q.delete();
    rx_mid = 1'b0;
    rx_dws.delete();
    repeat (60) @(negedge clk);
    check(!lane.valid, "lane valid with the link down");
    check(room == RoomBeats, $sformatf("room %0d after the drop", room));
    check(discard_count == count_before + lost, $sformatf(
          "%0d packets counted at link down, %0d lost", discard_count - count_before, lost));
    compare_credits("with the link down");
    bring_up(30);
    for (int i = 0; i < 10; i++) send_flow(random_pkt(15, $urandom_range(256, 1)));
    wait_drained();
    probe(15, "HopID 15 after link down on a shared beat");
  endtask

  // Back-to-back traffic with Recovery at random points, some of them on a
  // beat that ends one packet and starts the next, then the credit balance.
  task automatic phase_disturb();
    int count_before;
    int unsigned cuts_before;
    bit done;
    ready_pct = 70;
    wait_sync = 1'b1;
    count_before = discard_count;
    cuts_before = cuts;
    done = 1'b0;
    fork
      begin
        for (int i = 0; i < 300; i++)
        send_flow(random_pkt($urandom_range(6, 1), $urandom_range(256, 1)));
        done = 1'b1;
      end
      while (!done) begin
        repeat ($urandom_range(300, 60)) @(negedge clk);
        if (done) break;
        stall_shared = $urandom_range(1);
        while (!done && !(rx_mid && (!stall_shared || shared_beat()))) @(negedge clk);
        if (done) break;
        enter_recovery();
        stall_shared = 1'b0;
        repeat ($urandom_range(10, 2)) @(negedge clk);
        leave_recovery(12);
      end
    join
    stall_shared = 1'b0;
    wait_sync = 1'b0;
    wait_drained();
    check(discard_count == count_before + (cuts - cuts_before), $sformatf(
          "%0d discards counted for %0d cuts", discard_count - count_before, cuts - cuts_before));
    check(cuts > cuts_before, "no packet was cut");
    compare_credits("after Recovery under traffic");
    for (int h = 1; h <= 6; h++) probe(h, "after Recovery under traffic");
  endtask

  // Two ESE flows on the last shared credit: the crossbar decides at most
  // every two cycles and its debit comes a cycle after the decision, so the
  // shared count must fall in the debit's own cycle.
  task automatic phase_shared();
    int shared_before;
    ese[20] = 1'b1;
    ese[21] = 1'b1;
    send_rec(CrecSet, 20, 0, 0);
    send_rec(CrecSet, 21, 0, 0);
    repeat (3) @(negedge clk);
    shared_before = shared_free;
    while (shared_free > 1) debit(20);
    compare_credits("one shared credit left");
    debit(21);
    check(!egr.shared_ok, "shared_ok still high in the cycle after the last shared debit");
    compare_credits("shared pool used up");
    while (pending[20] > 0) refund(20);
    refund(21);
    compare_credits("shared pool refunded");
    check(shared_free == shared_before, "model pool not restored");
  endtask

  task automatic phase_credit();
    for (int h = 1; h < NumHopIds; h++) ese[h] = (h % 3 == 0);
    for (int step = 0; step < 3000; step++) begin
      int h;
      h = $urandom_range(12, 1);
      randcase
        4:
        if (credit[h] > 0 || (ese[h] && shared_free > 0)) begin
          debit(h);
          xbar_send(random_pkt(h, $urandom_range(64, 1)), 1'b1);
        end
        2: send_rec(CrecAdd, h, $urandom_range(3, 1), 0);
        1: send_rec(CrecSet, h, $urandom_range(20), 0);
        1:
        if (credit[h] > 0 || (ese[h] && shared_free > 0)) begin
          debit(h);
          refund(h);
        end
        1: begin
          // debit and refund of one HopID in the same cycle, with an ADD
          egr.debit_valid = 1'b1;
          egr.debit_hopid = hopid_t'(h);
          egr.refund_valid = 1'b1;
          egr.refund_hopid = hopid_t'(h);
          crec.valid = 1'b1;
          crec.rec = '{op: CrecAdd, hopid: hopid_t'(h), count: 8'd1, held: 8'd0};
          @(negedge clk);
          egr.debit_valid = 1'b0;
          egr.refund_valid = 1'b0;
          crec.valid = 1'b0;
          if (credit[h] <= 0) shared_free--;
          credit[h]--;
          model_add(h, 1);
          model_add(h, 1);
        end
      endcase
      if (step % 50 == 0) compare_credits($sformatf("credit step %0d", step));
    end
    wait_drained();
    compare_credits("end of the credit phase");
    for (int h = 1; h <= 12; h++) probe(h, "end of the credit phase");
  endtask

  // Packets held in the buffer through Recovery are pending, and the SYNC
  // charges them on top of what the partner holds.
  task automatic phase_sync();
    int count_of[NumHopIds];
    int held_of [NumHopIds];
    ready_pct = 0;
    for (int i = 0; i < 6; i++) send_flow(random_pkt(7, 40));
    for (int i = 0; i < 3; i++) send_flow(random_pkt(9, 200));
    repeat (20) @(negedge clk);
    link.recovery = 1'b1;
    model_unsync();
    repeat (10) @(negedge clk);
    compare_credits("in Recovery");
    link.recovery = 1'b0;
    link.resync   = 1'b1;
    @(negedge clk);
    link.resync = 1'b0;
    for (int h = 0; h < NumHopIds; h++) begin
      count_of[h] = 10 + h % 5;
      held_of[h]  = h % 3;
    end
    resync(count_of, held_of);
    compare_credits("after the resync with pending packets");
    probe(7, "HopID 7 after the resync");
    probe(9, "HopID 9 after the resync");
    ready_pct = 100;
    wait_drained();
    probe(7, "HopID 7 once drained");
    probe(9, "HopID 9 once drained");
  endtask

  task automatic phase_poison();
    int   count_before;
    pkt_t p;
    count_before = poison_count;
    for (int i = 0; i < 10; i++) begin
      p = random_pkt(11, $urandom_range(256, 1));
      p.poison = 1'b1;
      send_flow(p);
      send_flow(random_pkt(11, $urandom_range(256, 1)));
    end
    wait_drained();
    check(poison_count == count_before + 10, $sformatf(
          "%0d poisoned packets counted", poison_count - count_before));
    compare_credits("after poisoned packets");
    probe(11, "HopID 11 after poisoned packets");
  endtask

  // Everything not yet accepted by the link, a half-sent packet included,
  // is dropped and counted when the link goes down.
  task automatic phase_down();
    int count_before;
    int lost;
    ready_pct = 30;
    for (int i = 0; i < 8; i++)
      send_flow(random_pkt($urandom_range(20, 1), $urandom_range(256, 1)));
    wait (rx_mid == 1'b1);
    @(negedge clk);
    count_before = discard_count;
    lost = expect_q.size();
    link_go_down();
    expect_q.delete();
    rx_mid = 1'b0;
    rx_dws.delete();
    repeat (100) @(negedge clk);
    check(!lane.valid, "lane valid with the link down");
    check(room == RoomBeats, $sformatf("room %0d after the drop", room));
    check(discard_count == count_before + lost, $sformatf(
          "%0d packets counted at link down, %0d lost", discard_count - count_before, lost));
    compare_credits("with the link down");
    ready_pct = 100;
    bring_up(30);
    for (int i = 0; i < 20; i++) send_flow(random_pkt($urandom_range(20), $urandom_range(256, 1)));
    wait_drained();
  endtask

  // The rest of a half-sent packet is discarded when Recovery starts, and
  // it is no longer pending.
  task automatic phase_recovery();
    int count_of[NumHopIds];
    int held_of[NumHopIds];
    int count_before;
    ready_pct = 100;
    fork
      begin
        send_flow(random_pkt(13, 256));
        send_flow(random_pkt(13, 100));
      end
    join_none
    wait (rx_mid == 1'b1);
    @(negedge clk);
    count_before = discard_count;
    enter_recovery();
    repeat (30) @(negedge clk);
    check(discard_count == count_before + 1, "the cut packet is not counted once");
    wait fork;
    end_recovery();
    for (int h = 0; h < NumHopIds; h++) begin
      count_of[h] = 25;
      held_of[h]  = 0;
    end
    resync(count_of, held_of);
    compare_credits("after Recovery in mid-packet");
    probe(13, "HopID 13 after Recovery in mid-packet");
    wait_drained();
    probe(13, "HopID 13 once drained");
  endtask

  // Clear empties the buffer without counting, completes a half-sent
  // packet with a poisoned zero beat, and returns the credits to their
  // link-down values.
  task automatic phase_clear();
    int count_of [NumHopIds];
    int held_of  [NumHopIds];
    int discards;
    int poisons;
    ready_pct = 20;
    for (int i = 0; i < 6; i++) send_flow(random_pkt(17, $urandom_range(256, 100)));
    while (!rx_mid) @(negedge clk);
    discards = discard_count;
    pulse_clear();
    poisons   = poison_count;
    ready_pct = 100;
    repeat (40) @(negedge clk);
    check(!rx_mid && !rx_loose, "half-sent packet not completed after clear");
    check(discard_count == discards, "clear counted discards");
    check(poison_count == poisons, "the completion after clear counted as poisoned");
    check(room == RoomBeats, "room not restored by clear");
    // the credits are settled by the Link Recovery that follows
    link.recovery = 1'b1;
    model_unsync();
    repeat (5) @(negedge clk);
    link.recovery = 1'b0;
    for (int h = 0; h < NumHopIds; h++) begin
      count_of[h] = 12;
      held_of[h]  = 1;
    end
    resync(count_of, held_of);
    compare_credits("after clear and resync");
    probe(17, "HopID 17 after clear");
    send_flow(random_pkt(17, 64));
    wait_drained();
  endtask

  // A clear while the logical layer holds off a beat, at the first beat of a
  // packet or inside one. The beat stays on the lane until it is taken, and
  // the packet then ends with a poisoned zero beat unless that beat was its
  // last.
  task automatic phase_clear_hold(input bit mid_packet);
    int count_of [NumHopIds];
    int held_of  [NumHopIds];
    int discards;
    int poisons;
    ready_pct = mid_packet ? 100 : 0;
    fork
      for (int i = 0; i < 2; i++) send_flow(random_pkt(19, $urandom_range(224, 160)));
    join_none
    if (mid_packet) begin
      while (!rx_mid) @(negedge clk);
      ready_pct = 0;
    end
    wait fork;
    while (!(lane.valid && !lane.ready)) @(negedge clk);
    repeat ($urandom_range(3)) @(negedge clk);
    discards = discard_count;
    pulse_clear();
    poisons = poison_count;
    check(kept_pending, "no beat waiting on the lane at the clear");
    check(rx_mid || rx_loose || kept_pending, "no packet to complete after the clear");
    repeat (10) @(negedge clk);
    ready_pct = 100;
    repeat (40) @(negedge clk);
    check(!rx_mid && !rx_loose && !kept_pending, "packet not completed after the clear");
    check(discard_count == discards, "clear counted discards");
    check(poison_count == poisons, "the completion after clear counted as poisoned");
    check(room == RoomBeats, "room not restored by clear");
    link.recovery = 1'b1;
    model_unsync();
    repeat (5) @(negedge clk);
    link.recovery = 1'b0;
    for (int h = 0; h < NumHopIds; h++) begin
      count_of[h] = 9;
      held_of[h]  = 0;
    end
    resync(count_of, held_of);
    compare_credits("after clear with a beat held");
    probe(19, "HopID 19 after clear with a beat held");
    send_flow(random_pkt(19, 64));
    wait_drained();
  endtask

  // A clear while the first beat of a packet waits on the lane, and
  // Recovery before that beat is taken. The clear has written the packet
  // off, so it is dropped whole, and nothing is offered between Recovery and
  // SYNC_DONE. With one_beat the kept beat holds the whole packet.
  task automatic phase_clear_recovery(input bit one_beat);
    int count_of [NumHopIds];
    int held_of  [NumHopIds];
    int discards;
    int poisons;
    int offers;
    bit watching;
    ready_pct = 0;
    fork
      send_flow(random_pkt(19, one_beat ? $urandom_range(20, 1) : $urandom_range(224, 160)));
    join_none
    wait fork;
    while (!(lane.valid && !lane.ready)) @(negedge clk);
    repeat ($urandom_range(3)) @(negedge clk);
    discards = discard_count;
    pulse_clear();
    poisons = poison_count;
    check(kept_pending, "no beat waiting on the lane at the clear");
    check(lane.valid && lane.sop, "the beat kept at the clear holds no start");
    repeat ($urandom_range(3)) @(negedge clk);

    for (int h = 0; h < NumHopIds; h++) begin
      count_of[h] = 9;
      held_of[h]  = 0;
    end
    offers   = 0;
    watching = 1'b1;
    fork
      begin
        enter_recovery();
        ready_pct = 100;
        repeat (5) @(negedge clk);
        end_recovery();
        repeat (30) @(negedge clk);
        resync(count_of, held_of);
        repeat (10) @(negedge clk);
        watching = 1'b0;
      end
      while (watching) begin
        @(posedge clk);
        if (lane.valid) offers++;
      end
    join
    check(offers == 0, $sformatf("%0d beats offered from Recovery to SYNC_DONE", offers));
    check(discard_count == discards, "the dropped packet was counted as a discard");
    check(poison_count == poisons, "the dropped packet was counted as poisoned");
    check(room == RoomBeats, "room not restored by clear");
    compare_credits("after Recovery that withdrew a kept start");
    probe(19, "HopID 19 after Recovery that withdrew a kept start");
    send_flow(random_pkt(19, 64));
    wait_drained();
  endtask

  // A clear while the beat on the lane ends one packet and starts the next:
  // the beat stays, and the packet it starts is completed with zeros.
  task automatic phase_clear_shared();
    int count_of [NumHopIds];
    int held_of  [NumHopIds];
    int discards;
    int poisons;
    ready_pct = 30;
    reach_shared_beat(16);
    wait fork;
    // a beat first shown in the clear cycle is not kept, so let it be seen
    @(negedge clk);
    discards = discard_count;
    pulse_clear();
    stall_shared = 1'b0;
    poisons = poison_count;
    check(kept_pending, "no beat waiting on the lane at the clear");
    repeat (60) @(negedge clk);
    check(!rx_mid && !rx_loose && !kept_pending, "packet not completed after the clear");
    check(discard_count == discards, "clear counted discards");
    check(poison_count == poisons, "the completion after clear counted as poisoned");
    check(room == RoomBeats, "room not restored by clear");
    link.recovery = 1'b1;
    repeat (5) @(negedge clk);
    link.recovery = 1'b0;
    for (int h = 0; h < NumHopIds; h++) begin
      count_of[h] = 9;
      held_of[h]  = 0;
    end
    resync(count_of, held_of);
    compare_credits("after clear on a shared beat");
    probe(16, "HopID 16 after clear on a shared beat");
    send_flow(random_pkt(16, 64));
    wait_drained();
  endtask

  // Records out of sequence. SYNC counts only after SHARED_SET and once per
  // HopID, SYNC_DONE only once every HopID is synced, and ADD and SET only
  // for a synced HopID. A refund of a HopID that is not synced yet only
  // lowers its pending count.
  task automatic phase_sync_order();
    ready_pct = 100;
    wait_drained();

    // synced: a stray SYNC and SYNC_DONE change nothing
    send_rec(CrecSync, 30, 5, 0);
    send_rec(CrecSyncDone, 0, 0, 0);
    compare_credits("stray SYNC while synced");
    probe(30, "HopID 30 after a stray SYNC");

    // the tail of a sequence cut by Recovery
    debit(40);
    debit(40);
    link.recovery = 1'b1;
    model_unsync();
    repeat (5) @(negedge clk);
    link.recovery = 1'b0;
    send_rec(CrecSync, 41, 3, 0);
    send_rec(CrecSyncDone, 0, 0, 0);
    compare_credits("late SYNC and SYNC_DONE after Recovery");

    // a new sequence with records out of place
    send_rec(CrecSharedSet, 0, Pool, 0);
    refund(40);
    send_rec(CrecSet, 127, 5, 0);
    for (int h = 1; h < NumHopIds - 1; h++) begin
      send_rec(CrecSync, h, 8, 0);
      if (h == 40) begin
        send_rec(CrecAdd, 40, 2, 0);
        send_rec(CrecSync, 40, 20, 0);
      end
      if (h == 41) send_rec(CrecSet, 41, 12, 0);
    end
    send_rec(CrecSyncDone, 0, 0, 0);
    compare_credits("SYNC_DONE before the last SYNC");
    send_rec(CrecSync, 127, 8, 0);
    send_rec(CrecSyncDone, 0, 0, 0);
    check(synced, "model not synced at the end of the sequence");
    compare_credits("after the sequence out of order");
    probe(40, "HopID 40 after the sequence out of order");
    probe(41, "HopID 41 after the sequence out of order");
    probe(127, "HopID 127 after the sequence out of order");
    refund(40);
    compare_credits("refund after the sequence");
  endtask

  // Packets waiting through Recovery stay in the buffer until SYNC_DONE,
  // even with the logical layer ready, and a HopID 0 packet behind them
  // waits too. Recovery takes the sender out of the synced state at once.
  task automatic phase_resync_hold();
    int count_of[NumHopIds];
    int seen;
    ready_pct = 0;
    for (int i = 0; i < 3; i++) send_flow(random_pkt(7, $urandom_range(200, 1)));
    send_flow(random_pkt(0, 40));
    repeat (20) @(negedge clk);
    link.recovery = 1'b1;
    model_unsync();
    @(negedge clk);
    for (int h = 1; h < NumHopIds; h++)
      check(!egr.ded_ok[h], "ded_ok in the first cycle of Recovery");
    check(!egr.shared_ok, "shared_ok in the first cycle of Recovery");
    repeat (5) @(negedge clk);
    link.recovery = 1'b0;
    ready_pct = 100;
    seen = 0;
    repeat (30) begin
      @(negedge clk);
      seen += lane.valid;
    end
    compare_credits("after Recovery before SHARED_SET");
    for (int h = 0; h < NumHopIds; h++) count_of[h] = 6;
    fork
      begin
        send_rec(CrecSharedSet, 0, Pool, 0);
        for (int h = 1; h < NumHopIds; h++) send_rec(CrecSync, h, count_of[h], 0);
      end
      while (!synced) begin
        @(negedge clk);
        seen += lane.valid;
        if (syncing && hop_synced[NumHopIds-1]) break;
      end
    join
    repeat (3) @(negedge clk);
    seen += lane.valid;
    check(seen == 0, $sformatf("%0d beats offered between Recovery and SYNC_DONE", seen));
    check(expect_q.size() == 4, "packets left the buffer before SYNC_DONE");
    send_rec(CrecSyncDone, 0, 0, 0);
    wait_drained();
    compare_credits("after the held packets left");
    probe(7, "HopID 7 after the held packets left");
  endtask

  // A refund from the crossbar can come after a link drop for a debit made
  // before it. The drop has already cleared that credit, so the late refund
  // must leave the cleared state alone, and the next resync starts clean.
  task automatic phase_stale_refund();
    int count_of[NumHopIds];
    int held_of [NumHopIds];
    ready_pct = 100;
    probe(23, "HopID 23 before the drop");
    debit(23);
    debit(23);
    debit(24);
    link_go_down();
    repeat (2) @(negedge clk);
    stale_refund(23);
    repeat (5) @(negedge clk);
    link_come_up();
    stale_refund(23);
    stale_refund(24);
    repeat (3) @(negedge clk);
    compare_credits("late refunds after the link came back");
    for (int h = 0; h < NumHopIds; h++) begin
      count_of[h] = 6;
      held_of[h]  = (h == 24) ? 2 : 0;
    end
    resync(count_of, held_of);
    compare_credits("resync after late refunds");
    probe(23, "HopID 23 after late refunds");
    probe(24, "HopID 24 after late refunds");
    send_flow(random_pkt(23, 32));
    send_flow(random_pkt(24, 32));
    wait_drained();
    probe(23, "HopID 23 once drained");
  endtask

  // A SET lowers the allocation of a path with packets outstanding, so the
  // HopID runs into the shared pool and S falls below zero. From the SET on,
  // a crossbar acting on shared_ok must find no shared credit it could
  // spend, and S recovers only as the partner returns cells.
  task automatic phase_set_shrink();
    int loaded;
    int spenders;
    ready_pct = 100;
    ese[31]   = 1'b1;
    send_rec(CrecSet, 31, 0, 0);
    loaded = credit[30] - 2;
    for (int i = 0; i < loaded; i++) begin
      debit(30);
      xbar_send(random_pkt(30, $urandom_range(64, 1)), 1'b1);
    end
    spenders = 0;
    while (shared_free > 2) begin
      debit(31);
      xbar_send(random_pkt(31, $urandom_range(32, 1)), 1'b1);
      spenders++;
    end
    wait_drained();
    compare_credits("loaded path before the SET");

    send_rec(CrecSet, 30, alloc[30] - 5, 0);
    check(shared_free < 0, $sformatf("model shared count %0d after the SET", shared_free));
    for (int i = 0; i < 6; i++) begin
      check(!egr.shared_ok, $sformatf(
            "shared_ok high %0d cycles after a SET took the pool to %0d", i + 1, shared_free));
      // the crossbar spends what shared_ok offers, so a wrong offer also
      // reaches the checker
      if (egr.shared_ok) begin
        @(negedge clk);
        debit(31);
        refund(31);
      end else begin
        @(negedge clk);
      end
    end
    compare_credits("after the SET under load");

    send_rec(CrecAdd, 30, 3, 0);
    compare_credits("overdraft of the lowered path returned");
    check(egr.shared_ok, "shared_ok low once the pool is positive again");
    send_rec(CrecAdd, 30, loaded - 3, 0);
    send_rec(CrecAdd, 31, spenders, 0);
    compare_credits("every packet of the loaded path returned");
    probe(30, "HopID 30 after its allocation was lowered");
    probe(31, "HopID 31 after the pool came back");
  endtask

  // Two packets of a path with allocation 2 wait behind a low tx_ready when
  // the clear comes. The clear must leave the counters at their link-down
  // values and the sender unsynced, and after the resync a path set up
  // again on that HopID gets its whole allocation back.
  task automatic phase_clear_credits();
    int count_of[NumHopIds];
    int held_of [NumHopIds];
    ready_pct = 100;
    wait_drained();
    send_rec(CrecSet, 25, 2, 0);
    compare_credits("allocation 2 on HopID 25");
    ready_pct = 0;
    fork
      for (int i = 0; i < 2; i++) send_flow(random_pkt(25, $urandom_range(96, 8)));
    join_none
    wait fork;
    while (!(lane.valid && !lane.ready)) @(negedge clk);
    check(pending[25] == 2, $sformatf("model pending %0d before the clear", pending[25]));
    pulse_clear();
    check(credits_clear, "credits_clear low in the cycle after the clear");
    check(!synced && !dut.synced, "sender still synced after the clear");
    for (int h = 1; h < NumHopIds; h++)
      check(!egr.ded_ok[h], $sformatf("ded_ok[%0d] after the clear", h));
    check(!egr.shared_ok, "shared_ok after the clear");
    ready_pct = 100;
    repeat (40) @(negedge clk);
    compare_credits("after the clear");
    link.recovery = 1'b1;
    repeat (5) @(negedge clk);
    link.recovery = 1'b0;
    for (int h = 0; h < NumHopIds; h++) begin
      count_of[h] = (h == 25) ? 2 : 10;
      held_of[h]  = 0;
    end
    resync(count_of, held_of);
    compare_credits("after the clear and resync");
    probe(25, "HopID 25 after the clear");
    for (int i = 0; i < 4; i++) begin
      send_flow(random_pkt(25, $urandom_range(64, 1)));
      send_rec(CrecAdd, 25, 1, 0);
    end
    wait_drained();
    compare_credits("traffic on HopID 25 after the clear");
  endtask

  // HopID 33 has ESE clear and one dedicated credit, with one shared credit
  // left in the pool. A SET lowering its allocation to 0 is applied in the
  // cycle the crossbar decides, which must not see the old credit. The
  // crossbar stand-in debits a cycle after a decision, as the crossbar does.
  task automatic phase_set_ded_race();
    bit offered;
    ready_pct = 100;
    wait_drained();
    ese[33] = 1'b0;
    ese[34] = 1'b1;
    send_rec(CrecSet, 34, 0, 0);
    send_rec(CrecSet, 33, 1, 0);
    repeat (3) @(negedge clk);
    while (shared_free > 1) begin
      debit(34);
      @(negedge clk);
    end
    compare_credits("one dedicated and one shared credit");

    crec.valid = 1'b1;
    crec.rec   = '{op: CrecSet, hopid: hopid_t'(33), count: 8'(0), held: 8'(0)};
    @(negedge clk);
    crec.valid = 1'b0;
    credit[33] += 0 - alloc[33];
    alloc[33]   = 0;
    shared_free = Pool;
    for (int i = 1; i < NumHopIds; i++) shared_free -= overdraft(credit[i]);
    offered = egr.ded_ok[33];
    check(!offered, "ded_ok of HopID 33 high in the cycle its SET to 0 is applied");
    @(negedge clk);
    if (offered) debit(33);
    compare_credits("after the SET raced a decision");

    while (pending[34] > 0) refund(34);
    if (offered) refund(33);
    send_rec(CrecSet, 33, 3, 0);
    compare_credits("HopID 33 given back its credits");
    probe(33, "HopID 33 after the race");
  endtask

  // The crossbar decides at most every second cycle and presents its debit
  // in the cycle after the decision. Deciding that way, a HopID must take
  // exactly its credits, the dedicated ones first with ded_last on the last
  // of them, then as many shared ones as the pool holds.
  task automatic pace_debits(input int h, input bit shared, input string where);
    int n;
    int lasts;
    int expect_n;
    int last_at;
    expect_n = (credit[h] > 0) ? credit[h] : 0;
    if (shared && shared_free > 0) expect_n += shared_free;
    last_at = (credit[h] > 0) ? credit[h] : 0;
    n = 0;
    lasts = 0;
    while (n < 300) begin
      bit offered;
      offered = egr.ded_ok[h] || (shared && egr.shared_ok);
      check(
          egr.ded_ok[h] == (synced && credit[h] > 0), $sformatf(
          "%s: ded_ok[%0d] %0b at a decision, model credit %0d", where, h, egr.ded_ok[h], credit[h]
          ));
      check(egr.ded_last[h] == (synced && credit[h] == 1), $sformatf(
            "%s: ded_last[%0d] %0b at a decision, model credit %0d",
            where,
            h,
            egr.ded_last[h],
            credit[h]
            ));
      if (shared) begin
        check(egr.shared_ok == (synced && shared_free > 0), $sformatf(
              "%s: shared_ok %0b at a decision, model shared count %0d",
              where,
              egr.shared_ok,
              shared_free
              ));
      end
      if (!offered) break;
      if (egr.ded_last[h]) begin
        lasts++;
        check(n + 1 == last_at, $sformatf(
              "%s: ded_last on debit %0d of %0d dedicated", where, n + 1, last_at));
      end
      @(negedge clk);
      debit(h);
      n++;
    end
    check(n == expect_n, $sformatf(
          "%s: HopID %0d took %0d paced debits, model %0d", where, h, n, expect_n));
    check(lasts == ((last_at > 0) ? 1 : 0), $sformatf("%s: ded_last seen %0d times", where, lasts));
  endtask

  task automatic phase_pace();
    ready_pct = 100;
    wait_drained();
    ese[36] = 1'b1;
    send_rec(CrecSet, 35, 5, 0);
    send_rec(CrecSet, 36, 2, 0);
    compare_credits("before paced debits");
    pace_debits(35, 1'b0, "dedicated only");
    compare_credits("HopID 35 used up");
    pace_debits(36, 1'b1, "dedicated then shared");
    compare_credits("HopID 36 and the pool used up");
    while (pending[35] > 0) refund(35);
    while (pending[36] > 0) refund(36);
    compare_credits("paced debits refunded");
    pace_debits(35, 1'b0, "dedicated again");
    while (pending[35] > 0) refund(35);
    send_rec(CrecSet, 35, 1, 0);
    compare_credits("allocation 1");
    pace_debits(35, 1'b0, "a single credit");
    while (pending[35] > 0) refund(35);
    compare_credits("end of paced debits");
  endtask

  // A SYNC that leaves a HopID overdrawn takes the overdraft from the
  // shared count. Packets of HopID 44 wait behind a low tx_ready through
  // Recovery, the partner holds two more cells, and a small pool leaves two
  // shared credits, which HopID 45 spends one debit at a time.
  task automatic phase_sync_overdraft();
    int count_of[NumHopIds];
    int held_of[NumHopIds];
    int small_pool;
    bit ese_before;
    ready_pct = 100;
    wait_drained();
    ready_pct = 0;
    for (int i = 0; i < 4; i++) send_flow(random_pkt(44, 40));
    repeat (20) @(negedge clk);
    enter_recovery();
    repeat (10) @(negedge clk);
    compare_credits("in Recovery with HopID 44 pending");
    end_recovery();

    // HopID 44: allocation 1, held 2, so c = 1 - (2 + pending)
    for (int h = 0; h < NumHopIds; h++) begin
      count_of[h] = 8 + pending[h];
      held_of[h]  = 0;
    end
    count_of[44] = 1;
    held_of[44]  = 2;
    count_of[45] = pending[45];
    check(pending[44] == 4, $sformatf("model pending %0d of HopID 44", pending[44]));
    small_pool = (held_of[44] + pending[44] - count_of[44]) + 2;
    send_rec(CrecSharedSet, 0, small_pool, 0);
    for (int h = 1; h < NumHopIds; h++) send_rec(CrecSync, h, count_of[h], held_of[h]);
    send_rec(CrecSyncDone, 0, 0, 0);
    check(synced, "model not synced after the sequence");
    check(credit[44] == -5, $sformatf("model credit %0d of HopID 44", credit[44]));
    check(shared_free == 2, $sformatf("model shared count %0d after the SYNC", shared_free));
    compare_credits("after a SYNC that overdraws HopID 44");

    // spend the shared count: shared_ok falls exactly when it reaches zero
    ese_before = ese[45];
    ese[45] = 1'b1;
    while (shared_free > 0) begin
      check(egr.shared_ok, $sformatf("shared_ok low with model shared count %0d", shared_free));
      debit(45);
      check(egr.shared_ok == (shared_free > 0), $sformatf(
            "shared_ok %0b in the cycle after a shared debit, model shared count %0d",
            egr.shared_ok,
            shared_free
            ));
      @(negedge clk);
    end
    compare_credits("shared count spent after the overdrawing SYNC");

    // drain, give everything back and resynchronize to the usual state
    ready_pct = 100;
    wait_drained();
    compare_credits("HopID 44 drained");
    while (pending[45] > 0) refund(45);
    compare_credits("HopID 45 refunded");
    send_rec(CrecAdd, 44, held_of[44] + 4 - count_of[44], 0);
    compare_credits("HopID 44 returned");
    ese[45] = ese_before;
    enter_recovery();
    repeat (5) @(negedge clk);
    leave_recovery(40);
    compare_credits("after the resync that ends the overdraft phase");
  endtask

  // Two packets of ESE HopID 60 on its one cell, the second decided on the
  // pool in the first Recovery cycle. Its debit is applied once the sender
  // has left synced, it waits in the egress and stays pending, and SYNC
  // charges both packets.
  task automatic phase_recovery_decision();
    int count_of[NumHopIds];
    int held_of[NumHopIds];
    bit ese_before;
    ready_pct = 100;
    wait_drained();
    ese_before = ese[60];
    ese[60] = 1'b1;
    send_rec(CrecSet, 60, 1, 0);
    compare_credits("HopID 60 granted one cell");
    check(credit[60] == 1 && pending[60] == 0, $sformatf(
          "model credit %0d, pending %0d of HopID 60", credit[60], pending[60]));

    check(egr.ded_ok[60], "HopID 60 not offered its dedicated cell");
    debit(60);
    @(negedge clk);
    enter_recovery();
    check(egr.shared_ok, "shared_ok low in the first Recovery cycle");
    @(negedge clk);
    debit(60);

    for (int h = 0; h < NumHopIds; h++) begin
      count_of[h] = 40;
      held_of[h]  = 0;
    end
    count_of[60] = 1;
    fork
      begin
        xbar_send(random_pkt(60, 200), 1'b1);
        xbar_send(random_pkt(60, 200), 1'b1);
      end
      begin
        repeat (4) @(negedge clk);
        check(!lane.valid, "a beat on the lane in Recovery");
        end_recovery();
        resync(count_of, held_of);
      end
    join
    check(credit[60] == -1, $sformatf("model credit %0d of HopID 60 after SYNC", credit[60]));
    compare_credits("after the resync with two packets of HopID 60 pending");
    wait_drained();
    check(pending[60] == 0, "model still has HopID 60 pending");
    compare_credits("HopID 60 drained with the partner keeping its cells");
    ese[60] = ese_before;
  endtask

  // The partner's SHARED_SET in the first cycle the pin shows the link up,
  // while the link unit's copy is still low, opens the resync. HopID 50 is
  // then granted two cells, and both its packets must leave.
  task automatic phase_first_record();
    int received_before;
    int cycles;
    bit pin_lead_before;
    ready_pct = 100;
    wait_drained();
    link_go_down();
    repeat (10) @(negedge clk);
    pin_lead_before = pin_lead;
    pin_up_early = 1'b0;
    pin_recovery_early = 1'b0;
    pin_lead = 1'b1;

    fork
      link_come_up();
      begin
        send_rec(CrecSharedSet, 0, Pool, 0);
        check(link.up, "the link unit's copy not up after the first pin cycle");
      end
    join
    for (int h = 1; h < NumHopIds; h++) send_rec(CrecSync, h, (h == 50) ? 2 : 0, 0);
    send_rec(CrecSyncDone, 0, 0, 0);
    check(synced && credit[50] == 2, $sformatf(
          "model synced %0b, credit %0d of HopID 50", synced, credit[50]));
    compare_credits("after a resync opened in the first cycle of link up");

    received_before = received;
    for (int i = 0; i < 2; i++) send_flow(random_pkt(50, $urandom_range(256, 1)));
    cycles = 0;
    while ((expect_q.size() != 0 || lane.valid) && cycles < 2000) begin
      @(negedge clk);
      cycles++;
    end
    check(received == received_before + 2, $sformatf(
          "%0d of 2 packets of HopID 50 left", received - received_before));
    compare_credits("HopID 50 used up");

    // packets still held would keep the final drain waiting
    if (expect_q.size() != 0) begin
      link_go_down();
      expect_q.delete();
      repeat (10) @(negedge clk);
      bring_up(40);
    end
    pin_lead = pin_lead_before;
  endtask

  initial begin
    string test;
    if (!$value$plusargs("test=%s", test)) test = "all";
    if ($test$plusargs("backpressure")) ready_pct = 50;
    pin_lead = $test$plusargs("pins");
    model_clear();
    for (int h = 0; h < NumHopIds; h++) ese[h] = 1'b0;

    repeat (5) @(negedge clk);
    rst = 1'b0;
    @(negedge clk);
    compare_credits("after reset");
    bring_up(40);

    if (test == "frame" || test == "all") phase_frame();
    if (test == "shared" || test == "all") phase_shared();
    if (test == "credit" || test == "all") phase_credit();
    if (test == "sync" || test == "all") phase_sync();
    if (test == "poison" || test == "all") phase_poison();
    if (test == "down" || test == "all") phase_down();
    if (test == "recovery" || test == "all") phase_recovery();
    if (test == "clear" || test == "all") phase_clear();
    if (test == "stale_refund" || test == "all") phase_stale_refund();
    if (test == "sync_order" || test == "all") phase_sync_order();
    if (test == "resync_hold" || test == "all") phase_resync_hold();
    if (test == "set_shrink" || test == "all") phase_set_shrink();
    if (test == "clear_hold_first" || test == "all") phase_clear_hold(1'b0);
    if (test == "clear_hold_inside" || test == "all") phase_clear_hold(1'b1);
    if (test == "clear_credits" || test == "all") phase_clear_credits();
    if (test == "set_ded_race" || test == "all") phase_set_ded_race();
    if (test == "pace" || test == "all") phase_pace();
    if (test == "pack" || test == "all") phase_pack(64, 256, 400, 150);
    if (test == "pack_small" || test == "all") phase_pack(1, 80, 400, 20);
    if (test == "recovery_shared" || test == "all") phase_recovery_shared();
    if (test == "down_shared" || test == "all") phase_down_shared();
    if (test == "disturb" || test == "all") phase_disturb();
    if (test == "clear_shared" || test == "all") phase_clear_shared();
    if (test == "clear_recovery" || test == "all") phase_clear_recovery(1'b0);
    if (test == "clear_recovery_one" || test == "all") phase_clear_recovery(1'b1);
    if (test == "sync_overdraft" || test == "all") phase_sync_overdraft();
    if (test == "recovery_decision" || test == "all") phase_recovery_decision();
    if (test == "first_record" || test == "all") phase_first_record();

    wait_drained();
    $display("checks %0d errors %0d, %0d packets sent, %0d received", checks, errors, sent,
             received);
    if (checks > 0 && errors == 0) $display("TEST PASSED (%0d checks)", checks);
    else $display("TEST FAILED (%0d checks, %0d errors)", checks, errors);
    $finish;
  end

endmodule
