// Sleep, wake and version tests of the host build

  localparam bit [11:0] HiaCtrl = 12'h004;
  localparam bit [11:0] HiaIntStatus = 12'h00C;
  localparam bit [11:0] HiaIntMask = 12'h010;
  localparam bit [31:0] IntWake = 32'h0000_0010;
  localparam int CtrlSleepBit = 24;

  //--------------------------------------------------------------------------
  // Sleep state, idle, link changes and the interrupt, cycle by cycle

  bit idle_log[longint];
  bit irq_log[longint];
  bit changed_log[longint];
  longint sleep_from[$];
  longint sleep_to[$];
  longint sleep_rise_cycle = -1;
  longint sleep_fall_cycle = -1;
  int sleep_rises = 0;
  bit sleep_seen = 0;
  bit [1:0] links_seen = 0;

  // First cycle of any wake event
  bit wake_watch = 0;
  longint wake_event_cycle = -1;

  always @(posedge clk) begin
    bit changed;
    changed = ({p1_link_up, p0_link_up} != links_seen);
    if (!rst) begin
      idle_log[cycle] = (dut.u_state_chk.sleep_idle === 1'b1);
      irq_log[cycle] = (irq === 1'b1);
      changed_log[cycle] = changed;
      if (sleep_ready === 1'b1 && !sleep_seen) begin
        sleep_rises++;
        sleep_rise_cycle = cycle;
        sleep_from.push_back(cycle);
      end
      if (sleep_ready !== 1'b1 && sleep_seen) begin
        sleep_fall_cycle = cycle;
        sleep_to.push_back(cycle);
      end
      sleep_seen = (sleep_ready === 1'b1);
      if (wake_watch && wake_event_cycle < 0 &&
          (wake === 1'b1 || u0_in_valid === 1'b1 || u1_in_valid === 1'b1 || changed))
        wake_event_cycle = cycle;
    end
    links_seen = {p1_link_up, p0_link_up};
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

  //--------------------------------------------------------------------------
  // Steps

  task automatic enumerate();
    cfg_write1(SpaceRouter, 0, 2, 32'h0);
    cfg_write1(SpaceRouter, 0, 3, 32'h8000_0000);
    cfg_write1(SpaceRouter, 0, 5, 32'h8000_0000);
  endtask

  task automatic sleep_setup();
    enumerate();
    cm.reg_write(HiaIntMask, 32'h1F);
    lane_paths();
    random_traffic(20);
    drain();
  endtask

  task automatic request_sleep(bit [2:0] bits);
    cfg_write1(SpaceRouter, 0, 5, 32'h8000_0000 | 32'(bits));
  endtask

  task automatic wait_sleep_ready(int limit);
    int waited;
    waited = 0;
    while (sleep_ready !== 1'b1 && waited < limit) begin
      @(posedge clk);
      waited++;
    end
  endtask

  // Sleep requested with the router idle: entry two cycles after an idle cycle
  task automatic enter_sleep(bit [2:0] bits);
    longint asked;
    asked = cycle;
    request_sleep(bits | 3'b001);
    wait_sleep_ready(3000);
    check(sleep_ready === 1'b1, $sformatf("sleep_ready not set within 3,000 cycles of the Sleep request in cycle %0d",
                                          asked));
    check(sleep_rise_cycle > asked && logged(idle_log, sleep_rise_cycle - 2), $sformatf(
          "sleep_ready rose in cycle %0d without sleep_idle in cycle %0d", sleep_rise_cycle,
          sleep_rise_cycle - 2));
    model.sleeping = (sleep_ready === 1'b1);
  endtask

  task automatic pulse_wake();
    wake <= 1;
    @(posedge clk);
    wake <= 0;
  endtask

  // The CM service reads INT_STATUS on the interrupt and clears what it
  // found, so WAKE must show up there once after the wake and be gone after
  task automatic check_wake_cause(longint fall);
    bit [31:0] value;
    int found;
    int waited;
    found = 0;
    waited = 0;
    while (found == 0 && waited < 2000) begin
      @(posedge clk);
      waited++;
      foreach (cm.int_status_log[i]) if (cm.int_status_cycle[i] > fall && (cm.int_status_log[i] & IntWake)) found++;
    end
    check(found == 1, $sformatf("WAKE read %0d times from INT_STATUS by the interrupt service after the wake in cycle %0d",
                                found, fall));
    check(logged(irq_log, fall + 1), $sformatf("irq low in cycle %0d, the first after the wake with WAKE unmasked",
                                               fall + 1));
    repeat (50) @(posedge clk);
    cm.reg_read(HiaIntStatus, value);
    check((value & IntWake) == 0, $sformatf("INT_STATUS reads %08h after the service cleared WAKE", value));
  endtask

  // After a wake: state 1 with Sleep, Configuration Valid and TopologyID
  // Valid clear, paths kept, and traffic again once enumerated
  task automatic after_wake();
    dws_t values;
    model.wake();
    check(sleep_ready === 1'b0, "sleep_ready still high after the wake");
    cfg_read(SpaceRouter, 0, 0, 8, values);
    cfg_read(SpacePath, Port0, 16, 8, values);
    enumerate();
  endtask

  //--------------------------------------------------------------------------
  // Entry, registers and traffic in Sleep, wake by the pin with an AXI4-Lite
  // read of INT_STATUS presented in the first cycle in state 1

  task automatic test_sleep_entry();
    dws_t values;
    bit [31:0] value;
    longint accepted;
    longint pin;
    sleep_setup();
    check(sleep_ready === 1'b0, "sleep_ready high before Sleep was requested");
    enter_sleep(3'b001);

    cfg_read(SpaceRouter, 0, 0, 8, values);
    random_traffic(20);
    drain();
    cm.reg_read(HiaCtrl, value);
    check(value[CtrlSleepBit] == 1'b1, $sformatf("CTRL reads %08h in Sleep, SLEEP clear", value));
    cm.reg_write(HiaIntMask, 32'h1F);
    cm.reg_read(HiaIntMask, value);
    check(value == 32'h1F, $sformatf("INT_MASK reads %08h after a write of 1Fh in Sleep", value));
    check(sleep_ready === 1'b1 && sleep_fall_cycle < sleep_rise_cycle,
          "the router left Sleep on traffic or register accesses");

    while (irq === 1'b1) @(posedge clk);
    cm.hold_bus();
    pin = cycle + 1;
    pulse_wake();
    cm.read_direct(HiaIntStatus, value, accepted);
    cm.release_bus();
    $display("sleep: wake pin in cycle %0d, out of Sleep in cycle %0d, INT_STATUS read accepted in cycle %0d reads %08h",
             pin, sleep_fall_cycle, accepted, value);
    check(sleep_fall_cycle == pin + 1, $sformatf("wake pin in cycle %0d, sleep_ready fell in cycle %0d",
                                                 pin, sleep_fall_cycle));
    check(((value & IntWake) != 0) == (accepted >= sleep_fall_cycle + 1), $sformatf(
          "INT_STATUS read accepted in cycle %0d reads %08h, the router left Sleep in cycle %0d",
          accepted, value, sleep_fall_cycle));
    check_wake_cause(sleep_fall_cycle);
    after_wake();
    random_traffic(20);
    drain();
  endtask

  // Sleep cleared again while a packet for port 1 is held: no entry
  task automatic test_sleep_cancel();
    dws_t values;
    sleep_setup();
    lane1.ready_percent = 0;
    for (int i = 0; i < 20; i++) lane_send(0, data_pkt(4'h9, 8 + (i % 4), $urandom_range(256, 1)));
    repeat (300) @(posedge clk);
    sleep_rises = 0;
    request_sleep(3'b001);
    repeat (300) @(posedge clk);
    cfg_read(SpaceRouter, 0, 5, 2, values);
    request_sleep(3'b000);
    lane1.ready_percent = 100;
    drain();
    repeat (500) @(posedge clk);
    check(sleep_rises == 0, "Sleep Ready rose after Sleep was cleared");
    cfg_read(SpaceRouter, 0, 0, 8, values);
    random_traffic(20);
    drain();
  endtask

  //--------------------------------------------------------------------------
  // Each wake source in Sleep, +source=pin, plug0, plug1, usb0 or usb1 and
  // +enable=0 or 1. A plug source's port is taken down before Sleep and its
  // unplug event acknowledged first. For the pin, a CTRL read is presented
  // in the first cycle in state 1.

  task automatic test_wake_source();
    string source;
    int enable;
    int port;
    int latency;
    int seen;
    int news;
    bit [2:0] bits;
    bit [31:0] value;
    longint accepted;
    if (!$value$plusargs("source=%s", source)) source = "pin";
    if (!$value$plusargs("enable=%d", enable)) enable = 1;
    port = (source == "plug1") ? 1 : 0;
    sleep_setup();
    if (source inside {"plug0", "plug1"}) begin
      seen = cm.hotplug_seen;
      if (port == 0) lane0.take_down();
      else lane1.take_down();
      model.unplug(2 * port + 1);
      repeat (1500) @(posedge clk);
      check(cm.hotplug_seen > seen, $sformatf("no unplug event for port %0d before Sleep", port));
    end

    bits = 3'b001;
    if (source inside {"plug0", "plug1"}) bits[1] = enable[0];
    if (source inside {"usb0", "usb1"}) bits[2] = enable[0];
    enter_sleep(bits);
    repeat (50) @(posedge clk);

    // The event
    seen = cm.hotplug_seen;
    news = cm.hotplug_write_cycle.size();
    wake_event_cycle = -1;
    wake_watch = 1;
    latency = (source inside {"plug0", "plug1"}) ? 2 : 1;
    case (source)
      "plug0": lane0.bring_up();
      "plug1": lane1.bring_up();
      "usb0": usb3_send(6, random_pkt(4'h2, 7'd0, 4));
      "usb1": usb3_send(7, random_pkt(4'h2, 7'd0, 4));
      default: begin
        while (irq === 1'b1) @(posedge clk);
        cm.hold_bus();
        pulse_wake();
        cm.read_direct(HiaCtrl, value, accepted);
        cm.release_bus();
        check(value[CtrlSleepBit] == asleep_at(accepted - 1), $sformatf(
              "CTRL read accepted in cycle %0d reads %08h, sleep_ready was %0d in the cycle before",
              accepted, value, asleep_at(accepted - 1)));
      end
    endcase
    if (source inside {"plug0", "plug1"}) model.link_up[2*port+1] = 1;
    repeat (300) @(posedge clk);
    wake_watch = 0;

    if (enable != 0 || source == "pin") begin
      $display("wake: %s event in cycle %0d, out of Sleep in cycle %0d", source, wake_event_cycle,
               sleep_fall_cycle);
      check(wake_event_cycle >= 0 && sleep_fall_cycle == wake_event_cycle + latency, $sformatf(
            "%s event in cycle %0d, sleep_ready fell in cycle %0d, expected %0d cycles later", source,
            wake_event_cycle, sleep_fall_cycle, latency));
    end else begin
      check(sleep_ready === 1'b1 && sleep_fall_cycle < sleep_rise_cycle, $sformatf(
            "%s event with its wake bit clear took the router out of Sleep", source));
      check(cm.hotplug_seen == seen, $sformatf("%0d Hot Plug Events in Sleep with Wake on Plug clear",
                                               cm.hotplug_seen - seen));
      pulse_wake();
      repeat (20) @(posedge clk);
    end
    check_wake_cause(sleep_fall_cycle);

    // A plug's event follows the wake
    if (source inside {"plug0", "plug1"}) begin
      int waited;
      waited = 0;
      while (cm.hotplug_seen == seen && waited < 3000) begin
        @(posedge clk);
        waited++;
      end
      check(cm.hotplug_seen > seen && cm.notif_log[cm.notif_log.size()-1][31] == 1'b0 &&
            cm.notif_log[cm.notif_log.size()-1][5:0] == 6'(2 * port + 1), $sformatf(
            "no plug event for port %0d after the wake", port));
      for (int i = news; i < cm.hotplug_write_cycle.size(); i++)
        check(cm.hotplug_write_cycle[i] >= 0 && !asleep_at(cm.hotplug_write_cycle[i]), $sformatf(
              "Hot Plug Event written to the receive ring in cycle %0d, in Sleep", cm.hotplug_write_cycle[i]));
      wait_synced();
    end
    after_wake();
    if (source inside {"plug0", "plug1"}) lane_paths();
    random_traffic(20);
    drain();
  endtask

  //--------------------------------------------------------------------------
  // Wake during entry

  // A packet for port 1 is held while Sleep is requested, so entry waits.
  // Port 1 is released in cycle r, and returns the first cycle after r in
  // which the router is idle.
  task automatic hold_and_request(output longint released);
    lane1.ready_percent = 0;
    lane_send(0, data_pkt(4'h9, 8, 64));
    repeat (100) @(posedge clk);
    request_sleep(3'b001);
    repeat (300) @(posedge clk);
    check(sleep_ready === 1'b0, "sleep_ready high with a packet held for port 1");
    released = cycle;
    lane1.ready_percent = 100;
  endtask

  // One round: the wake pin high in cycle c + offset, where c is the first
  // idle cycle after the release, predicted from the calibration round.
  // +hold=1 also takes port 0 down with DHP set, first seen in cycle c, so
  // entry waits two more cycles. The outcome is checked against the entry
  // and wake rules from what was seen.
  int race_idle_delay = -1;

  task automatic race_round(int offset, int idle_delay, bit hold, output int seen_offset);
    longint released;
    longint idle;
    longint entry;
    longint pin;
    longint stay;
    if (hold && !p0_link_up) begin
      lane0.bring_up();
      model.link_up[Port0] = 1;
      wait_synced();
      path_setup(Port0, 8, Port1, 16, 8, 1);
      repeat (50) @(posedge clk);
    end
    hold_and_request(released);
    pin = -1;
    fork
      if (idle_delay >= 0) begin
        while (cycle < released + idle_delay + offset - 1) @(posedge clk);
        pin = cycle + 1;
        pulse_wake();
      end
      if (hold && idle_delay >= 0) begin
        while (cycle < released + idle_delay - 2) @(posedge clk);
        lane0.take_down();
        model.unplug(Port0);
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
      // No kept wake: the router stays in Sleep
      check(sleep_ready === 1'b1 && sleep_fall_cycle < sleep_rise_cycle, $sformatf(
            "the router left Sleep in cycle %0d with the pin in cycle %0d, before the entry window",
            sleep_fall_cycle, pin));
      pulse_wake();
      repeat (20) @(posedge clk);
    end else begin
      stay = (pin < entry) ? entry + 1 : pin + 1;
      check(sleep_fall_cycle == stay, $sformatf(
            "pin in cycle %0d with Sleep entered in cycle %0d: sleep_ready fell in cycle %0d, expected %0d",
            pin, sleep_rise_cycle, sleep_fall_cycle, stay));
    end
    check_wake_cause(sleep_fall_cycle);
    after_wake();
    drain();
  endtask

  task automatic test_entry_race();
    int idle_delay;
    int seen_offset;
    int hold;
    int offsets[$];
    bit covered[int];
    if (!$value$plusargs("hold=%d", hold)) hold = 0;
    sleep_setup();
    if (hold != 0) cfg_write1(SpaceAdapter, Port0, 11, 32'h2);

    // Calibration: release to idle with nothing else going on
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
    write_wake_round();
  endtask

  // A write that clears Sleep in Sleep is a wake too. A write to ROUTER_CS_5
  // taken in the cycle after idle cannot be made from the ports, because a
  // request in progress keeps the router from being idle.
  task automatic write_wake_round();
    longint released;
    longint asked;
    if (!p0_link_up) begin
      lane0.bring_up();
      model.link_up[Port0] = 1;
      wait_synced();
      path_setup(Port0, 8, Port1, 16, 8, 1);
    end
    hold_and_request(released);
    wait_sleep_ready(2000);
    check(sleep_ready === 1'b1, "no entry after the release");
    model.sleeping = 1;
    repeat (50) @(posedge clk);
    asked = cycle;
    request_sleep(3'b000);
    model.wake();
    check(sleep_ready === 1'b0 && sleep_fall_cycle > asked, "a write clearing Sleep in Sleep did not wake the router");
    check_wake_cause(sleep_fall_cycle);
    after_wake();
    drain();
  endtask

  //--------------------------------------------------------------------------
  // Hot Plug Events near entry

  // Port 0 unplugged with Wake on Plug and DHP clear, first seen in cycle
  // c + at (+at=0 or 1), where c is the first idle cycle after the release.
  // No Hot Plug Event may be written to the receive ring while the router is
  // in Sleep. At 0 the router stays Enumerated and enters Sleep only after
  // the event is acknowledged; at 1 it enters Sleep in cycle c + 2 and the
  // event waits for the next wake.
  task automatic test_hpe_entry();
    int at;
    int seen_offset;
    int seen;
    int news;
    int waited;
    longint released;
    longint idle;
    longint change;
    if (!$value$plusargs("at=%d", at)) at = 0;
    sleep_setup();
    race_round(0, -1, 0, seen_offset);
    check(race_idle_delay > 0, "no idle cycle after the release in the calibration round");

    seen = cm.hotplug_seen;
    news = cm.hotplug_write_cycle.size();
    hold_and_request(released);
    change = released + race_idle_delay + at;
    while (cycle < change - 2) @(posedge clk);
    lane0.take_down();
    model.unplug(Port0);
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
      check(cm.hotplug_seen == seen, "Hot Plug Event taken by the CM while the router was in Sleep");
    end
    repeat (100) @(posedge clk);
    if (sleep_ready === 1'b1) begin
      pulse_wake();
      repeat (20) @(posedge clk);
    end

    waited = 0;
    while (cm.hotplug_seen == seen && waited < 3000) begin
      @(posedge clk);
      waited++;
    end
    check(cm.hotplug_seen == seen + 1 && cm.notif_log[cm.notif_log.size()-1][31] == 1'b1 &&
          cm.notif_log[cm.notif_log.size()-1][5:0] == 6'(Port0), $sformatf(
          "%0d Hot Plug Events after the unplug of port 0, expected its unplug event once",
          cm.hotplug_seen - seen));
    for (int i = news; i < cm.hotplug_write_cycle.size(); i++)
      check(cm.hotplug_write_cycle[i] >= 0 && !asleep_at(cm.hotplug_write_cycle[i]), $sformatf(
            "Hot Plug Event written to the receive ring in cycle %0d, in Sleep", cm.hotplug_write_cycle[i]));
    check_wake_cause(sleep_fall_cycle);
    after_wake();

    lane0.bring_up();
    model.link_up[Port0] = 1;
    wait_synced();
    lane_paths();
    random_traffic(20);
    drain();
  endtask

  //--------------------------------------------------------------------------
  // Design version in the VSEC

  task automatic test_version();
    dws_t values;
    cfg_read(SpaceRouter, 0, 12, 4, values);
    check(values.size() == 4 && values[3] == RefVersion, $sformatf(
          "VSEC DW 0Fh reads %08h, expected version 1.1 (%08h)", values.size() == 4 ? values[3] : 0,
          RefVersion));
  endtask
