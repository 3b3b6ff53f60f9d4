// Path table tests of the device build under traffic and unplug

  // Path Credits Allocated lowered on a loaded path: a removal followed by a
  // setup, so the queued packets are flushed and counted and the partner
  // gets a SET with the new allocation
  task automatic test_pca_lower();
    dws_t values;
    start_all();
    path_setup(Down1, 8, Down2, 16, 16, 1, 0, 0, 64);
    path_setup(Down1, 9, Down2, 17, 8, 1, 0, 0, 64);
    lane2.ready_percent = 0;
    for (int i = 0; i < 40; i++) lane_send(1, data_pkt(4'h9, 8 + (i % 2), $urandom_range(256, 1)));
    repeat (600) @(posedge clk);

    allow_loss_all();
    cfg_write1(SpacePath, Down1, 16, path_dw0(Down2, 16, 4));
    repeat (300) @(posedge clk);
    cfg_read(SpacePath, Down1, 16, 4, values);
    lane2.ready_percent = 100;
    for (int i = 0; i < 60; i++) lane_send(1, data_pkt(4'h9, 8 + (i % 2), $urandom_range(256, 1)));
    drain();
    check_balance();
  endtask

  // Reads of a full path table, one after another, while the unplug walk
  // clears it. Reads do not delay the walk, so a read issued 128 cycles after
  // the unplug must find every entry invalid. We allow four more cycles for
  // the link unit to see the link go down, which the specification does not
  // give.
  task automatic test_walk_reads();
    dws_t data;
    dws_t values;
    longint unplug_at;
    longint bound;
    int reads;
    int late_reads;
    bit seen_clear[128];
    start_all();

    // Every HopID 1 to 120 of port 1 valid, 30 entries a write
    for (int first = 1; first < 121; first += 30) begin
      data.delete();
      for (int h = first; h < first + 30; h++) begin
        lane2.grant(h, 4, 0);
        data.push_back(path_dw0(Down2, h, 0));
        data.push_back(path_dw1(1, 1, 0, 0));
      end
      cfg_write(SpacePath, Down1, 2 * first, data);
    end
    for (int h = 0; h < 128; h++) seen_clear[h] = 0;

    // Unplug, then read the table back to back
    port_down(1);
    unplug_at = cycle;
    reads = 0;
    late_reads = 0;
    for (int round = 0; round < 12; round++) begin
      int first;
      longint issued;
      first = 1 + 30 * (round % 4);
      issued = cycle;
      bound = unplug_at + 128 + 4;
      raw_read(SpacePath, Down1, 2 * first, 60, values);
      reads++;
      if (values.size() != 60) continue;
      for (int e = 0; e < 30; e++) begin
        int h;
        bit valid;
        h = first + e;
        valid = values[2*e+1][31];
        check(!(seen_clear[h] && valid), $sformatf("HopID %0d of adapter 3 valid again during the walk", h));
        if (!valid) seen_clear[h] = 1;
        if (issued >= bound)
          check(!valid, $sformatf("HopID %0d of adapter 3 still valid in a read issued %0d cycles after unplug",
                                  h, issued - unplug_at));
      end
      if (issued >= bound) late_reads++;
    end
    $display("walk: %0d reads of 60 DWs from the unplug on, %0d of them after the walk bound", reads,
             late_reads);
    check(late_reads > 0, "no read came after the walk bound");

    // Only Valid is cleared
    model.unplug(Down1);
    for (int first = 0; first < 256; first += 60)
      cfg_read(SpacePath, Down1, first, (first + 60 > 256) ? 256 - first : 60, values);
  endtask

  // Two paths to Output HopID 20 of adapter 5. The first one set up owns the
  // flow, and every packet of the other is discarded at adapter 5 and counted
  // as LinkDiscard. +remove=stray or +remove=owner takes one of them away.
  task automatic stray_send(ref_pkt packet);
    packet.in_adp = Up;
    data_in++;
    predicted[Down2][CntLinkDiscard]++;
    lane0.send(packet);
  endtask

  task automatic send_both(int count, bit stray_valid);
    for (int i = 0; i < count; i++) begin
      lane_send(1, data_pkt(4'h9, 10, $urandom_range(256, 1)));
      if (stray_valid) stray_send(data_pkt(4'h9, 11, $urandom_range(256, 1)));
      else lane_send(0, data_pkt(4'h9, 11, $urandom_range(256, 1)));
    end
    drain();
  endtask

  task automatic test_shared_output();
    string remove;
    if (!$value$plusargs("remove=%s", remove)) remove = "stray";
    start_all();
    path_setup(Down1, 10, Down2, 20, 8);
    repeat (20) @(posedge clk);
    path_setup(Up, 11, Down2, 20, 8);
    send_both(30, 1);
    check_counters(Down2, CntLinkDiscard, CntLinkDiscard);

    // A removal's SET(h, 0) leaves the partner no credit on the path. These
    // partners keep sending on it anyway, so each packet meets the invalid
    // entry and is dropped as NoPath.
    if (remove == "owner") begin
      // The flow stays invalid until a path is set up on it again
      path_remove(Down1, 10);
      repeat (100) @(posedge clk);
      lane1.ignore_credit[10] = 1;
      send_both(20, 1);
      lane1.ignore_credit[10] = 0;
      path_setup(Down1, 10, Down2, 20, 8);
      repeat (20) @(posedge clk);
      send_both(30, 1);
    end else begin
      path_remove(Up, 11);
      repeat (100) @(posedge clk);
      lane0.ignore_credit[11] = 1;
      send_both(30, 0);
    end
    check_counters(Down2, CntLinkDiscard, CntLinkDiscard);
    check_counters(Up, CntNoPath, CntNoPath);
    check_balance();
  endtask

  //--------------------------------------------------------------------------
  // Requests sent without waiting for their answers, checked as they return

  typedef struct {
    bit [3:0] pdf;
    bit [31:0] dw3;
    dws_t want;
    longint sent;
  } posted_t;
  posted_t posted[$];
  int posted_answered = 0;

  // The model executes the request when it is posted, so it must not meet
  // another access to the same registers before its answer returns
  task automatic post_request(bit [3:0] pdf, int space, int adp, int addr, int size, dws_t data);
    posted_t item;
    dws_t body;
    int action;
    int out_adp;
    item.pdf = pdf;
    item.dw3 = req_dw3(space, adp, addr, size, cm_seq);
    body = make_ctl(own_route(), item.dw3, data);
    item.want = model.control_down(pdf, body, action, out_adp);
    item.sent = cycle;
    if (action != 0) fail($sformatf("posted request DW3 %08h is not answered by a response", item.dw3));
    posted.push_back(item);
    cm_seq = cm_seq + 1;
    cm_send(ctl_pkt(pdf, body));
  endtask

  function automatic void take_posted_answers();
    for (int i = 0; i < ctl_rx.size(); i++) begin
      dws_t got;
      got = bytes_to_dws(ctl_rx[i].data);
      if (got.size() < 4) continue;
      for (int k = 0; k < posted.size(); k++) begin
        if (ctl_rx[i].pdf != posted[k].pdf || got[2] != posted[k].dw3) continue;
        check(got.size() == posted[k].want.size(), $sformatf(
              "answer to DW3 %08h has %0d DWs, expected %0d", got[2], got.size(), posted[k].want.size()));
        for (int d = 3; d < got.size() - 1 && d < posted[k].want.size() - 1; d++)
          check(got[d] == posted[k].want[d], $sformatf("answer to DW3 %08h: DW %0d is %08h, expected %08h",
                                                       got[2], d, got[d], posted[k].want[d]));
        if (trace_control) $display("trace %0d: answer to DW3 %08h posted in cycle %0d", cycle, got[2], posted[k].sent);
        posted.delete(k);
        posted_answered++;
        ctl_rx.delete(i);
        i--;
        break;
      end
    end
  endfunction

  always @(posedge clk) if (posted.size() != 0) take_posted_answers();

  // Three 60-DW writes to a path table, posted back to back +lead=N cycles
  // (110 by default) before an unplug of its port, so that the control unit
  // commits their entries during the walk. They clear Valid and change
  // Weight of entries 1 to 90, so every commit emits an event. A read of
  // entries 120 to 127, which only the walk clears, is issued 132 cycles
  // after the unplug (the walk's 128 cycles and four for the link unit, as
  // in walk_reads) and must find them invalid. The read waits behind the
  // writes, but is still executed before a walk that gave way to all 90
  // commits would reach entry 127.
  task automatic test_walk_writes();
    dws_t data;
    dws_t values;
    longint unplug_at;
    longint read_at;
    int lead;
    int first;
    int copies;
    int answered;
    if (!$value$plusargs("lead=%d", lead)) lead = 110;
    start_all();

    for (first = 1; first < 128; first += 30) begin
      data.delete();
      for (int h = first; h < first + 30 && h < 128; h++) begin
        lane2.grant(h, 4, 0);
        data.push_back(path_dw0(Down2, h, 0));
        data.push_back(path_dw1(1, 1, 0, 0));
      end
      cfg_write(SpacePath, Down1, 2 * first, data);
    end
    repeat (50) @(posedge clk);

    // The unplug event is acknowledged after its retransmission, so that no
    // acknowledgement competes with the writes for the HopID 0 reserve
    acks_to_lose = 1;
    for (int w = 0; w < 3; w++) begin
      first = 1 + 30 * w;
      data.delete();
      for (int h = first; h < first + 30; h++) begin
        data.push_back(path_dw0(Down2, h, 0));
        data.push_back(path_dw1(0, 2, 0, 0));
      end
      post_request(PdfWrite, SpacePath, Down1, 2 * first, 60, data);
    end
    repeat (lead) @(posedge clk);
    port_down(1);
    unplug_at = cycle;
    while (cycle < unplug_at + 132) @(posedge clk);
    answered = posted_answered;
    read_at = cycle;
    model.unplug(Down1);
    raw_read(SpacePath, Down1, 240, 16, values);
    if (values.size() == 16)
      for (int e = 0; e < 8; e++)
        check(!values[2*e+1][31], $sformatf(
              "HopID %0d of adapter 3 still valid in a read issued %0d cycles after unplug",
              120 + e, read_at - unplug_at));
    $display("walk: three writes of 60 DWs posted %0d cycles before the unplug, %0d answered when the read was issued %0d cycles after it",
             lead, answered, read_at - unplug_at);
    while (posted.size() != 0 && cycle < read_at + 4000) @(posedge clk);
    check(posted.size() == 0, $sformatf("%0d posted writes never answered", posted.size()));
    while (dut.u_state_chk.stores_clear !== 1'b1 && cycle < read_at + 1000) @(posedge clk);
    $display("walk: every path invalid and every store empty %0d cycles after the unplug",
             cycle - unplug_at);

    // Every entry as the writes and the walk leave it
    for (first = 0; first < 256; first += 60)
      cfg_read(SpacePath, Down1, first, (first + 60 > 256) ? 256 - first : 60, values);

    // The retransmitted unplug event is acknowledged before the end checks
    copies = event_copies;
    while (event_copies == copies && cycle < read_at + 3000) @(posedge clk);
  endtask

  //--------------------------------------------------------------------------
  // Stray drain under load

  // Arrivals of strays at the port 0 receiver and their credits returned by
  // ADD, one entry per cell, for the stray HopIDs of the test
  bit stray_hop[128];
  longint stray_in_cycle[int][$];
  longint stray_back_cycle[int][$];

  always @(posedge clk) begin
    if (!rst && p0_rx_valid && p0_rx_sop && stray_hop[header_hopid(rx_header(0))])
      stray_in_cycle[header_hopid(rx_header(0))].push_back(cycle);
    if (!rst && p0_crec_out_valid && p0_crec_out[25:23] == RecAdd && stray_hop[p0_crec_out[22:16]])
      repeat (p0_crec_out[15:8]) stray_back_cycle[p0_crec_out[22:16]].push_back(cycle);
  end

  // Load paths of port 0 to both downstream ports, with room for a burst of
  // every path at the partners
  task automatic port0_load_paths();
    path_setup(Up, 8, Down1, 16, 20, 1, 0, 0, 64);
    path_setup(Up, 9, Down1, 17, 20, 1, 0, 0, 64);
    path_setup(Up, 12, Down2, 24, 20, 1, 0, 0, 64);
    path_setup(Up, 13, Down2, 25, 20, 1, 0, 0, 64);
  endtask

  function automatic int load_hopid();
    int choice[4] = '{8, 9, 12, 13};
    return choice[$urandom_range(3)];
  endfunction

  // +queues=Q stray paths on port 0 (HopIDs 11, 14 and 15), each on an
  // Output HopID of adapter 5 that a path of port 1 owns. Port 0 runs at
  // line rate on four other paths, and every +gap=N load packets
  // (default 300) a burst of +burst=k (default 4) 256-byte strays goes out
  // on each stray path. Every stray must have its cell back, seen as its
  // credit in an ADD record, within 33Qk cycles of the first arrival of its
  // burst, plus 12 cycles a take for the request queue to make room behind
  // the packet at the head of the stream, plus 40 cycles for the header
  // check, the discard and the ADD record.
  task automatic test_stray_load();
    int queues;
    int burst;
    int gap;
    int bursts;
    int bound;
    int worst;
    int late;
    int stray_hops[3] = '{11, 14, 15};
    if (!$value$plusargs("queues=%d", queues)) queues = 1;
    if (!$value$plusargs("burst=%d", burst)) burst = 4;
    if (!$value$plusargs("gap=%d", gap)) gap = 300;
    bursts = 6;
    start_all();
    for (int q = 0; q < queues; q++) begin
      path_setup(Down1, 10 + q, Down2, 20 + q, 4);
      stray_hop[stray_hops[q]] = 1;
    end
    repeat (20) @(posedge clk);
    for (int q = 0; q < queues; q++) path_setup(Up, stray_hops[q], Down2, 20 + q, 8);
    port0_load_paths();
    repeat (50) @(posedge clk);

    lane0.full_rate = 1;
    for (int b = 0; b < bursts; b++) begin
      for (int i = 0; i < gap; i++) lane_send(0, data_pkt(4'h9, load_hopid(), $urandom_range(256, 64)));
      for (int i = 0; i < burst; i++)
        for (int q = 0; q < queues; q++) stray_send(data_pkt(4'h9, stray_hops[q], 256));
    end
    for (int i = 0; i < gap; i++) lane_send(0, data_pkt(4'h9, load_hopid(), $urandom_range(256, 64)));
    drain(100000);

    // Each stray against the first arrival of its burst
    bound = 33 * queues * burst + 12 * burst + 40;
    worst = 0;
    late = 0;
    for (int q = 0; q < queues; q++) begin
      int h;
      h = stray_hops[q];
      check(stray_in_cycle[h].size() == bursts * burst && stray_back_cycle[h].size() == bursts * burst,
            $sformatf("HopID %0d: %0d strays arrived and %0d credits came back, expected %0d", h,
                      stray_in_cycle[h].size(), stray_back_cycle[h].size(), bursts * burst));
      for (int j = 0; j < stray_in_cycle[h].size() && j < stray_back_cycle[h].size(); j++) begin
        longint first;
        longint took;
        first = stray_in_cycle[h][j-j%burst];
        took = stray_back_cycle[h][j] - first;
        if (took > worst) worst = took;
        if (took > bound) late++;
      end
    end
    $display("stray drain: %0d queues, bursts of %0d, worst %0d cycles from the first arrival of a burst to a credit back, bound %0d",
             queues, burst, worst, bound);
    check(late == 0, $sformatf("%0d strays took longer than %0d cycles to come back, the worst %0d", late,
                               bound, worst));
    check_counters(Down2, CntLinkDiscard, CntLinkDiscard);
    check_counters(Up, CntNoPath, CntOverflow);
    check_balance();
  endtask

  //--------------------------------------------------------------------------
  // Takeover of a free flow by a rewritten stray path

  // Path A (port 1 HopID 10) owns Output HopID 20 of adapter 5 and path B
  // (port 0 HopID 11) is a stray on it. Port 0 is loaded at line rate, so
  // strays of B wait in its buffer. A is removed, then only +field=weight,
  // ise, ese, ce or counter of B is rewritten, which takes the flow over.
  // B's packets must leave as a run of discarded ones followed by sent ones,
  // in order, the discarded ones counted as LinkDiscard, and every packet
  // sent after the rewrite was answered must arrive.
  int takeover_serials[$];

  task automatic takeover_send(bit may_drop);
    ref_pkt packet;
    ref_pkt out;
    packet = data_pkt(4'h9, 11, $urandom_range(256, 64));
    packet.in_adp = Up;
    out = packet.copy();
    out.source = packet;
    out.hopid = 7'd20;
    out.in_hopid = 7'd11;
    out.may_drop = may_drop;
    expect_at(Down2, out);
    takeover_serials.push_back(packet.serial);
    data_in++;
    lane0.send(packet);
  endtask

  task automatic test_takeover();
    string field;
    bit [31:0] dw1;
    dws_t values;
    int first_sent;
    int sent;
    int gaps;
    if (!$value$plusargs("field=%s", field)) field = "weight";
    start_all();
    path_setup(Down1, 10, Down2, 20, 4, 1, 0, 0, 16);
    repeat (20) @(posedge clk);
    path_setup(Up, 11, Down2, 20, 12);
    port0_load_paths();
    repeat (50) @(posedge clk);

    // B's packets among the load, strays from the start
    lane0.full_rate = 1;
    for (int i = 0; i < 400; i++) begin
      lane_send(0, data_pkt(4'h9, load_hopid(), $urandom_range(256, 64)));
      if (i % 4 == 3) takeover_send(1);
    end
    repeat (600) @(posedge clk);
    path_remove(Down1, 10);

    // The rewrite, while B's packets keep coming
    fork
      begin
        dw1 = model.path_space[Up][2*11+1];
        case (field)
          "ise": dw1[26] = ~dw1[26];
          "ese": dw1[27] = ~dw1[27];
          "ce": dw1[23] = ~dw1[23];
          "counter": dw1[22:12] = dw1[22:12] + 11'd3;
          default: dw1[3:0] = dw1[3:0] + 4'd2;
        endcase
        cfg_write1(SpacePath, Up, 2 * 11 + 1, dw1);
      end
      for (int i = 0; i < 200; i++) begin
        lane_send(0, data_pkt(4'h9, load_hopid(), $urandom_range(256, 64)));
        if (i % 4 == 3) takeover_send(1);
      end
    join
    for (int i = 0; i < 400; i++) begin
      lane_send(0, data_pkt(4'h9, load_hopid(), $urandom_range(256, 64)));
      if (i % 4 == 3) takeover_send(0);
    end
    drain(100000);

    // A run of discarded packets, then the sent ones
    first_sent = -1;
    sent = 0;
    gaps = 0;
    foreach (takeover_serials[i]) begin
      bit was_sent;
      was_sent = 0;
      foreach (delivered_serials[d]) if (delivered_serials[d] == takeover_serials[i]) was_sent = 1;
      if (was_sent) begin
        if (first_sent < 0) first_sent = i;
        sent++;
      end else if (first_sent >= 0) gaps++;
    end
    $display("takeover: %0d packets of the rewritten path, the first sent is number %0d, %0d sent, %0d discarded after a sent one",
             takeover_serials.size(), first_sent, sent, gaps);
    check(gaps == 0, $sformatf("%0d packets of the rewritten path discarded after an earlier one was sent", gaps));
    check(first_sent >= 0, "no packet of the rewritten path was sent");
    predicted[Down2][CntLinkDiscard] = takeover_serials.size() - sent;
    check_counters(Down2, CntLinkDiscard, CntLinkDiscard);
    check_balance();
  endtask
