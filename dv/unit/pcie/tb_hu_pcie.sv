// Testbench of the PCIe adapter against hu_pcie_ref_pkg
module tb_hu_pcie #(
    parameter hu_build_pkg::build_e Build = hu_build_pkg::BuildHost,
    parameter int unsigned Adp = 8
);
  import hu_pkg::*;
  import hu_own_pkg::*;
  import hu_build_pkg::*;
  import hu_pcie_ref_pkg::*;

  // Device adapter 8 is the Upstream adapter, toward the dock's switch
  localparam bit Upstream = (Build == BuildDevice) && (Adp == 8);
  localparam int unsigned RoomBeats = tx_buf_beats(Build, Adp);
  localparam int unsigned PathOutAdp = Upstream ? 1 : 3;
  localparam int unsigned PathOutHopId = 21;
  localparam int unsigned PathInHopId = 37;
  localparam int unsigned CounterSet = 5;
  localparam hopid_t AdpHopId = 7'd8;
  localparam int unsigned Watchdog = 3_000_000;

  localparam int ThroughputWindow = 20_000;
  localparam real ThroughputTarget = 17.8;

  // Changes of PE, entry 8 or the port settle within this many cycles
  localparam int unsigned SettleCycles = 8;

  // sts may be 2 cycles old, and tunnel_up follows within 2 cycles plus the
  // lookup of entry 8. Both count from the first edge that sees a change.
  localparam int unsigned StsStill = 1;
  localparam int unsigned TunnelStill = 2;

  // A PERST state change goes out within this many cycles with the store
  // always ready
  localparam int unsigned PerstLag = 16;

  logic clk = 1'b0;
  logic rst = 1'b1;
  logic clear = 1'b0;
  logic sleep = 1'b0;
  logic empty;
  pcie_ctl_t ctl;
  pcie_sts_t sts;
  logic [NumAdp-1:0] adp_up;

  hu_pcie_if pcie ();
  hu_lookup_if lookup ();
  hu_enq_if enq ();
  hu_egr_if egr ();
  hu_cnt_if cnt ();

  hu_pcie #(
      .Build(Build),
      .Adp  (Adp)
  ) dut (
      .clk   (clk),
      .rst   (rst),
      .clear (clear),
      .port  (pcie),
      .lookup(lookup),
      .enq   (enq),
      .egr   (egr),
      .ctl   (ctl),
      .sts   (sts),
      .adp_up(adp_up),
      .sleep (sleep),
      .empty (empty),
      .cnt   (cnt)
  );

  always #1 clk = !clk;

  pcie_tx_model tx;
  pcie_rx_model rx;
  pcie_tx_model far;  // the far end's transmitter, which feeds the receive side

  int unsigned  checks = 0;
  int unsigned  errors = 0;
  int unsigned  items = 0;  // packets, ordered sets and levels matched against the model
  int unsigned  cycle = 0;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > Watchdog) $fatal(1, "watchdog: no end after %0d cycles", cycle);
  end

  task automatic check(input bit ok, input string what);
    checks++;
    if (!ok) begin
      errors++;
      $error("cycle %0d: %s", cycle, what);
      if (errors >= 50) $fatal(1, "stopping after %0d errors", errors);
    end
  endtask

  // Byte k of a beat sits at bits 32(k/4)+31-8(k%4)
  function automatic beat_t pack(input bytes_t q, input int first, input bit garbage);
    beat_t b;
    b = '0;
    for (int k = 0; k < BeatBytes; k++) begin
      byte unsigned v;
      v = (first + k < q.size()) ? q[first+k] : (garbage ? 8'($urandom) : 8'h00);
      b[32*(k/4)+31-8*(k%4)-:8] = v;
    end
    return b;
  endfunction

  function automatic byte unsigned beat_byte(input beat_t b, input int k);
    return b[32*(k/4)+31-8*(k%4)-:8];
  endfunction

  function automatic bytes_t random_bytes(input int n);
    bytes_t q;
    for (int i = 0; i < n; i++) q.push_back(8'($urandom));
    return q;
  endfunction

  function automatic port_pkt_t tlp(input int n);
    port_pkt_t p;
    p.kind = KindTlp;
    p.len = n;
    p.data = random_bytes(n);
    p.nullify = 1'b0;
    return p;
  endfunction

  function automatic port_pkt_t dllp(input int n);
    port_pkt_t p;
    p = tlp(n);
    p.kind = KindDllp;
    return p;
  endfunction

  // -------------------------------------------------------------------------
  // Path table: entry 8 answers a cycle after the request

  path_entry_t path_entry;

  always_ff @(posedge clk) begin
    lookup.valid <= lookup.req;
    lookup.entry <= (lookup.hopid == AdpHopId) ? path_entry : '0;
  end

  always @(posedge clk) begin
    if (!rst && !(lookup.req && lookup.hopid == AdpHopId)) check(1'b0, "entry 8 not read");
  end

  function automatic bit active();
    return ctl.pe && path_entry.dw1.valid;
  endfunction

  // -------------------------------------------------------------------------
  // Port model, transmit side: packets with random gaps inside a TLP

  int unsigned gap_pct = 0;
  bit port_took = 1'b0;
  bit port_busy = 1'b0;

  always @(posedge clk) port_took <= pcie.in_valid && pcie.in_ready;

  task automatic port_idle();
    pcie.in_valid = 1'b0;
    pcie.in_sop = 1'b0;
    pcie.in_eop = 1'b0;
    pcie.in_nullify = 1'b0;
  endtask

  function automatic int port_beats(input port_pkt_t p);
    int beats;
    beats = (p.data.size() + BeatBytes - 1) / BeatBytes;
    return (beats == 0) ? 1 : beats;
  endfunction

  // Drive beats first to last of a packet as it is, after the caller has
  // told the model
  task automatic port_drive(input port_pkt_t p, input int first = 0, input int last = -1);
    int beats;
    beats = port_beats(p);
    if (last < 0) last = beats - 1;
    port_busy = 1'b1;
    for (int b = first; b <= last; b++) begin
      if (b > first && p.kind == KindTlp) begin
        while ($urandom_range(
            99
        ) < gap_pct) begin
          pcie.in_valid = 1'b0;
          @(negedge clk);
        end
      end
      pcie.in_valid = 1'b1;
      pcie.in_sop = (b == 0);
      pcie.in_eop = (b == beats - 1);
      pcie.in_kind = p.kind;
      pcie.in_len = 13'(p.len);
      pcie.in_data = pack(p.data, b * BeatBytes, 1'b1);
      pcie.in_last = (b == beats - 1) ? 5'((p.data.size() + BeatBytes - 1) % BeatBytes) : 5'(
          $urandom);
      pcie.in_nullify = (b == beats - 1) && p.nullify;
      @(negedge clk);
      while (!port_took) @(negedge clk);
    end
    port_idle();
    port_busy = 1'b0;
  endtask

  // Tunneled packets the adapter must enqueue, by kind: TLP and DLLP
  // segments in one order, ordered sets in another and 2h in a third. An
  // ordered set and an idle change one cycle apart may leave in either
  // order. PERST packets are checked by their own rules below.
  tun_pkt_t data_q[$];
  tun_pkt_t link_q[$];
  tun_pkt_t ei_tx_q[$];
  bit ei_queued = 1'b0;  // level of the last 2h expected

  // Items the model expects from what the test sent, and items matched
  int unsigned expected_items = 0;

  function automatic int rx_pending();
    return rx.port_q.size() + rx.os_q.size() + rx.ei_q.size() + rx.perst_q.size();
  endfunction

  task automatic port_send(input port_pkt_t p);
    int queued;
    queued = data_q.size();
    if (active()) tx.packet(p, data_q);
    else tx.dropped(p);
    expected_items += data_q.size() - queued;
    port_drive(p);
  endtask

  bit os_took = 1'b0;

  always @(posedge clk) os_took <= pcie.os_in_valid && pcie.os_in_ready;

  task automatic os_send(input bit [127:0] set);
    if (active()) begin
      link_q.push_back(ord_set(set));
      expected_items++;
    end
    pcie.os_in_valid = 1'b1;
    pcie.os_in_data  = set;
    @(negedge clk);
    while (!os_took) @(negedge clk);
    pcie.os_in_valid = 1'b0;
  endtask

  // A level that changes back before its 2h is queued may give no 2h, so
  // the next change waits until the store has taken this one
  task automatic ei_in_set(input bit idle);
    bit sent;
    sent = active() && idle != ei_queued;
    if (sent) begin
      ei_tx_q.push_back(tx.ei(idle));
      expected_items++;
      ei_queued = idle;
    end
    pcie.ei_in = idle;
    @(negedge clk);
    for (int i = 0; sent && ei_tx_q.size() > 0 && i < 10_000; i++) @(negedge clk);
  endtask

  // -------------------------------------------------------------------------
  // Packet store model on enq

  int unsigned enq_ready_pct = 100;
  tun_pkt_t enq_cur;
  int enq_len;
  int unsigned enq_seen = 0;
  int unsigned enq_bytes = 0;  // data link layer bytes in 3h and 4h packets
  int unsigned enq_sets = 0;
  bit enq_mid = 1'b0;
  bit store_full_seen = 1'b0;
  int enq_sop_cycle = 0;
  int last_3h_cycle = 0;  // first beat of the last 3h taken by the store
  bit enq_order[$];  // 1 for a control packet, 0 for a segment, as the store took them

  always @(posedge clk) enq.ready <= !rst && ($urandom_range(99) < enq_ready_pct);

  always @(posedge clk) begin
    if (!rst && pcie.in_valid && !pcie.in_ready) store_full_seen <= 1'b1;
  end

  function automatic string tun_text(input tun_pkt_t t);
    return $sformatf("PDF %0h length %0d first DW %08h", t.pdf, t.data.size(), first_dw(t.data));
  endfunction

  task automatic enq_match(ref tun_pkt_t q[$], input tun_pkt_t got, input string where);
    tun_pkt_t exp;
    if (q.size() == 0) begin
      check(1'b0, $sformatf("unexpected %s tunneled packet %s", where, tun_text(got)));
      return;
    end
    exp = q.pop_front();
    items++;
    check(exp.pdf == got.pdf && exp.data == got.data, $sformatf(
          "%s tunneled packet %0d: %s, expected %s", where, enq_seen, tun_text(got), tun_text(exp)
          ));
  endtask

  always @(posedge clk) begin
    if (rst || clear) begin
      enq_mid = 1'b0;
    end else if (enq.valid && enq.ready) begin
      if (enq.sop) begin
        enq_sop_cycle = cycle;
        check(!enq_mid, "tunneled packet starts inside another");
        enq_mid = 1'b1;
        enq_cur.pdf = enq.desc.pdf;
        enq_cur.data.delete();
        enq_cur.poison = 1'b0;
        enq_len = enq.desc.len;
        if (enq.desc.head_valid) begin
          for (int k = 0; k < 4; k++) begin
            if (enq_cur.data.size() < enq_len) enq_cur.data.push_back(enq.desc.head[31-8*k-:8]);
            else check(enq.desc.head[31-8*k-:8] == 8'h00, "head DW byte past the length not zero");
          end
        end
        check(
            enq.desc.out_adp == adp_t'(path_entry.dw0.out_adapter)
              && enq.desc.out_hopid == path_entry.dw0.out_hopid
              && enq.desc.in_adp == adp_t'(Adp) && enq.desc.in_hopid == AdpHopId
              && !enq.desc.suppid,
            $sformatf("tunneled packet descriptor %p", enq.desc));
      end else begin
        check(enq_mid, "enq beat outside a packet");
      end
      for (int k = 0; k < BeatBytes; k++) begin
        if (enq_cur.data.size() < enq_len) enq_cur.data.push_back(beat_byte(enq.data, k));
        else check(beat_byte(enq.data, k) == 8'h00, "padding past the tunneled length not zero");
      end
      check(!enq.poison, "tunneled packet poisoned by the adapter");
      if (enq.eop) begin
        enq_mid = 1'b0;
        check(enq_cur.data.size() == enq_len, "tunneled packet has fewer beats than its length");
        enq_order.push_back(!(enq_cur.pdf inside {PdfTlp, PdfNext, PdfEdb}));
        unique case (enq_cur.pdf)
          PdfTlp, PdfNext, PdfEdb: begin
            if (enq_cur.pdf == PdfTlp) last_3h_cycle = enq_sop_cycle;
            if (enq_cur.pdf != PdfEdb) enq_bytes += enq_cur.data.size() - 4;
            enq_match(data_q, enq_cur, "data");
          end
          PdfOrdSet: enq_match(link_q, enq_cur, "ordered set");
          PdfEi: ei_packet(enq_cur);
          PdfPerstOn, PdfPerstOff: begin
            check(!Upstream, "PERST packet from an Upstream adapter");
            check(enq_cur.data.size() == 4 && first_dw(enq_cur.data) == 32'h0, $sformatf(
                  "PERST packet %s", tun_text(enq_cur)));
            perst_packet(enq_cur.pdf == PdfPerstOn);
          end
          default: check(1'b0, $sformatf("tunneled packet of unknown PDF: %s", tun_text(enq_cur)));
        endcase
        enq_seen++;
      end
    end
  end

  // Counter set of entry 8: one count per tunneled packet the store takes
  always @(posedge clk) begin
    if (!rst && cnt.set_valid) begin
      check(cnt.set_id == 11'(CounterSet) && cnt.set_kind == SetPackets, $sformatf(
            "counter set event id %0d kind %0d", cnt.set_id, cnt.set_kind));
      enq_sets++;
    end
  end

  // -------------------------------------------------------------------------
  // Crossbar model on egr: beats only into the room the adapter returned

  int room = RoomBeats;
  bit room_empty_seen = 1'b0;
  int room_low = RoomBeats;  // least room left after a beat was sent
  int unsigned room_waits = 0;  // cycles a beat waited for room
  int unsigned head_pct = 30;
  int unsigned xbar_gap_pct = 0;
  logic xbar_clear = 1'b0;

  initial begin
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
  end

  // The crossbar registers the clear like the adapter does
  always @(posedge clk) xbar_clear <= clear;

  always @(posedge clk) begin
    if (rst || xbar_clear) room = RoomBeats;
    else if (egr.room_ret) room++;
    if (!rst) check(room <= int'(RoomBeats), "room returned beyond the output buffer");
  end

  task automatic xbar_drive(input tun_pkt_t t);
    int beats;
    bit head_form;
    int first;
    beat_t head_beat;
    head_beat = pack(t.data, 0, 1'b0);
    head_form = $urandom_range(99) < head_pct;
    first = head_form ? 4 : 0;
    beats = head_form ?
        int'(pkt_beats(len_t'(t.data.size()), 1'b1)) : (t.data.size() + BeatBytes - 1) / BeatBytes;
    for (int b = 0; b < beats; b++) begin
      while (room == 0 || $urandom_range(
          99
      ) < xbar_gap_pct) begin
        if (room == 0) begin
          room_empty_seen = 1'b1;
          room_waits++;
        end
        egr.valid = 1'b0;
        @(negedge clk);
      end
      room--;
      if (room < room_low) room_low = room;
      egr.valid = 1'b1;
      egr.sop = (b == 0);
      egr.eop = (b == beats - 1);
      egr.data = pack(t.data, first + b * BeatBytes, 1'b0);
      egr.poison = t.poison && (b == beats - 1);
      egr.desc = '0;
      egr.desc.head_valid = head_form;
      egr.desc.head = head_form ? head_beat[31:0] : '0;
      egr.desc.pdf = t.pdf;
      egr.desc.len = len_t'(t.data.size());
      egr.desc.in_adp = adp_t'(PathOutAdp);
      egr.desc.in_hopid = hopid_t'(PathInHopId);
      egr.desc.out_adp = adp_t'(Adp);
      egr.desc.out_hopid = AdpHopId;
      @(negedge clk);
    end
    egr.valid = 1'b0;
    egr.sop = 1'b0;
    egr.eop = 1'b0;
    egr.poison = 1'b0;
  endtask

  // The port stops while its link is down and, at an Upstream adapter, while
  // PERST# is asserted. When either begins the model ends the port packet
  // that is open.
  bit port_stopped = 1'b1;

  function automatic void follow_port_stop();
    bit now;
    int queued;
    now = !rx.link_up || (Upstream && rx.perst);
    if (now && !port_stopped) begin
      queued = data_q.size();
      tx.stop(active(), data_q);
      expected_items += data_q.size() - queued;
    end
    port_stopped = now;
  endfunction

  task automatic xbar_send(input tun_pkt_t t);
    int queued;
    queued = rx_pending();
    rx.receive(t);
    follow_port_stop();
    expected_items += rx_pending() - queued;
    xbar_drive(t);
  endtask

  // A port packet through the far end's segmentation into the receive side
  task automatic rx_send(input port_pkt_t p);
    tun_pkt_t segs[$];
    far.packet(p, segs);
    foreach (segs[i]) xbar_send(segs[i]);
  endtask

  // -------------------------------------------------------------------------
  // Port model, receive side: no ready, so it only collects and checks

  bytes_t out_cur;
  bit out_mid = 1'b0;
  bit out_cur_kind;
  int out_cur_len;
  int unsigned out_seen = 0;
  int unsigned out_bytes = 0;
  int unsigned nullified_seen = 0;
  int out_sop_cycle = 0;

  function automatic bit prefix_ok(input bytes_t got, input port_exp_t e);
    if (got.size() < e.min_bytes || got.size() > e.max_bytes) return 1'b0;
    for (int i = 0; i < got.size(); i++) if (got[i] != e.data[i]) return 1'b0;
    return 1'b1;
  endfunction

  task automatic out_match(input bit nullify, input bit maybe_extra);
    port_exp_t e;
    bit ok;
    if (rx.port_q.size() == 0) begin
      check(1'b0, $sformatf(
            "unexpected port packet kind %0d len %0d, %0d bytes, nullify %0b",
            out_cur_kind,
            out_cur_len,
            out_cur.size(),
            nullify
            ));
      return;
    end
    e = rx.port_q.pop_front();
    items++;
    if (!e.nullify) begin
      ok = !nullify && out_cur_kind == e.kind && out_cur_len == e.len && out_cur == e.data;
    end else begin
      bytes_t shorter;
      shorter = out_cur;
      if (maybe_extra) void'(shorter.pop_back());
      ok = nullify && out_cur_kind == e.kind && out_cur_len == e.len &&
          (prefix_ok(out_cur, e) || (maybe_extra && prefix_ok(shorter, e)));
    end
    check(ok, $sformatf(
          "port packet %0d: kind %0d len %0d, %0d bytes, nullify %0b; expected kind %0d len %0d, %0d to %0d bytes, nullify %0b",
          out_seen,
          out_cur_kind,
          out_cur_len,
          out_cur.size(),
          nullify,
          e.kind,
          e.len,
          e.min_bytes,
          e.max_bytes,
          e.nullify
          ));
  endtask

  always @(posedge clk) begin
    if (rst) begin
      out_mid = 1'b0;
    end else if (pcie.out_valid) begin
      if (pcie.out_sop) begin
        out_sop_cycle = cycle;
        check(!out_mid, "port packet starts inside another");
        out_mid = 1'b1;
        out_cur.delete();
        out_cur_kind = pcie.out_kind;
        out_cur_len  = pcie.out_len;
      end else begin
        check(out_mid, "port beat outside a packet");
      end
      if (!pcie.out_eop) begin
        for (int k = 0; k < BeatBytes; k++) out_cur.push_back(beat_byte(pcie.out_data, k));
        out_bytes += BeatBytes;
      end else begin
        bit maybe_extra;
        // A nullify end beat with last 0 and zero data is either one byte
        // or the extra end beat that follows full beats
        maybe_extra = pcie.out_nullify && pcie.out_last == 0 && pcie.out_data == '0
            && out_cur.size() % BeatBytes == 0;
        for (int k = 0; k <= int'(pcie.out_last); k++)
        out_cur.push_back(beat_byte(pcie.out_data, k));
        out_bytes += int'(pcie.out_last) + 1;
        check(!pcie.out_nullify || out_cur_kind == KindTlp, "DLLP nullified");
        if (pcie.out_nullify) nullified_seen++;
        out_match(pcie.out_nullify, maybe_extra);
        out_mid = 1'b0;
        out_seen++;
      end
    end
  end

  // ordered sets, electrical idle and PERST# from the receive side
  always @(posedge clk) begin
    if (!rst && pcie.os_out_valid) begin
      if (rx.os_q.size() == 0) begin
        check(1'b0, $sformatf("unexpected ordered set %032h", pcie.os_out_data));
      end else begin
        bit [127:0] exp;
        exp = rx.os_q.pop_front();
        items++;
        check(pcie.os_out_data == exp, $sformatf(
              "ordered set %032h, expected %032h", pcie.os_out_data, exp));
      end
    end
  end

  logic ei_out_q = 1'b1;
  logic perst_n_out_q = 1'b0;

  always @(posedge clk) begin
    if (rst) begin
      ei_out_q <= 1'b1;
      perst_n_out_q <= !Upstream;
    end else begin
      ei_out_q <= pcie.ei_out;
      perst_n_out_q <= pcie.perst_n_out;
      if (pcie.ei_out !== ei_out_q) begin
        if (rx.ei_q.size() == 0) begin
          check(1'b0, $sformatf("ei_out changed to %0b unexpectedly", pcie.ei_out));
        end else begin
          items++;
          check(pcie.ei_out === rx.ei_q.pop_front(), "ei_out changed the wrong way");
        end
      end
      if (!Upstream) begin
        if (pcie.perst_n_out !== 1'b1) check(1'b0, "perst_n_out low at a Downstream adapter");
      end else if (pcie.perst_n_out !== perst_n_out_q) begin
        if (rx.perst_q.size() == 0) begin
          check(1'b0, $sformatf("perst_n_out changed to %0b unexpectedly", pcie.perst_n_out));
        end else begin
          items++;
          check(pcie.perst_n_out === !rx.perst_q.pop_front(), "perst_n_out changed the wrong way");
        end
      end
    end
  end

  // Reset values in the first cycle after reset
  always @(negedge rst) begin
    check(empty === 1'b1, "empty low in the first cycle after reset");
    @(posedge clk);
    check(pcie.ei_out === 1'b1, "ei_out not 1 after reset");
    check(pcie.perst_n_out === !Upstream, "perst_n_out wrong after reset");
  end

  // -------------------------------------------------------------------------
  // Status outputs once their inputs are still

  logic [63:0] inputs_now;
  logic [63:0] inputs_was = '0;
  int unsigned still = 0;

  assign inputs_now = {
    ctl,
    path_entry.dw1.valid,
    path_entry.dw0.out_adapter,
    adp_up,
    pcie.ltssm,
    pcie.link_up,
    pcie.ei_in,
    pcie.ei_out,
    pcie.perst_n_in,
    pcie.perst_n_out,
    sleep,
    clear,
    rst
  };

  always @(posedge clk) begin
    if (inputs_now !== inputs_was) still <= 0;
    else if (still < 1000) still <= still + 1;
    inputs_was <= inputs_now;
  end

  always @(posedge clk) begin
    if (!rst && still >= TunnelStill && inputs_now === inputs_was) begin
      bit up;
      up = ctl.pe && path_entry.dw1.valid && adp_up[path_entry.dw0.out_adapter];
      check(pcie.tunnel_up === up, $sformatf("tunnel_up %0b, expected %0b", pcie.tunnel_up, up));
    end
    if (!rst && still >= StsStill && inputs_now === inputs_was) begin
      check(
          sts.ltssm === pcie.ltssm && sts.link_up === pcie.link_up
            && sts.tx_ei === pcie.ei_in && sts.rx_ei === pcie.ei_out,
          $sformatf(
          "sts %p with ltssm %0d link_up %0b ei_in %0b ei_out %0b",
          sts,
          pcie.ltssm,
          pcie.link_up,
          pcie.ei_in,
          pcie.ei_out
          ));
      if (Upstream) check(sts.perst === !pcie.perst_n_out, "sts.perst does not follow PERST#");
    end
  end

  // -------------------------------------------------------------------------
  // PERST packets of a Downstream adapter. Each one carries the state of the
  // last PerstLag cycles, and a change goes out within PerstLag cycles while
  // the adapter is active. The state repeats every PerstPeriod cycles, exact
  // when nothing else is sent. Under traffic a due repeat may wait behind two
  // segments, so it must leave before the store has been ready for
  // PerstLateReady more cycles. The previous one may have waited as long at
  // the store after the adapter queued it, so the gap seen here may be that
  // much shorter.

  localparam int unsigned PerstLateReady = PerstLag + 2 * MaxIntBeats;

  bit perst_state;
  bit perst_was;
  int perst_change_cycle = 0;
  int perst_due = -1;
  bit perst_exact = 1'b0;
  int unsigned perst_repeats = 0;
  int unsigned perst_changes = 0;
  int unsigned perst_late = 0;
  int last_perst_cycle = -1;
  bit active_was = 1'b0;

  assign perst_state = !pcie.perst_n_in || ctl.rst;

  always @(posedge clk) begin
    if (rst || Upstream) begin
      perst_due  = -1;
      active_was = 1'b0;
      perst_was  = perst_state;
      perst_late = 0;
    end else begin
      if (active() && (perst_state != perst_was || !active_was)) begin
        perst_change_cycle = cycle;
        perst_due = cycle + ((enq_ready_pct == 100) ? PerstLag : 20 * PerstLag);
      end
      active_was = active();
      perst_was  = perst_state;
      if (perst_due >= 0 && cycle > perst_due) begin
        check(1'b0, $sformatf(
              "PERST state %0b not sent since cycle %0d", perst_state, perst_change_cycle));
        perst_due = -1;
      end
      if (!active()) perst_late = 0;
      else if (last_perst_cycle >= 0 && cycle - last_perst_cycle > PerstPeriod && enq.ready)
        perst_late++;
      if (perst_late == PerstLateReady + 1)
        check(1'b0, $sformatf("PERST repeat overdue since cycle %0d", last_perst_cycle + PerstPeriod
              ));
    end
  end

  bit last_perst_repeat = 1'b0;

  task automatic perst_packet(input bit value);
    bit recent;
    recent = (cycle - perst_change_cycle) <= int'(PerstLag);
    check(value == perst_state || recent, $sformatf(
          "PERST packet says %0b, state is %0b", value, perst_state));
    check(active() || recent, "PERST packet while the adapter is not active");
    items++;
    if (value == perst_state && perst_due >= 0) begin
      perst_due = -1;
      perst_changes++;
      last_perst_repeat = 1'b0;
    end else if (last_perst_cycle > perst_change_cycle) begin
      // the first repeat after a change may run from the change or its packet
      if (perst_exact && last_perst_repeat)
        check(cycle - last_perst_cycle == PerstPeriod, $sformatf(
              "PERST repeated after %0d cycles", cycle - last_perst_cycle));
      else
        check(cycle - last_perst_cycle + PerstLateReady >= PerstPeriod, $sformatf(
              "PERST repeated after %0d cycles", cycle - last_perst_cycle));
      perst_repeats++;
      last_perst_repeat = 1'b1;
    end
    last_perst_cycle = cycle;
    perst_late = 0;
  endtask

  // -------------------------------------------------------------------------
  // 2h packets. Expected ones come in order, and between them the adapter
  // repeats the level it sent last, on the same period and with the same
  // slack as PERST.

  int last_ei_cycle = -1;
  bit ei_sent_level = 1'b1;
  int unsigned ei_repeats = 0;
  int unsigned ei_late = 0;

  always @(posedge clk) begin
    if (rst) begin
      ei_late = 0;
      last_ei_cycle = -1;
    end else begin
      if (!active()) ei_late = 0;
      else if (last_ei_cycle >= 0 && cycle - last_ei_cycle > PerstPeriod && enq.ready) ei_late++;
      if (ei_late == PerstLateReady + 1)
        check(1'b0, $sformatf("2h repeat overdue since cycle %0d", last_ei_cycle + PerstPeriod));
    end
  end

  task automatic ei_packet(input tun_pkt_t got);
    bit [31:0] dw;
    dw = first_dw(got.data);
    if (ei_tx_q.size() > 0 && ei_tx_q[0].data == got.data) begin
      enq_match(ei_tx_q, got, "electrical idle");
    end else begin
      check(got.data.size() == 4 && dw == {31'h0, ei_sent_level}, $sformatf(
            "unexpected electrical idle tunneled packet %s, last level sent %0b",
            tun_text(
                got
            ),
            ei_sent_level
            ));
      check(last_ei_cycle >= 0 && cycle - last_ei_cycle + PerstLateReady >= PerstPeriod, $sformatf(
            "2h repeated after %0d cycles", cycle - last_ei_cycle));
      ei_repeats++;
    end
    ei_sent_level = dw[0];
    last_ei_cycle = cycle;
    ei_late = 0;
  endtask

  // -------------------------------------------------------------------------
  // Counters

  int unsigned cnt_seen[NumErrCnt];
  int clear_quiet = 0;

  initial foreach (cnt_seen[i]) cnt_seen[i] = 0;

  // Counts owed at a clear are dropped with the counters
  always @(posedge clk) begin
    if (clear) clear_quiet <= 4;
    else if (clear_quiet > 0) clear_quiet <= clear_quiet - 1;
    if (!rst && !clear && clear_quiet == 0) begin
      for (int i = 0; i < NumErrCnt; i++) cnt_seen[i] += cnt.err_inc[i];
    end
  end

  task automatic check_counts(input string where);
    for (int i = 0; i < NumErrCnt; i++) begin
      int unsigned expected;
      expected = tx.count[i] + rx.count[i];
      check(cnt_seen[i] == expected, $sformatf(
            "%s: counter %0d is %0d, expected %0d", where, i, cnt_seen[i], expected));
    end
  endtask

  // -------------------------------------------------------------------------
  // Idle and empty

  // Control packets may be queued in Sleep, so only the data
  // packets and port beats count
  always @(negedge clk) begin
    if (!rst && (pcie.out_valid || (enq.valid && enq.desc.pdf inside {PdfTlp, PdfNext, PdfEdb}))) begin
      if (empty) check(1'b0, "empty while a port beat or data packet is valid");
    end
  end

  function automatic bit drained();
    return data_q.size() == 0 && link_q.size() == 0 && ei_tx_q.size() == 0 && rx.port_q.size() == 0
        && rx.os_q.size() == 0 && rx.ei_q.size() == 0 && rx.perst_q.size() == 0
        && !enq.valid && !pcie.out_valid && !port_busy && room == int'(RoomBeats)
        && !egr.valid;
  endfunction

  bit count_sets = 1'b1;

  // Wait until everything sent has come out, then check the counters
  // expect_empty 1 wants empty high once drained and 0 wants it low
  task automatic wait_idle(input string where, input int expect_empty = 1);
    int quiet;
    int waited;
    quiet  = 0;
    waited = 0;
    while (quiet < 40 && waited < 40_000) begin
      @(negedge clk);
      waited++;
      if (drained()) quiet++;
      else quiet = 0;
    end
    check(quiet >= 40, $sformatf(
          "%s: not drained: %0d data and %0d link packets, %0d port packets, %0d ordered sets, %0d levels still expected, room %0d",
          where,
          data_q.size(),
          link_q.size() + ei_tx_q.size(),
          rx.port_q.size(),
          rx.os_q.size(),
          rx.ei_q.size() + rx.perst_q.size(),
          room
          ));
    if (expect_empty == 1) check(empty, $sformatf("%s: empty low once drained", where));
    if (expect_empty == 0) check(!empty, $sformatf("%s: empty high in the middle of a TLP", where));
    check_counts(where);
    check(enq_sets == (path_entry.dw1.ce ? enq_seen : 0) || !count_sets, $sformatf(
          "%s: %0d counter set events for %0d tunneled packets", where, enq_sets, enq_seen));
    data_q.delete();
    link_q.delete();
    ei_tx_q.delete();
    rx.port_q.delete();
  endtask

  // A 2h with the level of ei_in goes out when the adapter becomes active

  task automatic activation(input bit was);
    if (!was && active()) begin
      ei_tx_q.push_back(tx.ei(pcie.ei_in));
      expected_items++;
      ei_queued = pcie.ei_in;
    end
  endtask

  task automatic set_pe(input bit enable);
    bit was;
    was = active();
    ctl.pe = enable;
    rx.set_pe(enable);
    follow_port_stop();
    activation(was);
    repeat (SettleCycles) @(negedge clk);
  endtask

  task automatic set_entry_valid(input bit valid);
    bit was;
    was = active();
    if (!valid && ctl.pe && path_entry.dw1.valid && adp_up[path_entry.dw0.out_adapter])
      rx.tunnel_down();
    path_entry.dw1.valid = valid;
    activation(was);
    repeat (SettleCycles) @(negedge clk);
  endtask

  task automatic set_out_link(input bit up);
    if (!up && ctl.pe && path_entry.dw1.valid) rx.tunnel_down();
    adp_up[path_entry.dw0.out_adapter] = up;
    repeat (SettleCycles) @(negedge clk);
  endtask

  task automatic set_link_up(input bit up);
    pcie.link_up = up;
    rx.set_link_up(up);
    follow_port_stop();
    @(negedge clk);
  endtask

  task automatic set_sleep(input bit asleep);
    sleep = asleep;
    rx.set_sleep(asleep);
    follow_port_stop();
    @(negedge clk);
  endtask

  `include "tb_hu_pcie_tests.svh"

  initial begin
    string test;
    if (!$value$plusargs("test=%s", test)) test = "random";
    void'($value$plusargs("gap_pct=%d", gap_pct));
    void'($value$plusargs("head_pct=%d", head_pct));
    void'($value$plusargs("enq_ready_pct=%d", enq_ready_pct));
    void'($value$plusargs("xbar_gap_pct=%d", xbar_gap_pct));

    tx = new();
    rx = new(Upstream);
    far = new();

    ctl = '0;
    adp_up = '0;
    adp_up[PathOutAdp] = 1'b1;
    path_entry = '0;
    path_entry.dw0.out_adapter = adp_field_t'(PathOutAdp);
    path_entry.dw0.out_hopid = hopid_t'(PathOutHopId);
    path_entry.dw1.valid = 1'b1;
    path_entry.dw1.ce = 1'b1;
    path_entry.dw1.counter_id = 11'(CounterSet);
    port_idle();
    pcie.in_kind = 1'b0;
    pcie.in_len = '0;
    pcie.in_data = '0;
    pcie.in_last = '0;
    pcie.os_in_valid = 1'b0;
    pcie.os_in_data = '0;
    pcie.ei_in = 1'b0;
    pcie.ltssm = 5'd0;
    pcie.link_up = 1'b0;
    pcie.perst_n_in = 1'b1;

    repeat (5) @(negedge clk);
    if (test == "first") begin
      test_first();
    end else begin
      rst = 1'b0;
      repeat (4) @(negedge clk);
      set_link_up(1'b1);
      pcie.ltssm = 5'd17;
      set_pe(1'b1);
      // an Upstream adapter holds PERST# until the far end releases it
      if (Upstream) begin
        xbar_send(far.perst(1'b0));
        wait_idle("PERST release");
      end
    end

    unique case (test)
      "first": ;
      "lengths_tx": test_lengths_tx();
      "lengths_rx": test_lengths_rx();
      "nullify_tx": test_nullify_tx();
      "nullify_rx": test_nullify_rx();
      "nullify_seg0_beat": test_nullify_seg0_beat();
      "dllp_short_open": test_dllp_short_open();
      "clear_port_mid": test_clear_port_mid();
      "clear_port_stream": test_clear_port_stream();
      "count_backlog": test_count_backlog();
      "port_stop": test_port_stop();
      "bad_tx": test_bad_tx();
      "errors_rx": test_errors_rx();
      "dllp_after_nullify": test_dllp_after_nullify();
      "cut": test_cut();
      "link_down": test_link_down();
      "perst": test_perst();
      "os_ei": test_os_ei();
      "random": test_random();
      "throughput": test_throughput();
      "clear": test_clear();
      "reset": test_reset();
      "tag_hold": test_tag_hold();
      "os_stream": test_os_stream();
      default: check(1'b0, $sformatf("no test %s", test));
    endcase

    wait_idle("end");
    check(expected_items > 0 && items >= expected_items, $sformatf(
          "%0d items matched against the model for %0d sent", items, expected_items));
    $display(
        "checks %0d errors %0d items %0d: %0d tunneled packets, %0d port packets (%0d nullified)",
        checks, errors, items, enq_seen, out_seen, nullified_seen);
    if (checks > 0 && errors == 0) $display("TEST PASSED (%0d checks)", checks);
    else $display("TEST FAILED (%0d checks, %0d errors)", checks, errors);
    $finish;
  end

endmodule
