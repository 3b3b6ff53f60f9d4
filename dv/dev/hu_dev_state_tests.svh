// Upstream loss, Sleep and wake tests of the device build

  task automatic lane_paths();
    for (int k = 0; k < 4; k++) begin
      path_setup(Down1, 8 + k, Down2, 16 + k, 8, k + 1);
      path_setup(Down2, 8 + k, Down1, 16 + k, 8, k + 1);
    end
    repeat (50) @(posedge clk);
  endtask

  task automatic read_all_spaces();
    dws_t values;
    cfg_read(SpaceRouter, 0, 0, 16, values);
    for (int adp = 0; adp <= model.max_adapter(); adp++) cfg_read(SpaceAdapter, adp, 0, model.adapter_dws(adp), values);
  endtask

  // Enumeration, then traffic between the downstream ports
  task automatic test_dev_enum();
    start_all();
    read_all_spaces();
    lane_paths();
    lane1.ready_percent = 70;
    lane2.ready_percent = 70;
    for (int i = 0; i < 300; i++)
      lane_send(1 + $urandom_range(1), data_pkt(4'h9, 8 + $urandom_range(3), $urandom_range(256, 1)));
    drain();
  endtask

  //--------------------------------------------------------------------------
  // Downstream transmit sides at upstream loss

  // The router forwards as usual up to the end of the loss cycle, two cycles
  // after p0_link_up falls, so only beats taken after it are judged. A beat
  // presented before then must stay unchanged until it is taken, so an eop
  // beat still waiting on ready delivers its packet intact. Every other
  // packet of old traffic must end poisoned or not at all.
  bit loss_watch = 0;
  longint loss_cycle = -1;
  bit held_eop[3];
  logic [255:0] held_data[3];
  logic [8:0] held_framing[3];
  int held_delivered[3];
  int intact_after[3];
  int changed_after[3];

  function automatic void arm_loss_watch();
    loss_watch = 1;
    loss_cycle = -1;
    for (int p = 0; p < 3; p++) begin
      held_eop[p] = 0;
      held_delivered[p] = 0;
      intact_after[p] = 0;
      changed_after[p] = 0;
    end
  endfunction

  // Start, end and their DWs of a transmit beat, to see it unchanged
  function automatic logic [8:0] tx_framing(int port);
    return {pin_tx_sop[port], pin_tx_sop_dw[port], pin_tx_eop[port], pin_tx_eop_dw[port],
            pin_tx_poison[port]};
  endfunction

  // The end in a beat that is waiting, of an open packet or of a packet of
  // one beat, leaves with it. A start behind the end of an open packet is
  // then completed with zeros and poisoned like any other packet that started.
  function automatic void held_at_loss(int port);
    held_eop[port] = pin_tx_valid[port] && !pin_tx_ready[port] && !pin_tx_poison[port] &&
        pin_tx_eop[port];
    held_data[port] = pin_tx_data[port];
    held_framing[port] = tx_framing(port);
  endfunction

  function automatic void beat_after_loss(int port, bit judged);
    bit one_beat;
    if (!(pin_tx_valid[port] && pin_tx_ready[port])) return;
    one_beat = pin_tx_sop[port] && pin_tx_eop[port] && pin_tx_eop_dw[port] >= pin_tx_sop_dw[port];
    if (held_eop[port]) begin
      held_eop[port] = 0;
      if (pin_tx_data[port] !== held_data[port] || tx_framing(port) !== held_framing[port])
        changed_after[port]++;
      else held_delivered[port]++;
      return;
    end
    if (judged && !pin_tx_poison[port] && (one_beat || ends_open(
        pin_tx_sop[port], pin_tx_eop[port], pin_tx_sop_dw[port], pin_tx_eop_dw[port])))
      intact_after[port]++;
  endfunction

  always @(posedge clk) begin
    if (!rst && loss_watch) begin
      if (loss_cycle < 0 && !p0_link_up) loss_cycle = cycle;
      if (loss_cycle >= 0) begin
        for (int p = 1; p < 3; p++) begin
          if (cycle > loss_cycle) beat_after_loss(p, cycle > loss_cycle + 2);
          if (cycle <= loss_cycle + 2 && !held_eop[p]) held_at_loss(p);
        end
      end
    end
  end

  task automatic check_loss_watch();
    for (int p = 1; p < 3; p++) begin
      check(changed_after[p] == 0, $sformatf(
            "port %0d: the eop beat waiting at upstream loss (cycle %0d) changed before it was taken",
            p, loss_cycle));
      check(intact_after[p] == 0, $sformatf(
            "port %0d: %0d packets of old traffic delivered intact after upstream loss at cycle %0d",
            p, intact_after[p], loss_cycle));
      if ($test$plusargs("hold_eop") && p == 1)
        check(held_delivered[p] == 1, "port 1: the eop beat waiting at upstream loss was not delivered");
      if (held_delivered[p] != 0)
        $display("loss: port %0d delivered the packet whose eop beat was waiting at the loss", p);
    end
  endtask

  // Ready is dropped behind an eop beat of port 1, so that the beat is still
  // waiting in the cycle of the loss. Signals are sampled at the falling
  // edge to stay clear of the router's own updates.
  task automatic hold_eop_on_port1(int ready);
    bit waiting;
    int waited;
    waiting = 0;
    for (int tries = 0; tries < 200 && !waiting; tries++) begin
      lane1.ready_percent = ready;
      waited = 0;
      do begin
        @(negedge clk);
        waited++;
      end while (!(p1_tx_valid && p1_tx_eop && !p1_tx_poison) && waited < 500);
      lane1.ready_percent = 0;
      repeat (2) @(negedge clk);
      waiting = p1_tx_valid && p1_tx_eop && !p1_tx_poison && !p1_tx_ready;
    end
    check(waiting, "no eop beat could be held waiting on port 1");
  endtask

  // Upstream loss in mid-traffic: registers back to reset, no old packet
  // delivered intact but one whose last beat was already waiting on the
  // lane, Link Recovery on the ports that stay up, no cell held at the resync
  task automatic test_dev_loss();
    dws_t values;
    longint lr_at[3];
    int ready;
    if (!$value$plusargs("ready=%d", ready)) ready = 30;
    start_all();
    lane_paths();
    lane1.ready_percent = ready;
    lane2.ready_percent = ready;
    for (int i = 0; i < 300; i++)
      lane_send(1 + $urandom_range(1), data_pkt(4'h9, 8 + $urandom_range(3), $urandom_range(256, 1)));
    repeat (600) @(posedge clk);
    if ($test$plusargs("hold_eop")) hold_eop_on_port1(ready);

    // Upstream loss
    allow_loss_all();
    lane1.send_q.delete();
    lane2.send_q.delete();
    lane1.held_at_sync = -1;
    lane2.held_at_sync = -1;
    arm_loss_watch();
    port_down(0);
    repeat (2) @(posedge clk);
    lane1.ready_percent = 100;
    lane2.ready_percent = 100;
    model.reset();
    cm_forget();
    forget_counts();
    lr_at[1] = -1;
    lr_at[2] = -1;
    repeat (300) begin
      @(posedge clk);
      if (p1_lr_req && lr_at[1] < 0) lr_at[1] = cycle;
      if (p2_lr_req && lr_at[2] < 0) lr_at[2] = cycle;
    end
    forget_expected();
    check_loss_watch();
    $display("loss: upstream loss at cycle %0d, Link Recovery requested %0d and %0d cycles after it",
             loss_cycle, lr_at[1] - loss_cycle, lr_at[2] - loss_cycle);
    check(lr_at[1] >= 0 && lr_at[2] >= 0,
          "no Link Recovery request on a downstream port within 300 cycles of upstream loss");
    repeat (600) @(posedge clk);
    loss_watch = 0;
    check(lane1.held_at_sync == 0 && lane2.held_at_sync == 0, $sformatf(
          "cells still held at the resync after upstream loss: %0d and %0d", lane1.held_at_sync,
          lane2.held_at_sync));
    check(u0_remote_term === 1'b0, "remote termination kept after upstream loss");

    // Plugged again: every register at reset, every path gone
    port_up(0);
    wait_port_synced(1);
    wait_port_synced(2);
    repeat (500) @(posedge clk);
    read_all_spaces();
    cfg_read(SpacePath, Down1, 16, 8, values);
    cfg_read(SpacePath, Down2, 16, 8, values);
    enumerate();
    lane_paths();
    for (int i = 0; i < 100; i++)
      lane_send(1 + $urandom_range(1), data_pkt(4'h9, 8 + $urandom_range(3), $urandom_range(256, 1)));
    drain();
  endtask

  //--------------------------------------------------------------------------
  // Sleep once the buffers are empty, then wake to Uninitialized Plugged

  task automatic test_dev_sleep();
    dws_t values;
    int waited;
    start_all();
    lane_paths();
    for (int i = 0; i < 40; i++) lane_send(1, data_pkt(4'h9, 8 + (i % 4), $urandom_range(256, 1)));
    drain();
    check(sleep_ready === 1'b0, "sleep_ready high before Sleep was requested");
    cfg_write1(SpaceRouter, 0, 5, 32'h8000_0001);
    waited = 0;
    while (sleep_ready !== 1'b1 && waited < 2000) begin
      @(posedge clk);
      waited++;
    end
    check(sleep_ready === 1'b1, "sleep_ready not set within 2,000 cycles of the Sleep request");
    model.sleeping = 1;
    cfg_read(SpaceRouter, 0, 0, 8, values);
    @(posedge clk);
    wake <= 1;
    @(posedge clk);
    wake <= 0;
    repeat (20) @(posedge clk);
    model.wake();
    check(sleep_ready === 1'b0, "sleep_ready still high after wake");
    cfg_read(SpaceRouter, 0, 0, 8, values);
    cfg_read(SpacePath, Down1, 16, 8, values);
    for (int i = 0; i < 20; i++) lane_send(2, data_pkt(4'h9, 8 + (i % 4), $urandom_range(256, 1)));
    drain();
  endtask

  //--------------------------------------------------------------------------
  // Disconnect target on the cleared state itself

  longint cleared_after = -1;
  longint stores_after = -1;
  bit cleared_before_loss = 0;

  always @(posedge clk) begin
    if (!rst && loss_watch) begin
      if (loss_cycle < 0 && p0_link_up) cleared_before_loss = dut.u_state_chk.stores_clear;
      if (loss_cycle >= 0 && stores_after < 0 && dut.u_state_chk.stores_clear === 1'b1)
        stores_after = cycle - loss_cycle;
      if (loss_cycle >= 0 && cleared_after < 0 && dut.u_state_chk.disconnect_clear === 1'b1)
        cleared_after = cycle - loss_cycle;
    end
  end

  // Load on every adapter, a Start and two Middles of a USB3 data packet at
  // the reassembly, an error notification left unacknowledged, then upstream
  // loss. The figure is the first cycle after the loss cycle in which every
  // path is invalid, every store empty and every credit counter reset.
  task automatic test_loss_target();
    dws_t none;
    dws_t values;
    int limit;
    if (!$value$plusargs("limit=%d", limit)) limit = 300;
    start_all(1);
    permutation_paths(20, 20);
    usb3_path(1, 12);

    acks_enabled = 0;
    ctl_down(PdfRead, 56'h0403, none, req_dw3(SpaceRouter, 0, 0, 1, 0));

    lane0.ready_percent = 20;
    lane1.ready_percent = 0;
    lane2.ready_percent = 20;
    usb.ready_percent = 0;
    for (int i = 0; i < 100; i++)
      for (int port = 0; port < 3; port++)
        lane_send(port, data_pkt(4'h9, 8 + $urandom_range(3), $urandom_range(256, 1)));
    for (int i = 0; i < 4; i++) usb3_send(usb3_item(4'h4, $urandom_range(1044, 300)));
    usb3_from_lane(1, 12, usb3_item(4'h4, 1044), 3);
    repeat (1000) @(posedge clk);

    // Upstream loss once the partners have handed over everything
    allow_loss_all();
    lane0.send_q.delete();
    lane1.send_q.delete();
    lane2.send_q.delete();
    usb.send_q.delete();
    while (!lanes_idle()) @(posedge clk);
    cleared_after = -1;
    stores_after = -1;
    arm_loss_watch();
    port_down(0);
    repeat (2) @(posedge clk);
    lane1.ready_percent = 100;
    lane2.ready_percent = 100;
    usb.ready_percent = 100;
    model.reset();
    cm_forget();
    u3_open = 0;
    forget_counts();
    repeat (2000) @(posedge clk);
    forget_expected();
    check_loss_watch();
    $display("loss target: upstream loss at cycle %0d", loss_cycle);

    $display("loss target: stores clear %0d cycles and every credit counter reset %0d cycles after upstream loss",
             stores_after, cleared_after);
    check(!cleared_before_loss, "cleared state reported while the router was loaded");
    check(cleared_after >= 0 && cleared_after <= limit, $sformatf(
          "cleared state reached %0d cycles after upstream loss, limit %0d", cleared_after, limit));
    loss_watch = 0;

    // Plugged again: nothing left configured, new paths carry traffic
    acks_enabled = 1;
    repeat (600) @(posedge clk);
    port_up(0);
    enumerate();
    for (int adp = 1; adp < 8; adp += 2) cfg_read(SpacePath, adp, 0, 60, values);
    for (int adp = 1; adp < 8; adp += 2) cfg_read(SpacePath, adp, 60, 60, values);
    wait_port_synced(1);
    wait_port_synced(2);
    lane_paths();
    for (int i = 0; i < 100; i++)
      lane_send(1 + (i % 2), data_pkt(4'h9, 8 + $urandom_range(3), $urandom_range(256, 1)));
    drain();
  endtask

  //--------------------------------------------------------------------------
  // Disconnect target with partners that answer at different times

  // A 254-byte packet from port 2 to port 1, of which port 1 takes two beats
  // before its ready falls, then upstream loss. Port 2's partner answers
  // lr_req at once. Port 1's partner answers five cycles later and raises
  // its ready after the Recovery. Port 2's credits are set again before port
  // 1's egress lets go of the packet, yet every store must empty and each
  // lane egress reach its link-down credits within 300 cycles of the loss.
  task automatic test_loss_clear_two_partners();
    int taken;
    int poisoned;
    longint lr_at;
    longint stores_at;
    longint credits_at[3];
    longint clear_at;
    int both;
    start_all();
    lane_paths();
    lane1.auto_recovery = 0;
    lane1.ready_percent = 0;
    lane2.recovery_cycles = 10;
    lane_send(2, data_pkt(4'h9, 8, 254));
    while (!p1_tx_valid) @(negedge clk);

    // a ready of two cycles, then low
    taken = 0;
    fork
      begin
        lane1.ready_percent = 100;
        @(negedge clk);
        @(negedge clk);
        lane1.ready_percent = 0;
      end
      repeat (6) begin
        @(posedge clk);
        if (p1_tx_valid && p1_tx_ready) taken++;
      end
    join
    check(taken == 2, $sformatf("loss_clear_two_partners: port 1 took %0d beats, 2 wanted", taken));
    check(p1_tx_valid === 1'b1, "loss_clear_two_partners: no beat waiting on port 1 at the loss");
    poisoned = lane1.poisoned_count + lane1.partial_count;

    // Upstream loss
    allow_loss_all();
    stores_at = -1;
    credits_at = '{-1, -1, -1};
    clear_at = -1;
    both = 0;
    arm_loss_watch();
    port_down(0);
    fork
      begin
        while (p1_lr_req !== 1'b1) @(posedge clk);
        lr_at = cycle;
        repeat (4) @(posedge clk);
        lane1.recover();
        lane1.ready_percent = 100;
      end
      begin
        // first cycles after the loss in which each flag was seen high
        while (loss_cycle < 0) @(posedge clk);
        while (cycle <= loss_cycle + 310) begin
`ifndef HU_GATE_NETLIST
          if (stores_at < 0 && dut.u_state_chk.stores_clear === 1'b1) stores_at = cycle - loss_cycle;
          for (int p = 0; p < 3; p++)
            if (credits_at[p] < 0 && dut.u_state_chk.credits_clear[p] === 1'b1)
              credits_at[p] = cycle - loss_cycle;
          if (clear_at < 0 && dut.u_state_chk.disconnect_clear === 1'b1)
            clear_at = cycle - loss_cycle;
          if (dut.u_state_chk.stores_clear === 1'b1 && (&dut.u_state_chk.credits_clear) === 1'b1)
            both++;
`endif
          @(posedge clk);
        end
      end
      begin
        repeat (2) @(posedge clk);
        model.reset();
        cm_forget();
        forget_counts();
      end
    join
    forget_expected();
    loss_watch = 0;

    $display("loss_clear_two_partners: loss at cycle %0d, lr_req on port 1 %0d cycles after it",
             loss_cycle, lr_at - loss_cycle);
    $display("loss_clear_two_partners: stores clear %0d, credits clear %0d, %0d and %0d, target %0d cycles after the loss",
             stores_at, credits_at[0], credits_at[1], credits_at[2], clear_at);
    $display("loss_clear_two_partners: %0d cycles with stores and every credit clear at once",
             both);
    check(stores_at >= 0 && stores_at <= 300, $sformatf(
          "loss_clear_two_partners: stores clear %0d cycles after the loss", stores_at));
    for (int p = 0; p < 3; p++)
      check(credits_at[p] >= 0 && credits_at[p] <= 300, $sformatf(
            "loss_clear_two_partners: port %0d credits at link-down values %0d cycles after the loss",
            p, credits_at[p]));
    check(clear_at >= 0 && clear_at <= 300, $sformatf(
          "loss_clear_two_partners: disconnect_clear %0d cycles after the loss", clear_at));
    check(lane1.poisoned_count + lane1.partial_count > poisoned,
          "loss_clear_two_partners: the cut packet reached port 1's partner neither poisoned nor partial");
    check(intact_after[1] == 0, "loss_clear_two_partners: the cut packet left port 1 intact");

    // Plugged again, with paths and traffic
    lane1.auto_recovery = 1;
    lane2.recovery_cycles = 20;
    port_up(0);
    wait_port_synced(1);
    wait_port_synced(2);
    enumerate();
    lane_paths();
    for (int i = 0; i < 40; i++)
      lane_send(1 + $urandom_range(1), data_pkt(4'h9, 8 + $urandom_range(3), $urandom_range(256, 1)));
    drain();
  endtask

  //--------------------------------------------------------------------------
  // Sleep entry with packets in the stores

  longint last_eop_cycle = -1;
  longint sleep_rise_cycle = -1;
  longint sleep_fall_cycle = -1;
  int sleep_rises = 0;
  int data_after_rise = 0;
  bit sleep_seen = 0;
  longint idle_rise_cycle = -1;
  bit idle_seen = 0;

  always @(posedge clk) begin
    if (!rst) begin
      if (p0_tx_valid && p0_tx_ready && p0_tx_eop || p1_tx_valid && p1_tx_ready && p1_tx_eop ||
          p2_tx_valid && p2_tx_ready && p2_tx_eop)
        last_eop_cycle = cycle;
      if (sleep_seen && (p1_tx_valid && p1_tx_ready || p2_tx_valid && p2_tx_ready)) data_after_rise++;
      if (dut.u_state_chk.sleep_idle === 1'b1 && !idle_seen) idle_rise_cycle = cycle;
      idle_seen = (dut.u_state_chk.sleep_idle === 1'b1);
      if (sleep_ready === 1'b1 && !sleep_seen) begin
        sleep_rises++;
        sleep_rise_cycle = cycle;
      end
      if (sleep_ready !== 1'b1 && sleep_seen) sleep_fall_cycle = cycle;
      sleep_seen = (sleep_ready === 1'b1);
    end
  end

  // Port 2 holds its ready low, so packets from port 1 wait in the ingress
  // buffer and the output buffer of port 2 while Sleep is requested
  task automatic fill_toward_port2(int count);
    lane2.ready_percent = 0;
    for (int i = 0; i < count; i++)
      lane_send(1, data_pkt(4'h9, 8 + (i % 4), $urandom_range(256, 1)));
    repeat (200) @(posedge clk);
    check(lanes_idle(), "port 1 could not hand over every packet held for port 2");
  endtask

  task automatic wait_sleep_ready(int limit);
    int waited;
    waited = 0;
    while (sleep_ready !== 1'b1 && waited < limit) begin
      @(posedge clk);
      waited++;
    end
  endtask

  task automatic pulse_wake();
    @(posedge clk);
    wake <= 1;
    @(posedge clk);
    wake <= 0;
  endtask

  task automatic test_sleep_busy();
    dws_t values;
    start_all();
    lane_paths();
    fill_toward_port2(20);

    sleep_rises = 0;
    data_after_rise = 0;
    cfg_write1(SpaceRouter, 0, 5, 32'h8000_0001);
    repeat (500) @(posedge clk);
    check(sleep_rises == 0, "Sleep Ready rose while packets were held for port 2");
    cfg_read(SpaceRouter, 0, 6, 1, values);

    // Release port 2: Sleep Ready may rise only after the last packet left
    lane2.ready_percent = 100;
    wait_sleep_ready(5000);
    repeat (2) @(posedge clk);
    check(sleep_rises == 1, $sformatf("Sleep Ready rose %0d times after port 2 drained", sleep_rises));
    $display("sleep: Sleep Ready rose %0d cycles after the last packet left", sleep_rise_cycle -
             last_eop_cycle);
    $display("sleep: idle from cycle %0d, Sleep Ready from cycle %0d, last packet left in cycle %0d",
             idle_rise_cycle, sleep_rise_cycle, last_eop_cycle);
    check(sleep_rise_cycle > last_eop_cycle, "Sleep Ready rose before the last packet left");
    check(idle_rise_cycle > last_eop_cycle && sleep_rise_cycle == idle_rise_cycle + 2, $sformatf(
          "Sleep Ready rose in cycle %0d, idle rose in cycle %0d", sleep_rise_cycle, idle_rise_cycle));
    drain();
    check(data_after_rise == 0, $sformatf("%0d beats left the downstream ports after Sleep Ready rose",
                                          data_after_rise));
    model.sleeping = 1;
    cfg_read(SpaceRouter, 0, 0, 8, values);

    pulse_wake();
    repeat (20) @(posedge clk);
    model.wake();
    check(sleep_ready === 1'b0, "sleep_ready still high after wake");
    cfg_read(SpaceRouter, 0, 0, 8, values);
    for (int i = 0; i < 20; i++) lane_send(2, data_pkt(4'h9, 8 + (i % 4), $urandom_range(256, 1)));
    drain();
  endtask

  // Sleep cleared again before the stores empty: the router stays Enumerated
  task automatic test_sleep_cancel();
    dws_t values;
    start_all();
    lane_paths();
    fill_toward_port2(20);
    sleep_rises = 0;
    cfg_write1(SpaceRouter, 0, 5, 32'h8000_0001);
    repeat (200) @(posedge clk);
    cfg_write1(SpaceRouter, 0, 5, 32'h8000_0000);
    lane2.ready_percent = 100;
    drain();
    repeat (500) @(posedge clk);
    check(sleep_rises == 0, "Sleep Ready rose after Sleep was cleared");
    cfg_read(SpaceRouter, 0, 0, 8, values);
    for (int i = 0; i < 20; i++) lane_send(2, data_pkt(4'h9, 8 + (i % 4), $urandom_range(256, 1)));
    drain();
  endtask

  // Upstream loss in Sleep: state 0 with every register at reset from the
  // second cycle after the loss, and the wake pin is ignored outside Sleep
  task automatic test_sleep_loss();
    dws_t values;
    start_all();
    lane_paths();
    cfg_write1(SpaceRouter, 0, 5, 32'h8000_0001);
    wait_sleep_ready(2000);
    check(sleep_ready === 1'b1, "sleep_ready not set within 2,000 cycles of the Sleep request");
    model.sleeping = 1;
    cfg_read(SpaceRouter, 0, 6, 1, values);

    arm_loss_watch();
    sleep_fall_cycle = -1;
    port_down(0);
    model.reset();
    cm_forget();
    forget_counts();
    repeat (20) @(posedge clk);
    loss_watch = 0;
    check(sleep_fall_cycle - loss_cycle == 3, $sformatf(
          "sleep_ready fell %0d cycles after the first cycle of upstream loss, expected 3",
          sleep_fall_cycle - loss_cycle));

    pulse_wake();
    repeat (20) @(posedge clk);
    port_up(0);
    read_all_spaces();
    cfg_read(SpacePath, Down1, 16, 8, values);
    enumerate();
    wait_port_synced(1);
    wait_port_synced(2);
    lane_paths();
    for (int i = 0; i < 40; i++)
      lane_send(1 + (i % 2), data_pkt(4'h9, 8 + $urandom_range(3), $urandom_range(256, 1)));
    drain();
  endtask

  // A Read Request whose first beat reaches port 0 in the first cycle after
  // the wake pulse
  task automatic test_wake_access();
    dws_t values;
    dws_t none;
    dws_t body;
    dws_t want;
    ref_pkt packet;
    int action;
    int out_adp;
    int waited;
    bit found;
    start_all();
    lane_paths();
    cfg_write1(SpaceRouter, 0, 5, 32'h8000_0001);
    wait_sleep_ready(2000);
    check(sleep_ready === 1'b1, "sleep_ready not set within 2,000 cycles of the Sleep request");
    model.sleeping = 1;
    repeat (50) @(posedge clk);
    while (!lanes_idle()) @(posedge clk);

    // Wake is high in one cycle and the request starts in the next
    model.wake();
    body = make_ctl(own_route(), req_dw3(SpaceRouter, 0, 0, 8, cm_seq), none);
    want = model.control_down(PdfRead, body, action, out_adp);
    packet = ctl_pkt(PdfRead, body);
    @(posedge clk);
    wake <= 1;
    @(posedge clk);
    wake <= 0;
    lane0.drive_packet_now(packet);
    waited = 0;
    found = 0;
    while (!found && waited < 3000) begin
      @(posedge clk);
      waited++;
      for (int i = 0; i < ctl_rx.size() && !found; i++) begin
        dws_t got;
        got = bytes_to_dws(ctl_rx[i].data);
        if (ctl_rx[i].pdf == PdfRead && got.size() >= 4 && got[2] == body[2]) begin
          found = 1;
          check(got.size() == want.size(), $sformatf("read after wake: %0d DWs, expected %0d",
                                                    got.size(), want.size()));
          for (int d = 3; d < got.size() - 1 && d < want.size() - 1; d++)
            check(got[d] == want[d], $sformatf("read after wake: register %0h is %08h, expected %08h",
                                               d - 3, got[d], want[d]));
          ctl_rx.delete(i);
        end
      end
    end
    check(found, "no answer to the read that arrived in the first cycle after wake");
    cm_seq = cm_seq + 1;
    check(sleep_ready === 1'b0, "sleep_ready still high after wake");

    cfg_read(SpaceRouter, 0, 0, 8, values);
    enumerate();
    for (int i = 0; i < 20; i++) lane_send(2, data_pkt(4'h9, 8 + (i % 4), $urandom_range(256, 1)));
    drain();
  endtask

  //--------------------------------------------------------------------------
  // Upstream loss with both downstream ports unplugged at the same time

  // +gap=N takes the downstream ports down N cycles ahead of the upstream
  // port, so their Hot Plug Events are queued at the loss. No event from
  // before the loss may reach the CM after it.
  task automatic test_loss_unplug();
    int gap;
    int mark;
    int news;
    if (!$value$plusargs("gap=%d", gap)) gap = 0;
    start_all(1);
    lane_paths();
    for (int i = 0; i < 40; i++)
      lane_send(1 + (i % 2), data_pkt(4'h9, 8 + $urandom_range(3), $urandom_range(256, 1)));
    drain();

    mark = hotplug_log.size();
    news = events_new;
    allow_loss_all();
    arm_loss_watch();
    fork
      lane1.take_down();
      lane2.take_down();
      begin
        repeat (gap) @(posedge clk);
        lane0.take_down();
      end
    join
    model.link_up[Up] = 0;
    model.link_up[Down1] = 0;
    model.link_up[Down2] = 0;
    model.reset();
    repeat (300) @(posedge clk);
    loss_watch = 0;
    $display("loss with unplug: downstream ports down %0d cycles ahead of upstream loss at cycle %0d",
             gap, loss_cycle);

    // The upstream port returns and the router is enumerated again
    port_up(0);
    cm_forget();
    repeat (600) @(posedge clk);
    check(events_new == news, $sformatf("%0d events reached the CM after upstream loss, before enumeration",
                                        events_new - news));
    enumerate();
    repeat (1500) @(posedge clk);
    check(hotplug_count(Down1, 1, mark) == 0 && hotplug_count(Down2, 1, mark) == 0, $sformatf(
          "unplug events from before upstream loss sent after it: %0d for adapter 3, %0d for adapter 5",
          hotplug_count(Down1, 1, mark), hotplug_count(Down2, 1, mark)));

    // Plugged again: one plug event each, and traffic between them
    mark = hotplug_log.size();
    port_up(1);
    expect_hotplug(Down1, 0, mark, "port 1 plugged after upstream loss");
    mark = hotplug_log.size();
    port_up(2);
    expect_hotplug(Down2, 0, mark, "port 2 plugged after upstream loss");
    lane_paths();
    for (int i = 0; i < 40; i++)
      lane_send(1 + (i % 2), data_pkt(4'h9, 8 + $urandom_range(3), $urandom_range(256, 1)));
    drain();
  endtask

  //--------------------------------------------------------------------------
  // Wake sources

  // First cycle of each wake event and the first cycle out of Sleep
  longint wake_event_cycle = -1;
  bit wake_watch = 0;
  bit [2:0] wake_lines_seen;

  always @(posedge clk) begin
    if (!rst && wake_watch && wake_event_cycle < 0) begin
      if (wake === 1'b1 || u0_in_valid === 1'b1 || {p2_link_up, p1_link_up} != wake_lines_seen[2:1])
        wake_event_cycle = cycle;
    end
    wake_lines_seen = {p2_link_up, p1_link_up, 1'b0};
  end

  // +source=pin, plug, unplug or usb3 and +enable=0 or 1. Port 2 is taken
  // down before Sleep for the plug case, and its unplug event is
  // acknowledged first, because a queued event keeps the router awake.
  task automatic test_wake_source();
    dws_t values;
    string source;
    int enable;
    int latency;
    int mark;
    bit [31:0] sleep_word;
    if (!$value$plusargs("source=%s", source)) source = "pin";
    if (!$value$plusargs("enable=%d", enable)) enable = 1;
    start_all();
    lane_paths();
    usb3_path(1, 12);
    if (source == "plug") begin
      mark = hotplug_log.size();
      port_down(2);
      expect_hotplug(Down2, 1, mark, "port 2 unplugged before Sleep");
      model.unplug(Down2);
    end

    sleep_word = 32'h8000_0001;
    if (source inside {"plug", "unplug"}) sleep_word[1] = enable[0];
    if (source == "usb3") sleep_word[2] = enable[0];
    sleep_rises = 0;
    cfg_write1(SpaceRouter, 0, 5, sleep_word);
    wait_sleep_ready(3000);
    check(sleep_ready === 1'b1, "sleep_ready not set within 3,000 cycles of the Sleep request");
    model.sleeping = 1;
    cfg_read(SpaceRouter, 0, 5, 2, values);
    repeat (50) @(posedge clk);

    // The event
    mark = hotplug_log.size();
    sleep_fall_cycle = -1;
    wake_event_cycle = -1;
    wake_watch = 1;
    latency = (source inside {"plug", "unplug"}) ? 2 : 1;
    case (source)
      "plug": port_up(2);
      "unplug": port_down(1);
      "usb3": usb3_send(usb3_item(4'h2, 4));
      default: pulse_wake();
    endcase
    repeat (300) @(posedge clk);
    wake_watch = 0;
    if (source == "unplug") model.unplug(Down1);

    if (enable != 0 || source == "pin") begin
      $display("wake: %s event in cycle %0d, out of Sleep in cycle %0d", source, wake_event_cycle,
               sleep_fall_cycle);
      check(wake_event_cycle >= 0 && sleep_fall_cycle == wake_event_cycle + latency, $sformatf(
            "%s event in cycle %0d, sleep_ready fell in cycle %0d, expected %0d cycles later", source,
            wake_event_cycle, sleep_fall_cycle, latency));
    end else begin
      check(sleep_ready === 1'b1 && sleep_fall_cycle < 0, $sformatf(
            "%s event with its wake bit clear took the router out of Sleep", source));
      cfg_read(SpaceRouter, 0, 6, 1, values);
      pulse_wake();
      repeat (20) @(posedge clk);
    end
    model.wake();
    check(sleep_ready === 1'b0, "sleep_ready still high after the wake");
    if (source == "plug") expect_hotplug(Down2, 0, mark, "port 2 plugged in Sleep");
    if (source == "unplug") expect_hotplug(Down1, 1, mark, "port 1 unplugged in Sleep");
    cfg_read(SpaceRouter, 0, 0, 8, values);
    enumerate();
    if (source != "unplug")
      for (int i = 0; i < 20; i++) lane_send(1, data_pkt(4'h9, 8 + (i % 4), $urandom_range(256, 1)));
    drain();
  endtask
