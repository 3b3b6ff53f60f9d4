// Wake during Sleep entry, Hot Plug Events near entry and the version, device build

  //--------------------------------------------------------------------------
  // Idle, downstream link changes, Sleep intervals and Hot Plug Events sent,
  // cycle by cycle

  bit idle_log[longint];
  bit changed_log[longint];
  longint sleep_from[$];
  longint sleep_to[$];
  longint hotplug_sent[$];
  bit asleep_seen = 0;
  bit [1:0] downstream_seen = 0;

  always @(posedge clk) begin
    if (!rst) begin
      idle_log[cycle] = (dut.u_state_chk.sleep_idle === 1'b1);
      changed_log[cycle] = ({p2_link_up, p1_link_up} != downstream_seen);
      if (sleep_ready === 1'b1 && !asleep_seen) sleep_from.push_back(cycle);
      if (sleep_ready !== 1'b1 && asleep_seen) sleep_to.push_back(cycle);
      asleep_seen = (sleep_ready === 1'b1);
      if (p0_tx_valid && p0_tx_ready && p0_tx_sop && header_hopid(tx_header(0)) == 0 &&
          header_pdf(tx_header(0)) == PdfHotPlug)
        hotplug_sent.push_back(cycle);
    end
    downstream_seen = {p2_link_up, p1_link_up};
  end

  function automatic bit logged(ref bit log[longint], input longint when);
    return log.exists(when) && log[when];
  endfunction

  function automatic bit asleep_at(longint when);
    foreach (sleep_from[i])
      if (when >= sleep_from[i] && (i >= sleep_to.size() || when < sleep_to[i])) return 1;
    return 0;
  endfunction

  // The entry rule: idle in cycle k, and no downstream port first seen at a
  // new link state in cycle k - 1 or k, gives Sleep from cycle k + 2
  function automatic longint entry_after(longint from);
    for (longint k = from; k < from + 2000; k++)
      if (logged(idle_log, k) && !logged(changed_log, k - 1) && !logged(changed_log, k)) return k + 2;
    return -1;
  endfunction

  function automatic longint first_idle(longint from);
    for (longint k = from; k < from + 4000; k++) if (logged(idle_log, k)) return k;
    return -1;
  endfunction

  // Wake pin high in the next cycle only
  task automatic wake_next_cycle();
    wake <= 1;
    @(posedge clk);
    wake <= 0;
  endtask

  // A wake is no reset, so the CM keeps counting event sequence numbers
  task automatic sleep_after_wake();
    dws_t values;
    model.wake();
    check(sleep_ready === 1'b0, "sleep_ready still high after the wake");
    cfg_read(SpaceRouter, 0, 0, 8, values);
    cfg_write1(SpaceRouter, 0, 3, {8'h80, OwnRoute[55:32]});
    cfg_write1(SpaceRouter, 0, 5, 32'h8000_0000);
  endtask

  //--------------------------------------------------------------------------
  // Wake during entry

  // A packet for port 2 is held while Sleep is requested, so entry waits.
  // Port 2 is released in cycle r.
  task automatic hold_and_request(output longint released);
    lane2.ready_percent = 0;
    lane_send(1, data_pkt(4'h9, 8, 64));
    repeat (100) @(posedge clk);
    cfg_write1(SpaceRouter, 0, 5, 32'h8000_0001);
    repeat (300) @(posedge clk);
    check(sleep_ready === 1'b0, "sleep_ready high with a packet held for port 2");
    released = cycle;
    lane2.ready_percent = 100;
  endtask

  int race_idle_delay = -1;

  // One round: the wake pin high in cycle c + offset, where c is the first
  // idle cycle after the release, predicted from the calibration round.
  // With hold set, port 1 (DHP set) is also unplugged, first seen in cycle
  // c, so entry waits two more cycles. The outcome is checked against the
  // entry and wake rules from what was seen.
  task automatic race_round(int offset, int idle_delay, bit hold, output int seen_offset);
    longint released;
    longint idle;
    longint entry;
    longint pin;
    longint stay;
    if (hold && !p1_link_up) begin
      port_up(1);
      path_setup(Down1, 8, Down2, 16, 8, 1);
      repeat (50) @(posedge clk);
    end
    hold_and_request(released);
    pin = -1;
    fork
      if (idle_delay >= 0) begin
        while (cycle < released + idle_delay + offset - 1) @(posedge clk);
        pin = cycle + 1;
        wake_next_cycle();
      end
      if (hold && idle_delay >= 0) begin
        while (cycle < released + idle_delay - 2) @(posedge clk);
        port_down(1);
        model.unplug(Down1);
      end
    join
    repeat (300) @(posedge clk);

    idle = first_idle(released);
    race_idle_delay = int'(idle - released);
    entry = entry_after(idle);
    seen_offset = (pin >= 0 && idle >= 0) ? int'(pin - idle) : -100;
    $display("race: released in cycle %0d, idle from %0d, pin in %0d (offset %0d), Sleep from %0d to %0d, rule gives entry in %0d",
             released, idle, pin, seen_offset, sleep_rise_cycle, sleep_fall_cycle, entry);
    check(idle >= 0 && sleep_rise_cycle == entry, $sformatf(
          "sleep_ready rose in cycle %0d, the entry rule gives cycle %0d", sleep_rise_cycle, entry));
    if (pin < 0 || pin < entry && !logged(idle_log, pin - 1) && !logged(idle_log, pin)) begin
      check(sleep_ready === 1'b1 && sleep_fall_cycle < sleep_rise_cycle, $sformatf(
            "the router left Sleep in cycle %0d with the pin in cycle %0d, before the entry window",
            sleep_fall_cycle, pin));
      wake_next_cycle();
      repeat (20) @(posedge clk);
    end else begin
      stay = (pin < entry) ? entry + 1 : pin + 1;
      check(sleep_fall_cycle == stay, $sformatf(
            "pin in cycle %0d with Sleep entered in cycle %0d: sleep_ready fell in cycle %0d, expected %0d",
            pin, sleep_rise_cycle, sleep_fall_cycle, stay));
    end
    sleep_after_wake();
    drain();
  endtask

  // Wake pin swept over the entry window; +hold=1 holds entry off with a
  // DHP-set unplug of port 1 in the idle cycle, so a kept wake must last
  // until the later entry
  task automatic test_entry_race();
    int idle_delay;
    int seen_offset;
    int hold;
    int offsets[$];
    bit covered[int];
    if (!$value$plusargs("hold=%d", hold)) hold = 0;
    start_all();
    lane_paths();
    if (hold != 0) cfg_write1(SpaceAdapter, Down1, 11, 32'h2);

    race_round(0, -1, 0, seen_offset);
    idle_delay = race_idle_delay;
    check(idle_delay > 0, "no idle cycle after the release in the calibration round");
    $display("race: idle %0d cycles after the release", idle_delay);

    offsets = hold ? '{0, 1, 2, 3, 4, 5} : '{-2, -1, 0, 1, 2, 3};
    foreach (offsets[i]) begin
      race_round(offsets[i], idle_delay, hold != 0, seen_offset);
      covered[seen_offset] = 1;
    end
    foreach (offsets[i])
      check(covered.exists(offsets[i]), $sformatf("no round had the pin at offset %0d from the idle cycle",
                                                  offsets[i]));
    if (hold != 0 && !p1_link_up) port_up(1);
    write_wake_round();
  endtask

  // A write that clears Sleep in Sleep is a wake too. A write to ROUTER_CS_5
  // taken in the cycle after idle cannot be made from the ports, because a
  // request in progress keeps the router from being idle.
  task automatic write_wake_round();
    longint released;
    longint asked;
    path_setup(Down1, 8, Down2, 16, 8, 1);
    hold_and_request(released);
    wait_sleep_ready(2000);
    check(sleep_ready === 1'b1, "no entry after the release");
    model.sleeping = 1;
    repeat (50) @(posedge clk);
    asked = cycle;
    cfg_write1(SpaceRouter, 0, 5, 32'h8000_0000);
    check(sleep_ready === 1'b0 && sleep_fall_cycle > asked, "a write clearing Sleep in Sleep did not wake the router");
    sleep_after_wake();
    drain();
  endtask

  //--------------------------------------------------------------------------
  // Hot Plug Events near entry

  // Port 1 unplugged with Wake on Plug and DHP clear, first seen in cycle
  // c + at (+at=0 or 1). No Hot Plug Event may leave port 0 while the router
  // is in Sleep. At 0 the router stays Enumerated and enters Sleep only after
  // the event is acknowledged; at 1 it enters Sleep in cycle c + 2 and the
  // event waits for the next wake.
  task automatic test_hpe_entry();
    int at;
    int seen_offset;
    int mark;
    int sent_mark;
    longint released;
    longint idle;
    longint change;
    if (!$value$plusargs("at=%d", at)) at = 0;
    start_all();
    lane_paths();
    race_round(0, -1, 0, seen_offset);
    check(race_idle_delay > 0, "no idle cycle after the release in the calibration round");

    mark = hotplug_log.size();
    sent_mark = hotplug_sent.size();
    hold_and_request(released);
    change = released + race_idle_delay + at;
    while (cycle < change - 2) @(posedge clk);
    port_down(1);
    repeat (300) @(posedge clk);
    idle = first_idle(released);
    $display("hot plug at entry: idle from cycle %0d, unplug first seen in cycle %0d, Sleep from %0d",
             idle, change, sleep_rise_cycle);
    check(change - idle == at, $sformatf("the unplug was first seen %0d cycles after the idle cycle, not %0d",
                                         change - idle, at));
    if (change - idle <= 0) begin
      check(!asleep_at(idle + 2), "the router entered Sleep two cycles after idle with an unplug in the idle cycle");
      wait_sleep_ready(5000);
      check(sleep_ready === 1'b1, "no entry after the unplug event was acknowledged");
    end else begin
      check(asleep_at(idle + 2), $sformatf("the router was not in Sleep in cycle %0d", idle + 2));
      check(hotplug_log.size() == mark, "Hot Plug Event reached the CM while the router was in Sleep");
    end
    repeat (100) @(posedge clk);
    if (sleep_ready === 1'b1) begin
      wake_next_cycle();
      repeat (20) @(posedge clk);
    end
    model.unplug(Down1);
    expect_hotplug(Down1, 1, mark, "port 1 unplugged at Sleep entry");
    for (int i = sent_mark; i < hotplug_sent.size(); i++)
      check(!asleep_at(hotplug_sent[i]), $sformatf("Hot Plug Event left port 0 in cycle %0d, in Sleep",
                                                   hotplug_sent[i]));
    sleep_after_wake();
    mark = hotplug_log.size();
    port_up(1);
    expect_hotplug(Down1, 0, mark, "port 1 plugged again");
    lane_paths();
    for (int i = 0; i < 20; i++) lane_send(1 + (i % 2), data_pkt(4'h9, 8 + (i % 4), $urandom_range(256, 1)));
    drain();
  endtask

  //--------------------------------------------------------------------------
  // Design version in the VSEC

  task automatic test_version();
    dws_t values;
    port_up(0);
    cfg_read(SpaceRouter, 0, 12, 4, values);
    check(values.size() == 4 && values[3] == RefVersion, $sformatf(
          "VSEC DW 0Fh reads %08h, expected version 1.1 (%08h)", values.size() == 4 ? values[3] : 0,
          RefVersion));
  endtask
