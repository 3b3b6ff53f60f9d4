// Testbench of the USB3 adapter with its own segmentation model
module tb_hu_usb3;
  import hu_pkg::*;
  import hu_own_pkg::*;
  import hu_build_pkg::*;

  localparam int unsigned Adp = 6;
  localparam int unsigned RoomBeats = ProtoTxBufBeats;
  localparam int unsigned PathOutAdp = 3;
  localparam int unsigned PathOutHopId = 12;
  localparam int unsigned Watchdog = 2_000_000;

  typedef byte unsigned bytes_t[$];

  typedef struct {
    logic [3:0] kind;
    bytes_t     data;
    bit         poison;
  } item_t;

  localparam int unsigned MaxDataBytes = 1044;

  logic clk = 1'b0;
  logic rst = 1'b1;
  logic clear = 1'b0;
  adp_ctl_t ctl;
  logic [NumAdp-1:0] adp_up;
  logic remote_term;
  logic empty;

  hu_u3_if from_link ();
  hu_u3_if to_link ();
  hu_lookup_if lookup ();
  hu_enq_if enq ();
  hu_egr_if egr ();
  hu_cnt_if cnt ();

  hu_usb3 #(
      .Build(BuildHost),
      .Adp  (Adp)
  ) dut (
      .clk        (clk),
      .rst        (rst),
      .clear      (clear),
      .from_link  (from_link),
      .to_link    (to_link),
      .lookup     (lookup),
      .enq        (enq),
      .egr        (egr),
      .ctl        (ctl),
      .adp_up     (adp_up),
      .remote_term(remote_term),
      .empty      (empty),
      .cnt        (cnt)
  );

  always #1 clk = !clk;

  int unsigned checks = 0;
  int unsigned errors = 0;
  int unsigned cycle = 0;
  int unsigned enq_ready_pct = 100;
  int unsigned head_pct = 0;
  int unsigned head_sent = 0;
  int unsigned link_ready_pct = 100;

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

  // Byte k of a beat sits at bits 32(k/4)+31-8(k%4).
  function automatic beat_t pack(input bytes_t q, input int first, input bit garbage);
    beat_t b;
    b = '0;
    for (int k = 0; k < BeatBytes; k++) begin
      byte unsigned v;
      v = (first + k < q.size()) ? q[first+k] : (garbage ? byte'($urandom) : 8'h00);
      b[32*(k/4)+31-8*(k%4)-:8] = v;
    end
    return b;
  endfunction

  function automatic byte unsigned beat_byte(input beat_t b, input int k);
    return b[32*(k/4)+31-8*(k%4)-:8];
  endfunction

  function automatic bytes_t random_bytes(input int n);
    bytes_t q;
    for (int i = 0; i < n; i++) q.push_back(byte'($urandom));
    return q;
  endfunction

  // -----------------------------------------------------------------------
  // Path table stand-in: the entry at HopID 8

  path_entry_t path_entry;

  initial begin
    path_entry = '0;
    path_entry.dw0.out_adapter = adp_field_t'(PathOutAdp);
    path_entry.dw0.out_hopid = hopid_t'(PathOutHopId);
    path_entry.dw1.valid = 1'b1;
  end

  always_ff @(posedge clk) begin
    lookup.valid <= lookup.req;
    lookup.entry <= (lookup.hopid == Usb3OutHopId) ? path_entry : '0;
  end

  // -----------------------------------------------------------------------
  // Reference model: how a link item becomes tunneled packets

  function automatic bit item_ok(input item_t item);
    if (item.kind inside {U3Lfps, U3OrdSet, U3LinkCmd, U3Header, U3NullDph, U3Pm})
      return item.data.size() <= BeatBytes;
    return (item.kind == U3DataStart) && (item.data.size() > 16)
        && (item.data.size() <= MaxDataBytes);
  endfunction

  // A malformed item is dropped whole, and nothing of it is sent.
  function automatic void segment(input item_t item, ref item_t segs[$]);
    item_t s;
    int total;
    int offset;
    total = item.data.size();
    s.poison = 1'b0;
    if (!item_ok(item)) return;
    if (item.kind != U3DataStart) begin
      segs.push_back(item);
      return;
    end
    if (total <= MaxPayloadBytes) begin
      s.kind = U3DataStart;
      s.data = item.data[0:15];
      segs.push_back(s);
      s.kind = U3DataEnd;
      s.data = item.data[16:total-1];
      segs.push_back(s);
      return;
    end
    offset = 0;
    while (offset < total) begin
      int n;
      n = (total - offset > MaxPayloadBytes) ? MaxPayloadBytes : total - offset;
      s.kind = (offset == 0) ? U3DataStart : (offset + n == total) ? U3DataEnd : U3DataMid;
      s.data = item.data[offset:offset+n-1];
      segs.push_back(s);
      offset += n;
    end
  endfunction

  // -----------------------------------------------------------------------
  // Link to router: source and tunneled packet sink

  item_t tx_expect[$];
  int unsigned tx_seen = 0;

  initial begin
    from_link.valid = 1'b0;
    from_link.sop   = 1'b0;
    from_link.eop   = 1'b0;
    from_link.kind  = '0;
    from_link.data  = '0;
    from_link.bytes = '0;
  end

  // handshake as seen at the clock edge
  bit link_took = 1'b0;

  always @(posedge clk) link_took <= from_link.valid && from_link.ready;

  task automatic link_send(input item_t item, input bit expect_out);
    int beats;
    item_t segs[$];
    beats = (item.data.size() + BeatBytes - 1) / BeatBytes;
    if (expect_out) begin
      segment(item, segs);
      foreach (segs[i]) tx_expect.push_back(segs[i]);
    end
    for (int b = 0; b < beats; b++) begin
      from_link.valid = 1'b1;
      from_link.sop   = (b == 0);
      from_link.eop   = (b == beats - 1);
      from_link.kind  = item.kind;
      from_link.data  = pack(item.data, b * BeatBytes, 1'b1);
      from_link.bytes = (b == beats - 1) ? 6'(item.data.size() - b * BeatBytes) : 6'(BeatBytes);
      @(negedge clk);
      while (!link_took) @(negedge clk);
    end
    from_link.valid = 1'b0;
  endtask

  // collect tunneled packets
  item_t enq_cur;
  int enq_len;
  pkt_desc_t enq_desc;

  always @(posedge clk) begin
    enq.ready <= !rst && ($urandom_range(99) < enq_ready_pct);
  end

  always @(posedge clk) begin
    if (!rst && enq.valid && enq.ready) begin
      if (enq.sop) begin
        enq_cur.kind = enq.desc.pdf;
        enq_cur.data.delete();
        enq_len  = enq.desc.len;
        enq_desc = enq.desc;
        // either form is legal, and the head DW comes first
        if (enq.desc.head_valid) begin
          for (int k = 0; k < 4; k++) begin
            if (enq_cur.data.size() < enq_len) enq_cur.data.push_back(enq.desc.head[31-8*k-:8]);
            else
              check(enq.desc.head[31-8*k-:8] == 8'h00, "head DW byte past the length is not zero");
          end
        end else begin
          check(enq.desc.head == '0, "head DW not zero without head_valid");
        end
        check(
            enq.desc.out_adp == adp_t'(PathOutAdp) && enq.desc.out_hopid == hopid_t'(PathOutHopId)
                  && enq.desc.in_adp == adp_t'(Adp) && enq.desc.in_hopid == Usb3OutHopId
                  && !enq.desc.suppid,
            $sformatf("tunneled packet descriptor %p", enq.desc));
      end
      for (int k = 0; k < BeatBytes; k++) begin
        if (enq_cur.data.size() < enq_len) enq_cur.data.push_back(beat_byte(enq.data, k));
        else
          check(beat_byte(enq.data, k) == 8'h00,
                "padding byte past the tunneled length is not zero");
      end
      if (enq.eop) begin
        item_t exp;
        check(enq_cur.data.size() == enq_len, "tunneled packet has fewer beats than its length");
        if (tx_expect.size() == 0) begin
          check(1'b0, $sformatf(
                "unexpected tunneled packet PDF %0h length %0d", enq_cur.kind, enq_len));
        end else begin
          exp = tx_expect.pop_front();
          check(exp.kind == enq_cur.kind && exp.data == enq_cur.data && exp.poison == enq.poison,
                $sformatf(
                "tunneled packet %0d: PDF %0h length %0d poison %0b, expected PDF %0h length %0d poison %0b",
                tx_seen,
                enq_cur.kind,
                enq_cur.data.size(),
                enq.poison,
                exp.kind,
                exp.data.size(),
                exp.poison
                ));
        end
        tx_seen++;
      end
    end
  end

  // -----------------------------------------------------------------------
  // Router to link: crossbar source within counted room, and link sink

  item_t rx_expect[$];
  int unsigned rx_seen = 0;
  int room = RoomBeats;
  int unsigned room_used = 0;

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

  // The crossbar takes the clear through a register of its own, like the
  // adapter, so both act on it in the same cycle
  logic xbar_clear = 1'b0;

  always @(posedge clk) xbar_clear <= clear;

  always @(posedge clk) begin
    if (rst || xbar_clear) room = RoomBeats;
    else if (egr.room_ret) room++;
    if (!rst) check(room <= RoomBeats, "room returned beyond the output buffer");
  end

  // A segment goes in head form (head_pct percent of them): its first DW rides
  // in the descriptor and the beats carry the payload from byte 4.
  task automatic xbar_send(input item_t seg, input bit poison);
    int beats;
    bit head_form;
    int first;
    beat_t head_beat;
    head_beat = pack(seg.data, 0, 1'b0);
    head_form = (seg.data.size() > 0) && ($urandom_range(99) < head_pct);
    first = head_form ? 4 : 0;
    beats = head_form ? int'(pkt_beats(len_t'(seg.data.size()), 1'b1)) :
        (seg.data.size() + BeatBytes - 1) / BeatBytes;
    if (beats == 0) beats = 1;
    if (head_form) head_sent++;
    for (int b = 0; b < beats; b++) begin
      while (room == 0 || $urandom_range(
          9
      ) == 0) begin
        egr.valid = 1'b0;
        @(negedge clk);
      end
      room--;
      egr.valid = 1'b1;
      egr.sop = (b == 0);
      egr.eop = (b == beats - 1);
      egr.data = pack(seg.data, first + b * BeatBytes, 1'b0);
      egr.poison = poison && (b == beats - 1);
      egr.desc = '{
          head_valid: head_form,
          head: head_form ? head_beat[31:0] : '0,
          pdf: seg.kind,
          suppid: 1'b0,
          len: len_t'(seg.data.size()),
          in_adp: adp_t'(PathOutAdp),
          in_hopid: hopid_t'(PathOutHopId),
          out_adp: adp_t'(Adp),
          out_hopid: Usb3OutHopId
      };
      @(negedge clk);
    end
    egr.valid = 1'b0;
    egr.sop   = 1'b0;
    egr.eop   = 1'b0;
  endtask

  item_t link_cur;
  bit link_cut = 1'b0;
  bit link_mid = 1'b0;

  always @(posedge clk) begin
    to_link.ready <= !rst && ($urandom_range(99) < link_ready_pct);
  end

  always @(posedge clk) begin
    if (!rst && to_link.valid && to_link.ready) begin
      int n;
      if (to_link.sop) begin
        check(!link_mid, "link item starts inside another");
        link_cur.kind = to_link.kind;
        link_cur.data.delete();
        link_mid = 1'b1;
      end else begin
        check(link_mid, "link beat outside an item");
        check(to_link.kind == link_cur.kind, "link item changes kind");
      end
      n = (to_link.bytes == 0) ? BeatBytes : to_link.bytes;
      check(to_link.eop || n == BeatBytes, "link beat before the last is not full");
      for (int k = 0; k < n; k++) link_cur.data.push_back(beat_byte(to_link.data, k));
      if (to_link.eop) begin
        item_t exp;
        link_mid = 1'b0;
        if (link_cut) begin
          // an item cut by clear ends with a zero beat
          link_cut = 1'b0;
          check(to_link.data == '0 && !to_link.sop,
                "item cut by clear does not end with a zero beat");
        end else if (rx_expect.size() == 0) begin
          check(1'b0, $sformatf(
                "unexpected link item kind %0h size %0d", link_cur.kind, link_cur.data.size()));
        end else begin
          exp = rx_expect.pop_front();
          check(exp.kind == link_cur.kind && exp.data == link_cur.data, $sformatf(
                "link item %0d: kind %0h size %0d, expected kind %0h size %0d",
                rx_seen,
                link_cur.kind,
                link_cur.data.size(),
                exp.kind,
                exp.data.size()
                ));
        end
        rx_seen++;
      end
    end
  end

  // -----------------------------------------------------------------------
  // Counters

  int unsigned cnt_framing = 0;
  int unsigned cnt_poisoned = 0;
  int unsigned cnt_nopath = 0;

  always @(posedge clk) begin
    if (!rst) begin
      cnt_framing += cnt.err_inc[ErrFraming];
      cnt_poisoned += cnt.err_inc[ErrPoisoned];
      cnt_nopath += cnt.err_inc[ErrNoPath];
    end
  end

  task automatic wait_idle();
    int quiet;
    quiet = 0;
    while (quiet < 200) begin
      @(negedge clk);
      if (tx_expect.size() == 0 && rx_expect.size() == 0 && !to_link.valid && !enq.valid) quiet++;
      else quiet = 0;
      if (quiet == 0 && cycle > Watchdog - 10) break;
    end
    check(empty, "adapter not empty once all traffic has drained");
  endtask

  // Anything on either output is still held in the adapter
  int unsigned empty_low = 0;

  always @(negedge clk) begin
    if (!rst && (to_link.valid || enq.valid)) check(!empty, "empty while an output is valid");
    if (!rst && !empty) empty_low++;
  end

  task automatic set_path(input bit enable, input bit valid);
    ctl.u3_path_enable = enable;
    ctl.u3_valid = valid;
    repeat (3) @(negedge clk);
  endtask

  // n data bytes, with n as the Data Length of the DPH
  function automatic item_t data_item(input int n);
    item_t it;
    it.poison = 1'b0;
    it.kind = U3DataStart;
    it.data = random_bytes(16 + n + 4);
    it.data[6] = n[7:0];
    it.data[7] = n[15:8];
    return it;
  endfunction

  function automatic item_t small_item(input logic [3:0] kind);
    item_t it;
    it.poison = 1'b0;
    it.kind   = kind;
    it.data   = random_bytes($urandom_range(BeatBytes, 1));
    return it;
  endfunction

  localparam logic [3:0] BadKinds[9] = '{4'h5, 4'h6, 4'h8, 4'h9, 4'hA, 4'hB, 4'hC, 4'hD, 4'hF};
  localparam int LongSizes[4] = '{1045, 1056, 1057, 1200};
  localparam logic [3:0] ItemKinds[7] = '{
      U3Lfps,
      U3OrdSet,
      U3LinkCmd,
      U3Header,
      U3NullDph,
      U3Pm,
      U3DataStart
  };

  // -----------------------------------------------------------------------
  // Phases

  task automatic phase_tx();
    int order[$];
    for (int k = 0; k < 6; k++) link_send(small_item(ItemKinds[k]), 1'b1);
    for (int n = 0; n <= 1024; n++) order.push_back(n);
    order.shuffle();
    foreach (order[i]) begin
      link_send(data_item(order[i]), 1'b1);
      if (i % 16 == 0) link_send(small_item(ItemKinds[$urandom_range(5)]), 1'b1);
    end
    wait_idle();
    check(tx_expect.size() == 0, "tunneled packets missing at the end of the transmit phase");
  endtask

  // Items the adapter must take and drop as Framing: kinds outside the
  // table, long non-data items, data items of 16 bytes or less, and data
  // items past 1044 bytes.
  task automatic phase_tx_bad();
    int framing0;
    int bad;
    item_t it;
    framing0 = cnt_framing;
    bad = 0;
    it.poison = 1'b0;
    foreach (BadKinds[k]) begin
      it = small_item(BadKinds[k]);
      link_send(it, 1'b1);
      bad++;
    end
    it = small_item(U3Header);
    it.data = random_bytes(BeatBytes + 8);
    link_send(it, 1'b1);
    bad++;
    for (int n = 1; n <= 16; n++) begin
      it.kind = U3DataStart;
      it.data = random_bytes(n);
      link_send(it, 1'b1);
      bad++;
      link_send(small_item(U3Pm), 1'b1);
    end
    foreach (LongSizes[i]) begin
      it.kind = U3DataStart;
      it.data = random_bytes(LongSizes[i]);
      link_send(it, 1'b1);
      bad++;
      link_send(data_item(30), 1'b1);
    end
    link_send(data_item(1024), 1'b1);
    wait_idle();
    check(cnt_framing == framing0 + bad, $sformatf(
          "%0d bad items counted, %0d sent", cnt_framing - framing0, bad));
  endtask

  task automatic rx_send_item(input item_t item);
    item_t segs[$];
    segment(item, segs);
    rx_expect.push_back(item);
    foreach (segs[i]) xbar_send(segs[i], 1'b0);
  endtask

  task automatic phase_rx();
    int order[$];
    for (int k = 0; k < 6; k++) rx_send_item(small_item(ItemKinds[k]));
    for (int n = 0; n <= 1024; n++) order.push_back(n);
    order.shuffle();
    foreach (order[i]) begin
      rx_send_item(data_item(order[i]));
      if (i % 16 == 0) rx_send_item(small_item(ItemKinds[$urandom_range(5)]));
    end
    wait_idle();
    check(rx_expect.size() == 0, "link items missing at the end of the receive phase");
  endtask

  // Each case sends a broken sequence followed by a good item, and expects
  // the good item alone plus one count.
  task automatic phase_seq();
    item_t segs[$];
    item_t good;
    int framing0;
    int poisoned0;

    // Middle and End without Start
    framing0 = cnt_framing;
    segs.delete();
    segment(data_item(600), segs);
    xbar_send(segs[1], 1'b0);
    xbar_send(segs[2], 1'b0);
    rx_send_item(data_item(40));
    wait_idle();
    check(cnt_framing == framing0 + 2, $sformatf(
          "Middle and End without Start counted %0d", cnt_framing - framing0));

    // new Start inside a data packet: the partial one is discarded
    framing0 = cnt_framing;
    segs.delete();
    segment(data_item(700), segs);
    xbar_send(segs[0], 1'b0);
    xbar_send(segs[1], 1'b0);
    rx_send_item(data_item(300));
    wait_idle();
    check(cnt_framing == framing0 + 2, $sformatf(
          "Start inside a two-segment data packet counted %0d", cnt_framing - framing0));

    // non-data item inside a data packet: the partial one goes, the item passes
    framing0 = cnt_framing;
    segs.delete();
    segment(data_item(100), segs);
    xbar_send(segs[0], 1'b0);
    good = small_item(U3Header);
    rx_send_item(good);
    rx_send_item(data_item(5));
    wait_idle();
    check(cnt_framing == framing0 + 1, "non-data item inside a data packet not counted once");

    // poisoned segment, each position
    for (int pos = 0; pos < 3; pos++) begin
      framing0 = cnt_framing;
      segs.delete();
      segment(data_item(520), segs);
      for (int i = 0; i <= pos; i++) xbar_send(segs[i], i == pos);
      rx_send_item(data_item(64));
      wait_idle();
      check(cnt_framing == framing0 + pos + 1, $sformatf(
            "poisoned segment %0d: %0d segments counted", pos, cnt_framing - framing0));
    end

    // a data packet that grows past 1044 bytes
    framing0 = cnt_framing;
    segs.delete();
    segment(data_item(1000), segs);
    xbar_send(segs[0], 1'b0);
    xbar_send(segs[1], 1'b0);
    xbar_send(segs[2], 1'b0);
    xbar_send(segs[1], 1'b0);
    xbar_send(segs[1], 1'b0);
    rx_send_item(data_item(9));
    wait_idle();
    check(cnt_framing == framing0 + 5, $sformatf(
          "overlong data packet counted %0d", cnt_framing - framing0));

    // poisoned non-data item
    poisoned0 = cnt_poisoned;
    xbar_send(small_item(U3LinkCmd), 1'b1);
    rx_send_item(small_item(U3Pm));
    wait_idle();
    check(cnt_poisoned == poisoned0 + 1, "poisoned non-data item not counted");
  endtask

  // Reassembly by the receive rules, over the segments that reach the
  // adapter. It gives the link items in order and the Framing count.
  function automatic int rx_model(input item_t segs[$], ref item_t items[$]);
    bit open;
    bytes_t partial;
    int count;
    int framing;
    open = 1'b0;
    count = 0;
    framing = 0;
    foreach (segs[i]) begin
      item_t s;
      s = segs[i];
      if (s.kind == U3DataStart) begin
        if (open) framing += count;
        open = !s.poison;
        partial = s.data;
        count = 1;
        if (s.poison) framing++;
      end else if (s.kind inside {U3DataMid, U3DataEnd}) begin
        if (!open) begin
          framing++;
        end else begin
          partial = {partial, s.data};
          count++;
          if (s.poison || partial.size() > MaxDataBytes) begin
            framing += count;
            open = 1'b0;
          end else if (s.kind == U3DataEnd && partial.size() != {partial[7], partial[6]} + 20) begin
            framing += count;
            open = 1'b0;
          end else if (s.kind == U3DataEnd) begin
            item_t it;
            it.kind   = U3DataStart;
            it.data   = partial;
            it.poison = 1'b0;
            items.push_back(it);
            open = 1'b0;
          end
        end
      end else begin
        if (open) framing += count;
        open = 1'b0;
        if (!s.poison) items.push_back(s);
      end
    end
    return framing;
  endfunction

  // A split data packet whose End was lost leaves only its DPH, which
  // waits in the holding register with nothing written yet.
  task automatic phase_held_start();
    item_t segs[$];
    item_t held[$];
    int framing0;

    // long Start after a held DPH
    framing0 = cnt_framing;
    segment(data_item(100), held);
    xbar_send(held[0], 1'b0);
    rx_send_item(data_item(900));
    wait_idle();
    check(cnt_framing == framing0 + 1, $sformatf(
          "long Start after a held DPH counted %0d", cnt_framing - framing0));

    // split Start after a held DPH
    framing0 = cnt_framing;
    xbar_send(held[0], 1'b0);
    rx_send_item(data_item(200));
    wait_idle();
    check(cnt_framing == framing0 + 1, $sformatf(
          "split Start after a held DPH counted %0d", cnt_framing - framing0));

    // poisoned DPH after two open segments
    framing0 = cnt_framing;
    segment(data_item(700), segs);
    xbar_send(segs[0], 1'b0);
    xbar_send(segs[1], 1'b0);
    xbar_send(held[0], 1'b1);
    rx_send_item(data_item(50));
    wait_idle();
    check(cnt_framing == framing0 + 3, $sformatf(
          "poisoned DPH after two open segments counted %0d", cnt_framing - framing0));
  endtask

  // Segments lost in a row on the cable. Each case is followed by a good
  // item, and the model gives what must come out.
  task automatic splice_case(input string name, input item_t segs[$]);
    item_t items[$];
    int framing;
    int framing0;
    framing0 = cnt_framing;
    segment(data_item(44), segs);
    framing = rx_model(segs, items);
    foreach (items[i]) rx_expect.push_back(items[i]);
    foreach (segs[i]) xbar_send(segs[i], 1'b0);
    wait_idle();
    check(cnt_framing == framing0 + framing, $sformatf(
          "%s: Framing %0d, expected %0d", name, cnt_framing - framing0, framing));
  endtask

  task automatic phase_splice();
    item_t first [$];
    item_t second[$];
    item_t segs  [$];
    item_t odd;

    // Middle lost
    segment(data_item(900), first);
    segs.delete();
    segs.push_back(first[0]);
    segs.push_back(first[1]);
    segs.push_back(first[3]);
    splice_case("Middle lost", segs);
    segs.delete();
    segs.push_back(first[0]);
    segs.push_back(first[2]);
    segs.push_back(first[3]);
    splice_case("second Middle lost", segs);

    // End lost, then the next Start, which begins a packet of its own
    first.delete();
    second.delete();
    segment(data_item(500), first);
    segment(data_item(300), second);
    segs.delete();
    segs.push_back(first[0]);
    segs.push_back(first[1]);
    foreach (second[i]) segs.push_back(second[i]);
    splice_case("End lost before a Start", segs);

    // End of one packet and Start of the next lost: 401 bytes become 410
    first.delete();
    second.delete();
    segment(data_item(381), first);
    segment(data_item(390), second);
    segs.delete();
    segs.push_back(first[0]);
    segs.push_back(second[1]);
    splice_case("Start of one packet with the End of the next", segs);

    // the same across Middles, and with split packets
    first.delete();
    second.delete();
    segment(data_item(1000), first);
    segment(data_item(800), second);
    segs.delete();
    segs.push_back(first[0]);
    segs.push_back(first[1]);
    segs.push_back(second[2]);
    segs.push_back(second[3]);
    splice_case("Start and Middle of one packet with the rest of the next", segs);
    first.delete();
    second.delete();
    segment(data_item(100), first);
    segment(data_item(200), second);
    segs.delete();
    segs.push_back(first[0]);
    segs.push_back(second[1]);
    splice_case("split packet with the End of the next", segs);

    // equal lengths add up, so the joined item goes out
    first.delete();
    second.delete();
    segment(data_item(600), first);
    segment(data_item(600), second);
    segs.delete();
    segs.push_back(first[0]);
    segs.push_back(first[1]);
    segs.push_back(second[2]);
    splice_case("Start of one packet with the End of another of its length", segs);

    // a Data Length past 1024 matches no packet
    odd = data_item(300);
    odd.data[6] = 8'h00;
    odd.data[7] = 8'h08;
    segs.delete();
    segment(odd, segs);
    splice_case("Data Length of 2048", segs);
  endtask

  // Segments of random items lost or poisoned on their way, as a cable
  // with uncorrectable headers and Recovery cuts would leave them. The
  // stream ends with a good item, so nothing is left open.
  task automatic phase_loss();
    item_t sent[$];
    item_t items[$];
    int framing;
    int poisoned;
    int framing0;
    int poisoned0;
    int lost;
    framing0 = cnt_framing;
    poisoned0 = cnt_poisoned;
    lost = 0;
    poisoned = 0;
    for (int i = 0; i < 1500; i++) begin
      item_t segs[$];
      if ($urandom_range(3) == 0) segment(small_item(ItemKinds[$urandom_range(5)]), segs);
      else segment(data_item($urandom_range(1024)), segs);
      foreach (segs[k]) begin
        if ($urandom_range(99) < 12) begin
          lost++;
          continue;
        end
        segs[k].poison = ($urandom_range(99) < 2);
        if (segs[k].poison && !(segs[k].kind inside {U3DataStart, U3DataMid, U3DataEnd}))
          poisoned++;
        sent.push_back(segs[k]);
      end
    end
    segment(small_item(U3Header), sent);
    framing = rx_model(sent, items);
    foreach (items[i]) rx_expect.push_back(items[i]);
    foreach (sent[i]) xbar_send(sent[i], sent[i].poison);
    wait_idle();
    check(rx_expect.size() == 0, "link items missing at the end of the loss phase");
    check(cnt_framing == framing0 + framing, $sformatf(
          "loss phase: Framing %0d, expected %0d (%0d segments lost)",
          cnt_framing - framing0,
          framing,
          lost
          ));
    check(cnt_poisoned == poisoned0 + poisoned, $sformatf(
          "loss phase: Poisoned %0d, expected %0d", cnt_poisoned - poisoned0, poisoned));
  endtask

  // Every Path Enable and Valid combination, in both directions, with
  // remote termination checked after each change.
  task automatic check_term(input string where);
    bit link;
    repeat (4) @(negedge clk);
    link = adp_up[path_entry.dw0.out_adapter[2:0]] && path_entry.dw1.valid;
    check(remote_term == (ctl.u3_path_enable && ctl.u3_valid && link), $sformatf(
          "remote termination %0b at %s (enable %0b valid %0b link %0b)",
          remote_term,
          where,
          ctl.u3_path_enable,
          ctl.u3_valid,
          link
          ));
  endtask

  task automatic phase_enable();
    for (int combo = 0; combo < 8; combo++) begin
      bit enable;
      bit valid;
      bit entry;
      int nopath0;
      enable = combo[2];
      valid = combo[1];
      entry = combo[0];
      path_entry.dw1.valid = entry;
      set_path(enable, valid);
      check_term($sformatf("combination %0d", combo));

      nopath0 = cnt_nopath;
      if (enable && valid && entry) begin
        link_send(data_item(200), 1'b1);
        rx_send_item(data_item(300));
        wait_idle();
        check(cnt_nopath == nopath0, "drops counted on an active path");
      end else begin
        // both directions take and drop
        link_send(small_item(U3LinkCmd), 1'b0);
        link_send(data_item(500), 1'b0);
        xbar_send(small_item(U3Header), 1'b0);
        wait_idle();
        check(cnt_nopath == nopath0 + 3, $sformatf(
              "%0d drops counted on an inactive path", cnt_nopath - nopath0));
      end
    end
    path_entry.dw1.valid = 1'b1;
    set_path(1'b1, 1'b1);
  endtask

  // A partial data packet goes when the path stops being active or the
  // link of its output adapter goes down, one count per segment.
  task automatic phase_abort();
    item_t segs[$];
    int framing0;
    for (int cause = 0; cause < 3; cause++) begin
      framing0 = cnt_framing;
      segs.delete();
      segment(data_item(800), segs);
      xbar_send(segs[0], 1'b0);
      xbar_send(segs[1], 1'b0);
      repeat (10) @(negedge clk);
      unique case (cause)
        0: ctl.u3_valid = 1'b0;
        1: ctl.u3_path_enable = 1'b0;
        default: adp_up[PathOutAdp] = 1'b0;
      endcase
      repeat (10) @(negedge clk);
      check_term($sformatf("abort cause %0d", cause));
      ctl.u3_valid = 1'b1;
      ctl.u3_path_enable = 1'b1;
      adp_up[PathOutAdp] = 1'b1;
      repeat (3) @(negedge clk);
      check_term($sformatf("after abort cause %0d", cause));
      // the rest of the old packet is now out of sequence
      xbar_send(segs[2], 1'b0);
      xbar_send(segs[3], 1'b0);
      rx_send_item(data_item(33));
      wait_idle();
      check(cnt_framing == framing0 + 4, $sformatf(
            "abort cause %0d counted %0d", cause, cnt_framing - framing0));
    end
  endtask

  // Remote termination follows each of its inputs.
  task automatic phase_term();
    set_path(1'b1, 1'b1);
    adp_up[PathOutAdp] = 1'b0;
    check_term("output link down");
    adp_up[PathOutAdp] = 1'b1;
    check_term("output link up");
    ctl.u3_valid = 1'b0;
    check_term("Valid cleared");
    ctl.u3_valid = 1'b1;
    check_term("Valid set");
    ctl.u3_path_enable = 1'b0;
    check_term("Path Enable cleared");
    ctl.u3_path_enable = 1'b1;
    check_term("Path Enable set");
    path_entry.dw1.valid = 1'b0;
    check_term("entry 8 invalid");
    path_entry.dw1.valid = 1'b1;
    check_term("entry 8 valid");
    path_entry.dw0.out_adapter = adp_field_t'(PathOutAdp + 1);
    check_term("output adapter moved to a down link");
    check(!remote_term, "remote termination with the output adapter's link down");
    path_entry.dw0.out_adapter = adp_field_t'(PathOutAdp);
    check_term("output adapter restored");
  endtask

  // clear in the middle of a data packet
  task automatic phase_clear();
    item_t segs[$];
    item_t big;
    int framing0;

    // clear in the middle of a data packet
    framing0 = cnt_framing;
    segment(data_item(900), segs);
    xbar_send(segs[0], 1'b0);
    xbar_send(segs[1], 1'b0);
    repeat (5) @(negedge clk);
    clear = 1'b1;
    @(negedge clk);
    clear = 1'b0;
    @(negedge clk);
    // nothing was on its way to the link, so both stores are empty a cycle
    // after the clear, once its registered copy has acted
    check(empty, "empty still low in the first cycle after a clear");
    // the rest of the old packet is out of sequence now
    xbar_send(segs[2], 1'b0);
    xbar_send(segs[3], 1'b0);
    rx_send_item(data_item(77));
    wait_idle();
    check(cnt_framing == framing0 + 2, $sformatf(
          "%0d segments counted after clear", cnt_framing - framing0));

    // clear while a data packet is half way out to the link
    link_ready_pct = 20;
    big = data_item(1024);
    rx_send_item(big);
    rx_send_item(small_item(U3Header));
    while (!link_mid) @(negedge clk);
    clear = 1'b1;
    void'(rx_expect.pop_front());
    void'(rx_expect.pop_front());
    link_cut = 1'b1;
    @(negedge clk);
    clear = 1'b0;
    @(negedge clk);
    link_ready_pct = 100;
    repeat (20) @(negedge clk);
    check(!link_cut, "item cut by clear never ended");
    rx_send_item(data_item(500));
    wait_idle();
  endtask

  // An item from the link in the first cycle after reset, and a tunneled
  // packet from the crossbar beside it. The path is disabled, so both are
  // taken and dropped as NoPath.
  task automatic phase_first();
    int nopath0;
    bit took;
    ctl.u3_path_enable = 1'b0;
    nopath0 = cnt_nopath;
    rst = 1'b0;
    fork
      begin
        from_link.valid = 1'b1;
        from_link.sop   = 1'b1;
        from_link.eop   = 1'b1;
        from_link.kind  = U3LinkCmd;
        from_link.data  = '0;
        from_link.bytes = 6'd8;
        @(posedge clk);
        took = from_link.valid && from_link.ready;
        @(negedge clk);
        from_link.valid = 1'b0;
        check(took, "link item not taken in the first cycle after reset");
      end
      xbar_send(small_item(U3Header), 1'b0);
    join
    wait_idle();
    check(cnt_nopath == nopath0 + 2, $sformatf(
          "%0d drops counted for the two transfers after reset", cnt_nopath - nopath0));
    ctl.u3_path_enable = 1'b1;
  endtask

  initial begin
    string test;
    if (!$value$plusargs("test=%s", test)) test = "all";
    void'($value$plusargs("head_pct=%d", head_pct));
    if ($test$plusargs("backpressure")) begin
      enq_ready_pct  = 60;
      link_ready_pct = 60;
    end

    ctl = '0;
    ctl.u3_path_enable = 1'b1;
    ctl.u3_valid = 1'b1;
    adp_up = '0;
    adp_up[PathOutAdp] = 1'b1;

    repeat (5) @(negedge clk);
    if (test == "first") begin
      phase_first();
    end else begin
      rst = 1'b0;
      // the path entry reaches the adapter a few cycles after reset
      repeat (4) @(negedge clk);
    end

    if (test == "tx" || test == "all") phase_tx();
    if (test == "txbad" || test == "all") phase_tx_bad();
    if (test == "rx" || test == "all") phase_rx();
    if (test == "seq" || test == "all") phase_seq();
    if (test == "enable" || test == "all") phase_enable();
    if (test == "abort" || test == "all") phase_abort();
    if (test == "term" || test == "all") phase_term();
    if (test == "clear" || test == "all") phase_clear();
    if (test == "held" || test == "all") phase_held_start();
    if (test == "splice" || test == "all") phase_splice();
    if (test == "loss" || test == "all") phase_loss();

    check(tx_expect.size() == 0 && rx_expect.size() == 0, "expected traffic left over");
    if (test != "term") check(empty_low > 0, "empty never went low");
    if (head_pct > 0) check(head_sent > 0, "no packet sent in head form");
    $display("checks %0d errors %0d, %0d tunneled packets, %0d link items", checks, errors,
             tx_seen, rx_seen);
    if (checks > 0 && errors == 0) $display("TEST PASSED (%0d checks)", checks);
    else $display("TEST FAILED (%0d checks, %0d errors)", checks, errors);
    $finish;
  end

endmodule
