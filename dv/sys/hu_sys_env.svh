// Scoreboard, configuration access and checks of the two-router testbench, included in its module

  localparam int HostPort = 1;
  localparam int HostUsb = 6;
  localparam int DevicePort = 1;
  localparam int DeviceUsb = 7;
  localparam int DownHop = 9;
  localparam int UpHop = 10;
  localparam bit [55:0] DeviceRoute = 56'h01;

  ref_router host_model;
  ref_router device_model;
  longint cycle = 0;
  longint watchdog_limit = 400000;
  int checks = 0;
  int failures = 0;
  string test_name;

  always @(posedge clk) cycle <= cycle + 1;

  always @(posedge clk) begin
    if (cycle > watchdog_limit) begin
      $display("watchdog: %0d items down and %0d up still expected, cable synced %0d",
               outstanding(down_sent), outstanding(up_sent), cable.synced());
      $fatal(1, "%s: watchdog at cycle %0d", test_name, cycle);
    end
  end

  function automatic void fail(string text);
    $error("%s: %s", test_name, text);
    failures++;
  endfunction

  function automatic void check(bit condition, string text);
    checks++;
    if (!condition) fail(text);
  endfunction

  //--------------------------------------------------------------------------
  // USB3 items end to end. Each direction keeps the items sent while its
  // path was active, in order. An item that comes out must be the next one
  // sent or a later one, whole: the ones it skips were discarded, which is
  // allowed only where the test allows loss. Anything else was cut, spliced
  // or corrupted, except for the one item that a cable pull may cut at the
  // device (see clear_cut_source).

  ref_pkt down_sent[$];
  ref_pkt up_sent[$];
  int down_delivered = 0;
  int up_delivered = 0;
  int down_discarded = 0;
  int up_discarded = 0;
  int down_segments_sent = 0;
  int up_segments_sent = 0;
  int down_segments_delivered = 0;
  int up_segments_delivered = 0;
  bit allow_loss = 0;
  int item_max = 1044;

  function automatic int segments_of(ref_pkt item);
    bytes_t parts[$];
    bit [3:0] pdfs[$];
    if (item.pdf != 4'h4) return 1;
    usb3_segments(item.data, parts, pdfs);
    return parts.size();
  endfunction

  function automatic int outstanding(ref ref_pkt sent[$]);
    int count;
    count = 0;
    foreach (sent[i]) if (!sent[i].may_drop) count++;
    return count;
  endfunction

  function automatic void forgive(ref ref_pkt sent[$]);
    foreach (sent[i]) sent[i].may_drop = 1;
  endfunction

  // For a data packet that came out wrong, the one sent with its DPH and
  // the first byte where the two part
  function automatic string splice_source(bit down, ref_pkt got);
    ref_pkt sent;
    int count;
    count = down ? down_sent.size() : up_sent.size();
    for (int i = 0; i < count; i++) begin
      sent = down ? down_sent[i] : up_sent[i];
      if (sent.pdf == got.pdf && sent.len >= 16 && got.len >= 16 && sent.data[0:15] == got.data[0:15]) begin
        int first;
        first = 16;
        while (first < got.len && first < sent.len && sent.data[first] == got.data[first]) first++;
        return $sformatf(" (sent as %0d bytes with the same DPH, equal up to byte %0d)", sent.len,
                         first);
      end
    end
    return "";
  endfunction

  // Upstream loss clears the device router, and an item that its USB3
  // adapter is handing to the link in the loss cycle is ended there with one
  // zero beat, which the link rejects by its CRC. So once per cable pull,
  // from the cycle after the loss cycle on, the device may deliver a data
  // item that is a whole number of beats of a forgiven item followed by a
  // zero beat. Returns the index of that item in down_sent, or -1.
  int clear_cuts = 0;

  function automatic int clear_cut_source(ref_pkt got);
    int kept;
    bit same;
    if (clear_cuts >= cable.unplugs || cycle < cable.unplug_cycle + 3) return -1;
    if (got.pdf != 4'h4 || got.len < 64 || got.len % 32 != 0) return -1;
    kept = got.len - 32;
    for (int k = kept; k < got.len; k++) if (got.data[k] != 8'h00) return -1;
    for (int i = 0; i < down_sent.size(); i++) begin
      if (down_sent[i].pdf != 4'h4 || down_sent[i].len <= kept) continue;
      same = 1;
      for (int k = 0; k < kept && same; k++) same = down_sent[i].data[k] == got.data[k];
      if (same) return i;
    end
    return -1;
  endfunction

  function automatic void item_seen(bit down, ref_pkt got);
    int match;
    bit cut;
    string where;
    where = down ? "device usb3 adapter 7" : "host usb3 adapter 6";
    match = -1;
    cut = 0;
    if (down) begin
      for (int i = 0; i < down_sent.size(); i++)
        if (down_sent[i].differs(got) == "") begin
          match = i;
          break;
        end
    end else begin
      for (int i = 0; i < up_sent.size(); i++)
        if (up_sent[i].differs(got) == "") begin
          match = i;
          break;
        end
    end
    if (match < 0 && down) begin
      match = clear_cut_source(got);
      cut   = match >= 0;
    end
    if (match < 0) begin
      fail($sformatf("%s: item of kind %0h and %0d bytes matches no item sent, so it was cut, spliced or corrupted%s",
                     where, got.pdf, got.len, splice_source(down, got)));
      if (down) down_segments_delivered += segments_of(got);
      else up_segments_delivered += segments_of(got);
      return;
    end
    for (int i = 0; i < match; i++) begin
      ref_pkt skipped;
      skipped = down ? down_sent.pop_front() : up_sent.pop_front();
      if (!skipped.may_drop)
        fail($sformatf("%s: %s was never delivered, a later item was", where, skipped.show()));
      if (down) down_discarded++;
      else up_discarded++;
    end
    checks++;
    if (cut) begin
      ref_pkt source;
      source = down_sent.pop_front();
      clear_cuts++;
      down_discarded++;
      down_segments_delivered += segments_of(source);
      $display("%s: %s cut by the router clear after %0d bytes and ended with a zero beat",
               where, source.show(), got.len - 32);
      check(source.may_drop, $sformatf("%s: %s was cut by the router clear, a loss not allowed",
                                       where, source.show()));
    end else if (down) begin
      down_segments_delivered += segments_of(down_sent.pop_front());
      down_delivered++;
    end else begin
      up_segments_delivered += segments_of(up_sent.pop_front());
      up_delivered++;
    end
  endfunction

  always @(posedge clk) begin
    while (device_usb.received.size() != 0) item_seen(1, device_usb.received.pop_front());
    while (host_usb.received.size() != 0) item_seen(0, host_usb.received.pop_front());
  end

  // An item is expected at the far end only while both USB3 paths are active
  function automatic ref_pkt random_item();
    bit [3:0] kinds[12] = '{4'h0, 4'h1, 4'h2, 4'h3, 4'h7, 4'hE, 4'h4, 4'h4, 4'h4, 4'h4, 4'h4, 4'h4};
    bit [3:0] kind;
    kind = kinds[$urandom_range(11)];
    if (kind == 4'h4) return usb3_data_pkt(20 + $urandom_range(item_max - 20));
    return random_pkt(kind, 7'd0, 4 * $urandom_range(8, 1));
  endfunction

  function automatic bit tunnel_active();
    return host_model.usb3_active(HostUsb) && device_model.usb3_active(DeviceUsb);
  endfunction

  task automatic send_down(ref_pkt item);
    item.may_drop = allow_loss || !tunnel_active() || !host_model.link_up[HostPort];
    down_sent.push_back(item);
    down_segments_sent += segments_of(item);
    host_usb.send(item);
  endtask

  task automatic send_up(ref_pkt item);
    item.may_drop = allow_loss || !tunnel_active() || !device_model.link_up[DevicePort];
    up_sent.push_back(item);
    up_segments_sent += segments_of(item);
    device_usb.send(item);
  endtask

  task automatic traffic(int count);
    for (int i = 0; i < count; i++) begin
      send_down(random_item());
      send_up(random_item());
    end
  endtask

  // Until every expected item is out and both USB3 links are idle
  task automatic drain(int limit = 60000);
    int waited;
    waited = 0;
    while ((outstanding(down_sent) != 0 || outstanding(up_sent) != 0 || !host_usb.idle() ||
            !device_usb.idle()) && waited < limit) begin
      @(posedge clk);
      waited++;
    end
    repeat (300) @(posedge clk);
    check(outstanding(down_sent) == 0 && outstanding(up_sent) == 0, $sformatf(
          "%0d items down and %0d up never arrived", outstanding(down_sent), outstanding(up_sent)));
    check(host_usb.idle() && device_usb.idle(), "USB3 items still queued at the end of the drain");
  endtask

  //--------------------------------------------------------------------------
  // Configuration access through the CM. A request to the device router
  // must be forwarded by the host model to port 0, and its answer comes
  // from the device model. One worker runs every access.

  typedef struct {
    bit device;
    bit write;
    int space;
    int adp;
    int addr;
    int size;
    dws_t data;
  } cfg_job_t;
  cfg_job_t cfg_jobs[$];
  int cfg_issued = 0;
  int cfg_done = 0;
  dws_t cfg_result[int];

  initial begin
    forever begin
      cfg_job_t job;
      dws_t result;
      while (cfg_jobs.size() == 0) @(posedge clk);
      job = cfg_jobs.pop_front();
      run_cfg(job, result);
      cfg_result[cfg_done] = result;
      cfg_done++;
    end
  end

  task automatic cfg(bit device, bit write, int space, int adp, int addr, int size, dws_t data,
                     output dws_t result);
    cfg_job_t job;
    int ticket;
    job.device = device;
    job.write = write;
    job.space = space;
    job.adp = adp;
    job.addr = addr;
    job.size = size;
    job.data = data;
    ticket = cfg_issued++;
    cfg_jobs.push_back(job);
    while (cfg_done <= ticket) @(posedge clk);
    result = cfg_result[ticket];
    cfg_result.delete(ticket);
  endtask

  task automatic run_cfg(cfg_job_t job, output dws_t result);
    dws_t body;
    dws_t want;
    dws_t got;
    dws_t none;
    bit [55:0] route;
    bit [3:0] got_pdf;
    bit [3:0] pdf;
    int action;
    int out_adp;
    bit ok;
    string what;
    result.delete();
    pdf = job.write ? PdfWrite : PdfRead;
    route = job.device ? DeviceRoute : 56'h0;
    what = $sformatf("%s router, %s space %0d adapter %0d DW %0h size %0d",
                     job.device ? "device" : "host", job.write ? "write" : "read", job.space,
                     job.adp, job.addr, job.size);
    body = make_ctl(route, req_dw3(job.space, job.adp, job.addr, job.size, cm.seq),
                    job.write ? job.data : none);
    want = host_model.control_down(pdf, body, action, out_adp);
    if (job.device) begin
      if (action != 2 || out_adp != HostPort) begin
        fail($sformatf("%s: the host model does not forward it to port 0 (action %0d)", what,
                       action));
        return;
      end
      want = device_model.control_down(pdf, body, action, out_adp);
    end
    if (action > 1) begin
      fail($sformatf("%s: the model does not answer it (action %0d)", what, action));
      return;
    end
    cm.request(pdf, route, job.space, job.adp, job.addr, job.size, job.write ? job.data : none,
               got, got_pdf, ok);
    if (!ok) begin
      fail($sformatf("%s: no answer", what));
      return;
    end
    if (action == 1) begin
      check(got_pdf == PdfNotif && got.size() == 4 && got[2][7:0] == want[2][7:0], $sformatf(
            "%s: PDF %0h, expected a notification with code %02h", what, got_pdf, want[2][7:0]));
      return;
    end
    check(got_pdf == pdf && got.size() == want.size(), $sformatf(
          "%s: PDF %0h with %0d DWs, expected %0h with %0d", what, got_pdf, got.size(), pdf,
          want.size()));
    if (got_pdf != pdf || got.size() != want.size()) return;
    for (int i = 0; i < want.size(); i++) begin
      // Counters are checked against the traffic, not the model
      if (job.space == SpaceCounter && !job.write && i >= 3) continue;
      check(got[i] == want[i], $sformatf("%s: response DW %0d (register %0h) is %08h, expected %08h",
                                         what, i, job.addr + i - 3, got[i], want[i]));
    end
    for (int i = 3; i < got.size() - 1; i++) result.push_back(got[i]);
  endtask

  task automatic cfg_read(bit device, int space, int adp, int addr, int size,
                          output dws_t result);
    dws_t none;
    cfg(device, 0, space, adp, addr, size, none, result);
  endtask

  task automatic cfg_write1(bit device, int space, int adp, int addr, bit [31:0] value);
    dws_t data;
    dws_t result;
    data.push_back(value);
    cfg(device, 1, space, adp, addr, 1, data, result);
  endtask

  task automatic path_setup(bit device, int adp, int hopid, int out_adp, int out_hopid,
                            int credits);
    dws_t data;
    dws_t result;
    data.push_back(path_dw0(out_adp, out_hopid, credits));
    data.push_back(path_dw1(1, 1, 0, 0));
    cfg(device, 1, SpacePath, adp, 2 * hopid, 2, data, result);
  endtask

  // The eight error counters of one adapter
  task automatic read_counters(bit device, int adp, output int values[8]);
    dws_t result;
    cfg_read(device, SpaceCounter, adp, 0, 8, result);
    for (int i = 0; i < 8; i++) values[i] = (result.size() == 8) ? int'(result[i]) : -1;
    if (result.size() != 8)
      fail($sformatf("counters of %s adapter %0d could not be read", device ? "device" : "host",
                     adp));
  endtask

  //--------------------------------------------------------------------------
  // Bring-up

  task automatic reset_routers(int cycles = 8);
    rst <= 1;
    repeat (cycles) @(posedge clk);
    rst <= 0;
    host_model.reset();
    device_model.reset();
  endtask

  task automatic wait_synced(int limit = 3000);
    int waited;
    waited = 0;
    while (!cable.synced() && waited < limit) begin
      @(posedge clk);
      waited++;
    end
    check(cable.synced(), $sformatf("credits of the cable not synced after %0d cycles", limit));
  endtask

  task automatic cable_plug();
    cable.plug();
    host_model.link_up[HostPort] = 1;
    device_model.link_up[DevicePort] = 1;
    wait_synced();
  endtask

  // Host: TopologyID Valid at depth 0, Configuration Valid
  task automatic enumerate_host();
    dws_t values;
    cfg_read(0, SpaceRouter, 0, 0, 16, values);
    cfg_write1(0, SpaceRouter, 0, 3, 32'h8000_0000);
    cfg_write1(0, SpaceRouter, 0, 5, 32'h8000_0000);
    cfg_read(0, SpaceRouter, 0, 6, 1, values);
  endtask

  // Device behind host adapter 1 at depth 1. Depth goes in before
  // TopologyID Valid, which makes the route string count.
  task automatic enumerate_device();
    dws_t values;
    cm.forget(DeviceRoute);
    cfg_read(1, SpaceRouter, 0, 0, 7, values);
    check(values.size() == 7 && values[6][5:4] == 2'd1, "device router not Uninitialized Plugged before enumeration");
    cfg_write1(1, SpaceRouter, 0, 4, 32'd4);
    cfg_write1(1, SpaceRouter, 0, 2, DeviceRoute[31:0]);
    cfg_write1(1, SpaceRouter, 0, 1, 32'h0010_0000);
    cfg_write1(1, SpaceRouter, 0, 3, {8'h80, DeviceRoute[55:32]});
    cfg_write1(1, SpaceRouter, 0, 5, 32'h8000_0000);
    cfg_read(1, SpaceRouter, 0, 6, 1, values);
    check(values.size() == 1 && values[0][5:4] == 2'd2, "device router not Enumerated");
  endtask

  task automatic start_all();
    cable_plug();
    cm.start();
    enumerate_host();
    enumerate_device();
  endtask

  // USB3 tunnel in the documented order: the host's entries, the device's,
  // then Path Enable and Valid on the host's adapter and on the device's
  task automatic tunnel_setup(bit host_side = 1);
    dws_t values;
    if (host_side) path_setup(0, HostUsb, 8, HostPort, DownHop, 8);
    path_setup(0, HostPort, UpHop, HostUsb, 8, 16);
    path_setup(1, DevicePort, DownHop, DeviceUsb, 8, 16);
    path_setup(1, DeviceUsb, 8, DevicePort, UpHop, 8);
    if (host_side) cfg_write1(0, SpaceAdapter, HostUsb, 9, 32'hC000_0000);
    cfg_write1(1, SpaceAdapter, DeviceUsb, 9, 32'hC000_0000);
    repeat (20) @(posedge clk);
    check(h_u0_remote_term === 1'b1 && d_u0_remote_term === 1'b1,
          "remote termination not presented at both USB3 adapters");
    cfg_read(0, SpaceAdapter, HostUsb, 8, 2, values);
    cfg_read(1, SpaceAdapter, DeviceUsb, 8, 2, values);
  endtask

  //--------------------------------------------------------------------------
  // Counters against the cable's own count of what it did to each
  // direction. A segment sent is delivered in an item, discarded by the
  // reassembly (Framing), dropped for its header (HecDropped), discarded
  // by the sending egress in Recovery (LinkDiscard), or lost whole by the
  // cable. No other drop may happen here.

  task automatic balance_direction(bit down, int sent, int delivered);
    int ingress[8];
    int egress[8];
    int usb[8];
    int lost;
    int partial;
    string name;
    name = down ? "host to device" : "device to host";
    read_counters(down, down ? DevicePort : HostPort, ingress);
    read_counters(!down, down ? HostPort : DevicePort, egress);
    read_counters(down, down ? DeviceUsb : HostUsb, usb);
    lost = down ? cable.a_to_b.dropped_count : cable.b_to_a.dropped_count;
    partial = down ? cable.a_to_b.partial_count : cable.b_to_a.partial_count;
    check(ingress[CntHecCorrected] == (down ? cable.a_to_b.corrected_count :
                                              cable.b_to_a.corrected_count), $sformatf(
          "%s: HecCorrected %0d, the cable corrupted %0d headers in one bit", name,
          ingress[CntHecCorrected], down ? cable.a_to_b.corrected_count :
          cable.b_to_a.corrected_count));
    check(ingress[CntHecDropped] == (down ? cable.a_to_b.uncorrectable_count :
                                            cable.b_to_a.uncorrectable_count), $sformatf(
          "%s: HecDropped %0d, the cable corrupted %0d headers in two bits", name,
          ingress[CntHecDropped], down ? cable.a_to_b.uncorrectable_count :
          cable.b_to_a.uncorrectable_count));
    check(ingress[CntNoPath] == 0 && ingress[CntOverflow] == 0 && ingress[CntRxOverrun] == 0 &&
          ingress[CntFraming] == 0 && usb[CntNoPath] == 0, $sformatf(
          "%s: NoPath %0d, Overflow %0d, RxOverrun %0d, Framing %0d at the ingress, NoPath %0d at the USB3 adapter, all expected zero",
          name, ingress[CntNoPath], ingress[CntOverflow], ingress[CntRxOverrun],
          ingress[CntFraming], usb[CntNoPath]));
    check(ingress[CntPoisoned] == 0 && egress[CntPoisoned] == 0, $sformatf(
          "%s: Poisoned %0d at the ingress and %0d at the egress, expected zero", name,
          ingress[CntPoisoned], egress[CntPoisoned]));
    check(egress[CntLinkDiscard] == partial, $sformatf(
          "%s: LinkDiscard %0d at the egress, the cable dropped %0d packets cut by Recovery", name,
          egress[CntLinkDiscard], partial));
    $display("balance %s: %0d segments sent, %0d delivered, Framing %0d, HecDropped %0d, LinkDiscard %0d, lost by the cable %0d",
             name, sent, delivered, usb[CntFraming], ingress[CntHecDropped],
             egress[CntLinkDiscard], lost);
    check(sent == delivered + usb[CntFraming] + ingress[CntHecDropped] + egress[CntLinkDiscard] +
          lost, $sformatf("%s: %0d segments sent do not balance against delivered and counted",
                          name, sent));
  endtask

  task automatic balance_check();
    balance_direction(1, down_segments_sent, down_segments_delivered);
    balance_direction(0, up_segments_sent, up_segments_delivered);
  endtask

  task automatic end_checks();
    repeat (100) @(posedge clk);
    checks++;
    failures += cable.errors() + host_usb.errors + host_usb_idle.errors + device_usb.errors +
        host_pcie.errors + device_pcie_up.errors + device_pcie_down.errors + cm.errors +
        cm.mem.errors;
  endtask

  task automatic finish();
    if (failures == 0) $display("TEST PASSED %s: %0d checks", test_name, checks);
    else $display("TEST FAILED %s: %0d failures in %0d checks", test_name, failures, checks);
    $finish;
  endtask

  `include "hu_sys_pcie_tests.svh"
  `include "hu_sys_rate_tests.svh"
  `include "hu_sys_event_tests.svh"
  `include "hu_sys_tests.svh"

  initial begin
    int packet_gap;
    int beat_gap;
    host_model = new(0);
    device_model = new(1);
    if (!$value$plusargs("test=%s", test_name)) test_name = "enum";
    void'($value$plusargs("item_max=%d", item_max));
    if ($test$plusargs("pcie_log")) begin
      host_pcie.log_packets = 1;
      device_pcie_up.log_packets = 1;
    end
    if ($value$plusargs("packet_gap=%d", packet_gap)) begin
      host_pcie.packet_gap = packet_gap;
      device_pcie_up.packet_gap = packet_gap;
    end
    if ($value$plusargs("beat_gap=%d", beat_gap)) begin
      host_pcie.beat_gap_percent = beat_gap;
      device_pcie_up.beat_gap_percent = beat_gap;
    end
    if ($test$plusargs("cable_log")) begin
      cable.a_to_b.log_faults = 1;
      cable.b_to_a.log_faults = 1;
    end
    if (selfcheck() != 0) $fatal(1, "reference model check values failed");
    checks += 2;
    reset_routers();
    start_all();
    run_test(test_name);
    end_checks();
    finish();
  end
