// PCIe rate through the cable beside a loaded USB3 tunnel

  localparam int RateWindow = 20_000;
  localparam int RateWarmUp = 3000;
  localparam real RateTarget = 17.8;
  localparam real ClockMhz = 450.0;

  // Data link layer bytes as the PCIe port carries them. A TLP is its
  // sequence number (2), a four-DW header (16), 256 payload bytes and the
  // LCRC (4). An Ack DLLP is its four bytes and a 16-bit CRC.
  localparam int RateTlpBytes = 278;
  localparam int RateAckBytes = 6;
  localparam int RateUsb3Bytes = 1044;

  bit rate_feed = 0;
  bit rate_usb3_feed = 0;
  int rate_usb3_period = 0;

  // Port and lane activity, index 1 toward the device and 0 toward the host
  longint rate_usb3_bytes[2] = '{0, 0};
  longint rate_pcie_beats[2] = '{0, 0};
  longint rate_lane_beats[2] = '{0, 0};
  longint rate_lane_held[2] = '{0, 0};
  longint rate_lane_idle[2] = '{0, 0};

  // Started by the test rather than as always blocks, so that the other
  // tests keep their random streams
  task automatic rate_watch_ports();
    forever begin
      @(posedge clk);
      if (rst) continue;
      if (d_u0_out_valid && d_u0_out_ready) rate_usb3_bytes[1] += d_u0_out_bytes;
      if (h_u0_out_valid && h_u0_out_ready) rate_usb3_bytes[0] += h_u0_out_bytes;
      if (d_pe0_out_valid) rate_pcie_beats[1]++;
      if (h_pe0_out_valid) rate_pcie_beats[0]++;
      if (h_p0_tx_valid && h_p0_tx_ready) rate_lane_beats[1]++;
      if (d_p0_tx_valid && d_p0_tx_ready) rate_lane_beats[0]++;
      if (h_p0_tx_valid && !h_p0_tx_ready) rate_lane_held[1]++;
      if (d_p0_tx_valid && !d_p0_tx_ready) rate_lane_held[0]++;
      if (!h_p0_tx_valid) rate_lane_idle[1]++;
      if (!d_p0_tx_valid) rate_lane_idle[0]++;
    end
  endtask

  // Credits of the PCIe HopID at each lane egress, seen at the pins: cells
  // debited by packets sent on it less the cells its partner returned, from
  // a start with nothing in flight. A cycle with all of the allocation in
  // flight is one in which the egress could not send on that path.
  longint rate_in_flight[2] = '{0, 0};
  longint rate_starved[2] = '{0, 0};
  longint rate_idle_with_credit[2] = '{0, 0};

  function automatic bit starts_on(bit [255:0] data, bit [2:0] sop_dw, int hopid);
    return int'(data[32*sop_dw+16+:7]) == hopid;
  endfunction

  task automatic rate_watch_credit();
    forever begin
      @(posedge clk);
      if (rst) continue;
      if (h_p0_tx_valid && h_p0_tx_ready && h_p0_tx_sop &&
          starts_on(h_p0_tx_data, h_p0_tx_sop_dw, PcieDownHop))
        rate_in_flight[1]++;
      if (d_p0_tx_valid && d_p0_tx_ready && d_p0_tx_sop &&
          starts_on(d_p0_tx_data, d_p0_tx_sop_dw, PcieUpHop))
        rate_in_flight[0]++;
      if (h_p0_crec_in_valid && h_p0_crec_in[25:23] == RecAdd &&
          int'(h_p0_crec_in[22:16]) == PcieDownHop)
        rate_in_flight[1] -= h_p0_crec_in[15:8];
      if (d_p0_crec_in_valid && d_p0_crec_in[25:23] == RecAdd &&
          int'(d_p0_crec_in[22:16]) == PcieUpHop)
        rate_in_flight[0] -= d_p0_crec_in[15:8];
      for (int d = 0; d < 2; d++) begin
        if (rate_in_flight[d] >= pcie_lane_cells) rate_starved[d]++;
        else if (!(d ? h_p0_tx_valid : d_p0_tx_valid)) rate_idle_with_credit[d]++;
      end
    end
  endtask

  typedef struct {
    longint pcie_taken[2];
    longint pcie_delivered[2];
    longint pcie_held[2];
    longint pcie_held_after[2];
    longint pcie_beats[2];
    longint usb3_bytes[2];
    longint lane_dws[2];
    longint lane_beats[2];
    longint lane_held[2];
    longint lane_idle[2];
    longint starved[2];
    longint idle_with_credit[2];
  } rate_snap_t;

  function automatic rate_snap_t rate_snap();
    rate_snap_t snap;
    snap.pcie_taken[1] = host_pcie.taken_bytes;
    snap.pcie_taken[0] = device_pcie_up.taken_bytes;
    snap.pcie_delivered[1] = device_pcie_up.delivered_bytes;
    snap.pcie_delivered[0] = host_pcie.delivered_bytes;
    snap.pcie_held[1] = host_pcie.held_cycles;
    snap.pcie_held[0] = device_pcie_up.held_cycles;
    snap.pcie_held_after[1] = host_pcie.held_after_taken;
    snap.pcie_held_after[0] = device_pcie_up.held_after_taken;
    snap.lane_dws[1] = cable.a_to_b.taken_dws;
    snap.lane_dws[0] = cable.b_to_a.taken_dws;
    for (int d = 0; d < 2; d++) begin
      snap.pcie_beats[d] = rate_pcie_beats[d];
      snap.usb3_bytes[d] = rate_usb3_bytes[d];
      snap.lane_beats[d] = rate_lane_beats[d];
      snap.lane_held[d] = rate_lane_held[d];
      snap.lane_idle[d] = rate_lane_idle[d];
      snap.starved[d] = rate_starved[d];
      snap.idle_with_credit[d] = rate_idle_with_credit[d];
    end
    return snap;
  endfunction

  function automatic real per_cycle(longint count);
    return real'(count) / real'(RateWindow);
  endfunction

  function automatic real percent(longint count);
    return 100.0 * real'(count) / real'(RateWindow);
  endfunction

  // Four TLPs and an Ack, with the port's queue kept two packets deep so
  // that the port never idles for want of stimulus
  task automatic rate_pcie_feeder(bit down);
    int index;
    index = 0;
    forever begin
      @(posedge clk);
      if (rate_feed && (down ? host_pcie.send_q.size() : device_pcie_up.send_q.size()) < 2) begin
        pcie_send(down, (index % 5 == 4) ? pcie_packet(1, RateAckBytes) :
                            pcie_packet(0, RateTlpBytes));
        index++;
      end
    end
  endtask

  // Largest data packets, with a DPH that gives their length, back to back
  // unless a period is set
  task automatic rate_usb3_feeder(bit down);
    longint next_at;
    next_at = 0;
    forever begin
      @(posedge clk);
      if (rate_usb3_feed && cycle >= next_at &&
          (down ? host_usb.send_q.size() : device_usb.send_q.size()) < 2) begin
        if (down) send_down(usb3_data_pkt(RateUsb3Bytes));
        else send_up(usb3_data_pkt(RateUsb3Bytes));
        next_at = cycle + rate_usb3_period;
      end
    end
  endtask

  // Both PCIe directions at once beside USB3 data packets both ways. The
  // USB3 load is as heavy as the port takes, or one packet per period for
  // +usb3_gbps, or none for a negative value. +cable_full=1 takes the 80 Gb/s
  // pacing off the cable, so that the routers rather than the cable set the
  // rate.
  task automatic test_pcie_rate();
    rate_snap_t first;
    rate_snap_t last;
    real pcie_rate[2];
    real usb3_gbps;
    int cable_full;
    string names[2] = '{"device pe0 to host pe0", "host pe0 to device pe0"};

    usb3_gbps = 0.0;
    cable_full = 0;
    void'($value$plusargs("usb3_gbps=%f", usb3_gbps));
    void'($value$plusargs("adapter_cells=%d", pcie_adapter_cells));
    void'($value$plusargs("lane_cells=%d", pcie_lane_cells));
    void'($value$plusargs("cable_full=%d", cable_full));
    cable.a_to_b.full_rate = (cable_full != 0);
    cable.b_to_a.full_rate = (cable_full != 0);
    if (usb3_gbps > 0.0) rate_usb3_period = int'($ceil(RateUsb3Bytes * 8.0 * ClockMhz /
                                                        (usb3_gbps * 1000.0)));

    tunnel_setup();
    pcie_bring_up();
    fork
      rate_pcie_feeder(1);
      rate_pcie_feeder(0);
      rate_usb3_feeder(1);
      rate_usb3_feeder(0);
    join_none
    fork
      rate_watch_ports();
      rate_watch_credit();
    join_none
    rate_usb3_feed = (usb3_gbps >= 0.0);
    rate_feed = 1;

    repeat (RateWarmUp) @(posedge clk);
    first = rate_snap();
    repeat (RateWindow) @(posedge clk);
    last = rate_snap();
    rate_feed = 0;
    rate_usb3_feed = 0;

    $display("pcie_rate: PCIe paths with %0d cells at the adapters and %0d at the lane adapters",
             pcie_adapter_cells, pcie_lane_cells);
    $display("pcie_rate: %0d-byte TLPs and a %0d-byte Ack per four TLPs, USB3 data packets of %0d bytes %s, cable %s",
             RateTlpBytes, RateAckBytes, RateUsb3Bytes, usb3_gbps < 0.0 ? "off" :
             rate_usb3_period == 0 ? "back to back" :
             $sformatf("every %0d cycles", rate_usb3_period),
             cable_full ? "unpaced" : "paced at 80 Gb/s");
    for (int d = 1; d >= 0; d--) begin
      pcie_rate[d] = per_cycle(last.pcie_delivered[d] - first.pcie_delivered[d]);
      $display("pcie_rate: %s delivered %0.2f bytes per cycle (taken %0.2f, sending port held %0.1f%% of cycles, %0.1f%% right after a taken beat, receiving port busy %0.1f%%)",
               names[d], pcie_rate[d], per_cycle(last.pcie_taken[d] - first.pcie_taken[d]),
               percent(last.pcie_held[d] - first.pcie_held[d]),
               percent(last.pcie_held_after[d] - first.pcie_held_after[d]),
               percent(last.pcie_beats[d] - first.pcie_beats[d]));
      $display("pcie_rate: USB3 %s delivered %0.2f bytes per cycle",
               d ? "host u0 to device u0" : "device u0 to host u0",
               per_cycle(last.usb3_bytes[d] - first.usb3_bytes[d]));
      $display("pcie_rate: cable %s took %0.2f bytes per cycle with headers and padding, beats %0.1f%%, held by the cable %0.1f%%, no beat offered %0.1f%%",
               d ? "host to device" : "device to host",
               per_cycle(4 * (last.lane_dws[d] - first.lane_dws[d])),
               percent(last.lane_beats[d] - first.lane_beats[d]),
               percent(last.lane_held[d] - first.lane_held[d]),
               percent(last.lane_idle[d] - first.lane_idle[d]));
      $display("pcie_rate: PCIe HopID %0d at that egress had no credit %0.1f%% of cycles, and offered no beat with credit %0.1f%%",
               d ? PcieDownHop : PcieUpHop, percent(last.starved[d] - first.starved[d]),
               percent(last.idle_with_credit[d] - first.idle_with_credit[d]));
    end

    // Everything sent arrives, and nothing was counted as lost
    pcie_drain();
    drain();
    pcie_counters_clean("after the rate run");
    balance_check();
    for (int d = 1; d >= 0; d--)
      check(pcie_rate[d] >= RateTarget, $sformatf(
            "%s: %0.2f bytes per cycle of data link layer bytes, below %0.1f", names[d],
            pcie_rate[d], RateTarget));
  endtask
