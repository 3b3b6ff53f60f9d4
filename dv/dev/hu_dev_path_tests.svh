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
