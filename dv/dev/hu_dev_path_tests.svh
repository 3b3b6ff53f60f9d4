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

    if (remove == "owner") begin
      // The flow stays invalid until a path is set up on it again
      path_remove(Down1, 10);
      repeat (100) @(posedge clk);
      send_both(20, 1);
      path_setup(Down1, 10, Down2, 20, 8);
      repeat (20) @(posedge clk);
      send_both(30, 1);
    end else begin
      path_remove(Up, 11);
      repeat (100) @(posedge clk);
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
