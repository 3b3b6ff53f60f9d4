// Testbench of the lane egress: framing, HEC and the credit protocol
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
    hopid_t     hopid;
    logic [3:0] pdf;
    logic       suppid;
    bytes_t     data;
    logic       poison;
  } pkt_t;

  logic clk = 1'b0;
  logic rst = 1'b1;
  logic clear = 1'b0;

  hu_egr_if egr ();
  hu_lane_tx_if lane ();
  hu_crec_if crec ();
  hu_link_if link ();
  hu_cnt_if cnt ();
  logic empty;
  logic credits_clear;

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

  task automatic send_rec(input crec_op_e op, input int h, input int count, input int held);
    crec.valid = 1'b1;
    crec.rec   = '{op: op, hopid: hopid_t'(h), count: 8'(count), held: 8'(held)};
    @(negedge clk);
    crec.valid = 1'b0;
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

  always @(posedge clk) begin
    if (rst || clear) room = RoomBeats;
    else if (egr.room_ret) room++;
    if (!rst) check(room <= RoomBeats, "room returned beyond the output buffer");
  end

  function automatic pkt_t random_pkt(input int h, input int len);
    pkt_t p;
    p.hopid = hopid_t'(h);
    p.pdf = 4'($urandom);
    p.suppid = 1'($urandom);
    p.poison = 1'b0;
    for (int i = 0; i < len; i++) p.data.push_back(byte'($urandom));
    return p;
  endfunction

  // Sends a packet the crossbar has already decided on; with short set, the
  // last beats stay zero and the packet is poisoned, as a short packet is.
  task automatic xbar_send(input pkt_t p, input bit expect_out);
    int beats;
    beats = (p.data.size() + BeatBytes - 1) / BeatBytes;
    if (expect_out) expect_q.push_back(p);
    for (int b = 0; b < beats; b++) begin
      while (room == 0 || $urandom_range(
          7
      ) == 0) begin
        egr.valid = 1'b0;
        @(negedge clk);
      end
      room--;
      egr.valid = 1'b1;
      egr.sop = (b == 0);
      egr.eop = (b == beats - 1);
      egr.data = pack(p.data, b * BeatBytes);
      egr.poison = p.poison && (b == beats - 1);
      egr.desc = '{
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
      while (!(credit[h] > 0 || (ese[h] && shared_free > 0))) send_rec(CrecAdd, h, 1, 0);
      debit(h);
    end
    xbar_send(p, 1'b1);
  endtask

  // -----------------------------------------------------------------------
  // Logical layer stand-in

  pkt_t rx_cur;
  int rx_dws;
  bit rx_mid = 1'b0;
  bit rx_cut = 1'b0;
  bit rx_held = 1'b0;
  logic [260:0] held_beat;
  bit hold_q = 1'b0;
  logic [260:0] hold_beat_q;
  int unsigned received = 0;
  int unsigned discard_count = 0;
  int unsigned poison_count = 0;

  always @(posedge clk) begin
    lane.ready <= !rst && ($urandom_range(99) < ready_pct);
  end

  always @(posedge clk) begin
    if (!rst) begin
      discard_count += cnt.err_inc[ErrLinkDiscard];
      poison_count += cnt.err_inc[ErrPoisoned];
    end
  end

  function automatic logic [260:0] lane_beat();
    return {lane.sop, lane.eop, lane.poison, lane.dws, lane.data};
  endfunction

  // A beat on the lane stays, unchanged, until it is taken, unless the link
  // goes down or enters Recovery in that cycle.
  always @(posedge clk) begin
    if (!rst && hold_q && link.up && !link.recovery) begin
      check(lane.valid && lane_beat() == hold_beat_q,
            "transmit beat withdrawn or changed before it was taken");
    end
    hold_q = !rst && lane.valid && !lane.ready;
    hold_beat_q = lane_beat();
  end

  always @(posedge clk) begin
    if (!rst && lane.valid && lane.ready) begin
      check(lane.dws >= 1 && lane.dws <= 8, "dws out of range");
      check(lane.eop || lane.dws == 8, "beat count_before the last is not full");
      if (lane.sop) begin
        check(!rx_mid, "packet starts inside another");
        rx_mid = 1'b1;
        rx_cur.data.delete();
        rx_dws = 0;
      end else begin
        check(rx_mid, "beat outside a packet");
      end
      for (int k = 0; k < 4 * int'(lane.dws); k++) rx_cur.data.push_back(beat_byte(lane.data, k));
      for (int k = 4 * int'(lane.dws); k < BeatBytes; k++) begin
        check(beat_byte(lane.data, k) == 0, "byte past the valid DWs is not zero");
      end
      if (lane.eop) begin
        rx_mid = 1'b0;
        if (rx_cut) begin
          rx_cut = 1'b0;
          check(
              (lane.poison && lane.data == '0 && !lane.sop) || (rx_held && lane_beat() == held_beat),
              "packet cut by clear does not end with a poisoned zero beat or its kept beat");
          rx_held = 1'b0;
        end else begin
          finish_packet(lane.poison);
        end
      end
    end

    // A packet under way after the clear, or whose beat waits on the lane,
    // must be completed.
    if (!rst && clear) begin
      rx_held = lane.valid && !lane.ready;
      held_beat = lane_beat();
      rx_cut = rx_mid || rx_held;
    end
  end

  task automatic finish_packet(input logic poison);
    logic [31:0] header;
    pkt_t exp;
    int len;
    header = {rx_cur.data[0], rx_cur.data[1], rx_cur.data[2], rx_cur.data[3]};
    received++;
    if (expect_q.size() == 0) begin
      check(1'b0, "unexpected packet on the lane");
      return;
    end
    exp = expect_q.pop_front();
    len = exp.data.size();
    check(poison == exp.poison, $sformatf("poison %0b, expected %0b", poison, exp.poison));
    if (exp.hopid != 0) begin
      pending[exp.hopid]--;
      if (poison && hop_synced[exp.hopid]) model_add(exp.hopid, 1);
    end
    if (exp.poison) return;
    check(
        header[31:28] == exp.pdf && header[27] == exp.suppid && header[26:23] == 0
              && header[22:16] == exp.hopid && header[15:8] == 8'(len),
        $sformatf("header %08h for HopID %0d PDF %0h length %0d", header, exp.hopid, exp.pdf, len));
    check(header[7:0] == model_hec(header), $sformatf("HEC of header %08h", header));
    check(rx_cur.data.size() == 4 + 4 * ((len + 3) / 4), $sformatf(
          "length %0d sent as %0d lane bytes", len, rx_cur.data.size()));
    for (int i = 0; i < rx_cur.data.size() - 4; i++) begin
      check(rx_cur.data[4+i] == ((i < len) ? exp.data[i] : 8'h00), $sformatf(
            "payload byte %0d of a %0d-byte packet", i, len));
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
    link.up = 1'b1;
    link.came_up = 1'b1;
    @(negedge clk);
    link.came_up = 1'b0;
  endtask

  task automatic link_go_down();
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

  task automatic phase_frame();
    int order[$];
    for (int len = 1; len <= MaxPayloadBytes; len++) order.push_back(len);
    order.shuffle();
    foreach (order[i]) send_flow(random_pkt($urandom_range(NumHopIds - 1), order[i]));
    // a 256-byte packet followed directly by a 4-byte one, and HopID 0
    send_flow(random_pkt(5, 256));
    send_flow(random_pkt(5, 4));
    for (int i = 0; i < 20; i++) send_flow(random_pkt(0, $urandom_range(256, 1)));
    wait_drained();
    check(received == sent, $sformatf("%0d packets sent, %0d received", sent, received));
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
    link.recovery = 1'b1;
    model_unsync();
    count_before = discard_count;
    void'(expect_q.pop_front());
    pending[13]--;
    rx_mid = 1'b0;
    repeat (30) @(negedge clk);
    check(discard_count == count_before + 1, "the cut packet is not counted once");
    wait fork;
    link.recovery = 1'b0;
    link.resync   = 1'b1;
    @(negedge clk);
    link.resync = 1'b0;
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
    clear = 1'b1;
    @(negedge clk);
    clear = 1'b0;
    expect_q.delete();
    model_clear();
    poisons   = poison_count;
    ready_pct = 100;
    repeat (40) @(negedge clk);
    check(!rx_cut && !rx_mid, "half-sent packet not completed after clear");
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
    clear = 1'b1;
    @(negedge clk);
    clear = 1'b0;
    expect_q.delete();
    model_clear();
    poisons = poison_count;
    check(rx_held, "no beat waiting on the lane at the clear");
    check(rx_cut == 1'b1, "no packet to complete after the clear");
    repeat (10) @(negedge clk);
    ready_pct = 100;
    repeat (40) @(negedge clk);
    check(!rx_cut && !rx_mid, "packet not completed after the clear");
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
    clear = 1'b1;
    @(negedge clk);
    clear = 1'b0;
    expect_q.delete();
    model_clear();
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

  initial begin
    string test;
    if (!$value$plusargs("test=%s", test)) test = "all";
    if ($test$plusargs("backpressure")) ready_pct = 50;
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

    wait_drained();
    $display("checks %0d errors %0d, %0d packets sent, %0d received", checks, errors, sent,
             received);
    if (checks > 0 && errors == 0) $display("TEST PASSED (%0d checks)", checks);
    else $display("TEST FAILED (%0d checks, %0d errors)", checks, errors);
    $finish;
  end

endmodule
