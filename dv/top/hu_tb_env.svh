// Scoreboard, checks and tests of the host testbench, included in its module

  ref_router model;
  longint cycle = 0;
  longint watchdog_limit = 200000;
  int checks = 0;
  int failures = 0;
  string test_name;

  // Expected packets per output stream, keyed by adapter * 128 + HopID
  ref_pkt expected[int][$];
  int predicted = 0;
  int missing_allowed = 0;
  int delivered = 0;
  int delivered_serials[$];
  int serial = 0;

  // Drops the model predicts, by adapter and error counter
  int predicted_drops[RefNumAdp][8];

  // USB3 reassembly the model expects at each USB3 adapter
  bytes_t u3_partial[8];
  bit u3_open[8];
  int u3_segments[8];

  always @(posedge clk) cycle <= cycle + 1;

  // Watchdog
  always @(posedge clk) begin
    if (cycle > watchdog_limit) begin
      $display("watchdog: %0d packets expected, port queues %0d and %0d, synced %0d %0d",
               outstanding(), lane0.send_q.size(), lane1.send_q.size(), lane0.tx_credit.synced,
               lane1.tx_credit.synced);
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

  // Prediction of a packet leaving at out_adp
  function automatic void expect_at(int out_adp, ref_pkt packet);
    expected[out_adp*128+packet.hopid].push_back(packet);
    predicted++;
  endfunction

  // Predictions still waiting that may be lost, and those that may not
  function automatic int forgiven_left();
    int count;
    count = 0;
    foreach (expected[key]) for (int i = 0; i < expected[key].size(); i++) if (expected[key][i].may_drop) count++;
    return count;
  endfunction

  function automatic int outstanding();
    int count;
    count = 0;
    foreach (expected[key]) for (int i = 0; i < expected[key].size(); i++) if (!expected[key][i].may_drop) count++;
    return count;
  endfunction

  function automatic void seen_at(int out_adp, ref_pkt seen, string where);
    int key;
    int match;
    key = out_adp * 128 + seen.hopid;
    if (!expected.exists(key) || expected[key].size() == 0) begin
      fail($sformatf("%s: unexpected packet %s", where, seen.show()));
      return;
    end

    // The first expected packet of the stream that matches; those before it
    // were lost, which is an error unless they were allowed to be
    match = -1;
    for (int i = 0; i < expected[key].size(); i++) begin
      if (expected[key][i].differs(seen) == "") begin
        match = i;
        break;
      end
    end
    if (match < 0) begin
      fail($sformatf("%s: got %s, expected %s: %s", where, seen.show(), expected[key][0].show(),
                     expected[key][0].differs(seen)));
      void'(expected[key].pop_front());
      return;
    end
    for (int i = 0; i < match; i++) begin
      ref_pkt lost;
      lost = expected[key].pop_front();
      if (lost.may_drop) missing_allowed++;
      else fail($sformatf("%s: %s was never delivered, the next one on its path was", where,
                          lost.show()));
    end
    checks++;
    if (expected[key][0].in_adp inside {1, 3}) lane_delivered++;
    delivered_serials.push_back(expected[key][0].serial);
    void'(expected[key].pop_front());
    delivered++;
  endfunction

  // Route a packet through the model from adapter in_adp. A lane packet
  // that started inside the spacing window is an overrun. Gives 1 when the
  // ingress takes the packet into its buffer.
  function automatic bit predict(int in_adp, ref_pkt packet, bit [31:0] fault, int dw_delta,
                                 bit overrun = 0);
    bit [31:0] fixed;
    int kind_of_header;
    int out_adp;
    int out_hopid;
    ref_pkt out;
    kind_of_header = classify_header(packet.header() ^ fault, fixed);
    if (kind_of_header == 2) begin
      predicted_drops[in_adp][CntHecDropped]++;
      return 0;
    end
    if (kind_of_header == 1) predicted_drops[in_adp][CntHecCorrected]++;
    if (!model.route(in_adp, fixed[22:16], out_adp, out_hopid)) begin
      predicted_drops[in_adp][CntNoPath]++;
      return 0;
    end
    if (overrun) begin
      predicted_drops[in_adp][CntRxOverrun]++;
      return 0;
    end
    if (dw_delta != 0) predicted_drops[in_adp][CntFraming]++;
    out = packet.copy();
    out.source = packet;
    out.hopid = 7'(out_hopid);
    out.in_adp = in_adp;
    out.in_hopid = packet.hopid;
    if (dw_delta != 0) out.poison = 1;
    case (model.kind[out_adp])
      KindLane0: begin
        if (!model.link_up[out_adp]) predicted_drops[out_adp][CntLinkDiscard]++;
        else if (!out.poison) expect_at(out_adp, out);
      end
      KindHia: expect_at(out_adp, out);
      KindUsb3Down, KindUsb3Up: predict_usb3_out(out_adp, out);
      KindPcieDown, KindPcieUp: predict_pcie_out(out_adp, out);
      default: fail($sformatf("path to adapter %0d of kind %0d", out_adp, model.kind[out_adp]));
    endcase
    return 1;
  endfunction

  // Tunneled USB3 packets become link items at the USB3 adapter
  function automatic void predict_usb3_out(int adp, ref_pkt packet);
    ref_pkt item;
    if (packet.poison) return;
    if (!model.usb3_active(adp)) return;
    case (packet.pdf)
      4'h4: begin
        u3_partial[adp] = packet.data;
        u3_open[adp] = 1;
        u3_segments[adp] = 1;
      end
      4'h5, 4'h6: begin
        if (u3_open[adp]) foreach (packet.data[i]) u3_partial[adp].push_back(packet.data[i]);
        u3_segments[adp]++;
        if (u3_partial[adp].size() > 1044) u3_open[adp] = 0;
        if (u3_open[adp] && packet.pdf == 4'h6) begin
          if (usb3_length_ok(u3_partial[adp])) begin
            item = new(4'h4, 7'd0, u3_partial[adp].size());
            item.data = u3_partial[adp];
            expect_at(adp, item);
          end else begin
            predicted_drops[adp][CntFraming] += u3_segments[adp];
          end
          u3_open[adp] = 0;
        end
      end
      4'h0, 4'h1, 4'h2, 4'h3, 4'h7, 4'hE: begin
        u3_open[adp] = 0;
        item = new(packet.pdf, 7'd0, packet.len);
        item.data = packet.data;
        expect_at(adp, item);
      end
      default: ;
    endcase
  endfunction

  // Stimulus through the model
  function automatic ref_pkt data_pkt(bit [3:0] pdf, int hopid, int len);
    ref_pkt packet;
    packet = random_pkt(pdf, 7'(hopid), len);
    packet.serial = serial++;
    return packet;
  endfunction

  task automatic lane_send(int port, ref_pkt packet, bit [31:0] fault = 0, int dw_delta = 0);
    lane_item item;
    item = new(packet, fault, dw_delta);
    lane_send_item(port, item);
  endtask

  // Lane packets are predicted once the lane model has placed their start,
  // because only then is it known whether the start broke the spacing rule
  task automatic lane_send_item(int port, lane_item item);
    item.packet.fault = item.fault;
    item.packet.in_adp = 2 * port + 1;
    item.report = 1;
    if (port == 0) lane0.send_item(item);
    else lane1.send_item(item);
  endtask

  // A packet of its full length that the ingress took is poisoned and
  // counted once as Framing when a link drop cuts it. One with an early or
  // late end was counted at its start.
  int lane_lost = 0;
  lane_item framing_if_cut[2];

  function automatic void take_starts();
    lane_item item;
    while (lane0.started.size() != 0) begin
      item = lane0.started.pop_front();
      lane_in++;
      framing_if_cut[0] = (predict(1, item.packet, item.fault, item.dw_delta, item.was_overrun) &&
                           item.dw_delta == 0) ? item : null;
    end
    while (lane1.started.size() != 0) begin
      item = lane1.started.pop_front();
      lane_in++;
      framing_if_cut[1] = (predict(3, item.packet, item.fault, item.dw_delta, item.was_overrun) &&
                           item.dw_delta == 0) ? item : null;
    end
    while (lane0.cut.size() != 0) predict_cut(0, lane0.cut.pop_front());
    while (lane1.cut.size() != 0) predict_cut(1, lane1.cut.pop_front());
    lane_lost += lane0.lost.size() + lane1.lost.size();
    lane0.lost.delete();
    lane1.lost.delete();
  endfunction

  function automatic void predict_cut(int port, lane_item item);
    if (item != framing_if_cut[port]) return;
    predicted_drops[2*port+1][CntFraming]++;
    framing_if_cut[port] = null;
  endfunction

  always @(posedge clk) take_starts();

  // Everything in flight may be lost
  function automatic void forgive_all();
    take_starts();
    foreach (expected[key]) for (int i = 0; i < expected[key].size(); i++) expected[key][i].may_drop = 1;
  endfunction

  task automatic hia_send(ref_pkt packet);
    void'(predict(5, packet, 0, 0));
    cm.send(packet);
  endtask

  task automatic usb3_send(int adp, ref_pkt item);
    bytes_t parts[$];
    bit [3:0] pdfs[$];
    if (item.pdf == 4'h4) usb3_segments(item.data, parts, pdfs);
    else begin
      parts.push_back(item.data);
      pdfs.push_back(item.pdf);
    end
    if (model.usb3_active(adp)) begin
      foreach (parts[i]) begin
        ref_pkt segment;
        segment = new(pdfs[i], 7'd8, parts[i].size());
        segment.data = parts[i];
        segment.serial = serial++;
        void'(predict(adp, segment, 0, 0));
      end
    end
    if (adp == 6) usb0.send(item);
    else usb1.send(item);
  endtask

  // Everything that leaves the router is checked against the model
  always @(posedge clk) begin
    while (lane0.received.size() != 0) begin
      ref_pkt packet;
      packet = lane0.received.pop_front();
      if (!pcie_lane_seen(1, packet)) seen_at(1, packet, "port0");
    end
    while (lane1.received.size() != 0) begin
      ref_pkt packet;
      packet = lane1.received.pop_front();
      if (!pcie_lane_seen(3, packet)) seen_at(3, packet, "port1");
    end
    while (cm.data_rx.size() != 0) seen_at(5, cm.data_rx.pop_front(), "host ring");
    while (usb0.received.size() != 0) seen_at(6, usb0.received.pop_front(), "usb3 adapter 6");
    while (usb1.received.size() != 0) seen_at(7, usb1.received.pop_front(), "usb3 adapter 7");
  end

  // Configuration access through the CM, checked against the model. One
  // worker runs them all, so the checking code has a single call site.
  typedef struct {
    bit write;
    int space;
    int adp;
    int addr;
    int size;
    dws_t data;
    bit [55:0] route;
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
      run_cfg(job.write, job.space, job.adp, job.addr, job.size, job.data, result, job.route);
      cfg_result[cfg_done] = result;
      cfg_done++;
    end
  end

  task automatic cfg(bit write, int space, int adp, int addr, int size, dws_t data,
                     output dws_t result, input bit [55:0] route = 0);
    cfg_job_t job;
    int ticket;
    job.write = write;
    job.space = space;
    job.adp = adp;
    job.addr = addr;
    job.size = size;
    job.data = data;
    job.route = route;
    ticket = cfg_issued++;
    cfg_jobs.push_back(job);
    while (cfg_done <= ticket) @(posedge clk);
    result = cfg_result[ticket];
    cfg_result.delete(ticket);
  endtask

  task automatic run_cfg(bit write, int space, int adp, int addr, int size, dws_t data,
                         output dws_t result, input bit [55:0] route);
    dws_t body;
    dws_t want;
    dws_t got;
    dws_t none;
    bit [3:0] got_pdf;
    int action;
    int out_adp;
    bit ok;
    bit [3:0] pdf;
    string what;
    pdf = write ? PdfWrite : PdfRead;
    what = $sformatf("%s space %0d adapter %0d DW %0h size %0d", write ? "write" : "read", space,
                     adp, addr, size);
    body = make_ctl(route, req_dw3(space, adp, addr, size, cm.seq), write ? data : none);
    want = model.control_down(pdf, body, action, out_adp);
    if (action > 1) begin
      fail($sformatf("%s: the model does not answer it locally (action %0d)", what, action));
      return;
    end
    cm.request(pdf, route, space, adp, addr, size, write ? data : none, got, got_pdf, ok);
    result.delete();
    if (!ok) begin
      fail($sformatf("%s: no answer", what));
      return;
    end
    if (action == 1) begin
      check(got_pdf == PdfNotif && got.size() == 4 && got[2][7:0] == want[2][7:0],
            $sformatf("%s: PDF %0h DW3 %08h, expected a notification with code %02h", what,
                      got_pdf, got.size() > 2 ? got[2] : 0, want[2][7:0]));
      if (route != 0)
        check(got[2][13:8] == want[2][13:8], $sformatf(
              "%s: notification adapter %0d, expected %0d", what, got[2][13:8], want[2][13:8]));
      return;
    end
    check(got_pdf == pdf && got.size() == want.size(),
          $sformatf("%s: PDF %0h with %0d DWs, expected %0h with %0d", what, got_pdf, got.size(),
                    pdf, want.size()));
    if (got_pdf != pdf || got.size() != want.size()) return;
    for (int i = 0; i < want.size(); i++) begin
      // Counter values are checked by the balance at the end, not here
      if (space == SpaceCounter && !write && i >= 3) continue;
      check(got[i] == want[i], $sformatf("%s: response DW %0d (register %0h) is %08h, expected %08h",
                                         what, i, addr + i - 3, got[i], want[i]));
    end
    for (int i = 3; i < got.size() - 1; i++) result.push_back(got[i]);
  endtask

  task automatic cfg_read(int space, int adp, int addr, int size, output dws_t result,
                          input bit [55:0] route = 0);
    dws_t none;
    cfg(0, space, adp, addr, size, none, result, route);
  endtask

  task automatic cfg_write(int space, int adp, int addr, dws_t data);
    dws_t result;
    cfg(1, space, adp, addr, data.size(), data, result);
  endtask

  task automatic cfg_write1(int space, int adp, int addr, bit [31:0] value);
    dws_t data;
    data.push_back(value);
    cfg_write(space, adp, addr, data);
  endtask

  // Path setup in the documented order: the hop after this router first,
  // then this router's entry, both DWs in one write
  task automatic path_setup(int adp, int hopid, int out_adp, int out_hopid, int credits,
                            int weight = 1, bit ise = 0, bit ese = 0, int partner_alloc = 16);
    dws_t data;
    if (out_adp == 1) lane0.grant(out_hopid, partner_alloc, 0);
    if (out_adp == 3) lane1.grant(out_hopid, partner_alloc, 0);
    data.push_back(path_dw0(out_adp, out_hopid, credits));
    data.push_back(path_dw1(1, weight, ise, ese));
    cfg_write(SpacePath, adp, 2 * hopid, data);
  endtask

  task automatic path_remove(int adp, int hopid);
    bit [31:0] dw1;
    dw1 = model.path_space[adp][2*hopid+1];
    dw1[31] = 0;
    cfg_write1(SpacePath, adp, 2 * hopid + 1, dw1);
  endtask

  // Reset and bring-up
  task automatic reset_router(int cycles = 8);
    rst <= 1;
    repeat (cycles) @(posedge clk);
    rst <= 0;
    model.reset();
  endtask

  task automatic links_up();
    fork
      lane0.bring_up();
      lane1.bring_up();
    join
    model.link_up[1] = 1;
    model.link_up[3] = 1;
    wait_synced();
  endtask

  task automatic wait_synced(int limit = 2000);
    int waited;
    waited = 0;
    while (!(lane0.tx_credit.synced && lane1.tx_credit.synced && lane0.rx_synced &&
             lane1.rx_synced) && waited < limit) begin
      @(posedge clk);
      waited++;
    end
    check(waited < limit, $sformatf("credit resync not done after %0d cycles", limit));
  endtask

  // Wait until every expected packet arrived and the BFMs are idle
  task automatic drain(int limit = 20000);
    int waited;
    waited = 0;
    while ((outstanding() != 0 || !lane0.idle() || !lane1.idle() || !usb0.idle() ||
            !usb1.idle()) && waited < limit) begin
      @(posedge clk);
      waited++;
    end
    repeat (200) @(posedge clk);
    check(outstanding() == 0, $sformatf("%0d expected packets never arrived", outstanding()));
    check(lane0.idle() && lane1.idle() && usb0.idle() && usb1.idle(),
          "stimulus still queued at the end of the drain");
    foreach (expected[key]) begin
      for (int i = 0; i < expected[key].size(); i++) begin
        if (!expected[key][i].may_drop && i < 4)
          $display("  missing at adapter %0d: %s", key / 128, expected[key][i].show());
      end
    end
  endtask

  // Packets in at the lanes against packets out and counted drops. Every
  // lane packet ends delivered intact, or counted once as HecDropped,
  // NoPath, RxOverrun, Overflow, Poisoned or LinkDiscard. RxOverrun shares
  // DW 07h with the control unit's own counter, so it is read at the Lane 0
  // adapters only.
  bit balance_enabled = 0;
  int lane_in = 0;
  int lane_delivered = 0;

  task automatic read_counters(int adp, output int values[8]);
    dws_t none;
    dws_t answer;
    bit [3:0] answer_pdf;
    bit ok;
    cm.request(PdfRead, 0, SpaceCounter, adp, 0, 8, none, answer, answer_pdf, ok);
    for (int i = 0; i < 8; i++) values[i] = (ok && answer.size() == 12) ? int'(answer[3+i]) : -1;
    if (!ok || answer.size() != 12) fail($sformatf("counters of adapter %0d could not be read", adp));
  endtask

  task automatic balance_check();
    int values[8];
    int drops;
    int overruns;
    int sum[8];
    overruns = 0;
    for (int c = 0; c < 8; c++) sum[c] = 0;
    for (int adp = 0; adp <= model.max_adapter(); adp++) begin
      read_counters(adp, values);
      for (int c = 0; c < 8; c++) sum[c] += values[c];
      for (int c = CntHecCorrected; c <= CntHecDropped; c++) begin
        check(values[c] == predicted_drops[adp][c], $sformatf(
              "adapter %0d counter %0d is %0d, the model predicts %0d", adp, c, values[c],
              predicted_drops[adp][c]));
      end
      check(values[CntFraming] == predicted_drops[adp][CntFraming], $sformatf(
            "adapter %0d Framing is %0d, the model predicts %0d", adp, values[CntFraming],
            predicted_drops[adp][CntFraming]));
      if (model.kind[adp] == KindLane0) begin
        overruns += values[CntRxOverrun];
        check(values[CntRxOverrun] == predicted_drops[adp][CntRxOverrun], $sformatf(
              "adapter %0d RxOverrun is %0d, the model predicts %0d", adp, values[CntRxOverrun],
              predicted_drops[adp][CntRxOverrun]));
      end
    end
    drops = sum[CntHecDropped] + sum[CntNoPath] + overruns + sum[CntOverflow] + sum[CntPoisoned] +
        sum[CntLinkDiscard];
    $display("balance: %0d lane packets in, %0d delivered, %0d counted drops (HecDropped %0d, NoPath %0d, RxOverrun %0d, Overflow %0d, Poisoned %0d, LinkDiscard %0d)",
             lane_in, lane_delivered, drops, sum[CntHecDropped], sum[CntNoPath], overruns,
             sum[CntOverflow], sum[CntPoisoned], sum[CntLinkDiscard]);
    check(lane_in == lane_delivered + drops, $sformatf(
          "%0d lane packets in, but %0d delivered and %0d counted drops", lane_in, lane_delivered,
          drops));
  endtask

  // Credit balance at the end, every cell back
  task automatic end_checks();
    repeat (100) @(posedge clk);
    if (balance_enabled) balance_check();
    checks++;
    failures += lane0.end_check() + lane1.end_check();
    failures += usb0.errors + usb1.errors + cm.errors + cm.mem.errors;
    failures += pcie0.errors;
  endtask

  // Every prediction of the model is delivered, or was allowed to be lost
  // and either lost or still waiting
  task automatic finish();
    take_starts();
    check(outstanding() == 0, $sformatf("%0d packets the model predicts never arrived", outstanding()));
    check(predicted == delivered + missing_allowed + forgiven_left(), $sformatf(
          "the model predicted %0d packets: %0d delivered, %0d lost as allowed, %0d allowed and waiting",
          predicted, delivered, missing_allowed, forgiven_left()));
    if (failures == 0) $display("TEST PASSED %s: %0d checks", test_name, checks);
    else $display("TEST FAILED %s: %0d failures in %0d checks", test_name, failures, checks);
    $finish;
  endtask

  `include "hu_tb_tests.svh"

  // PCIe port pins by adapter
  task automatic pcie_pins(int adp, bit [4:0] ltssm, bit link_up, bit ei_in);
    pcie0.ltssm <= ltssm;
    pcie0.link_up <= link_up;
    pcie0.ei_in <= ei_in;
  endtask

  function automatic bit pcie_perst_n_out(int adp);
    return pe0_perst_n_out;
  endfunction

  function automatic bit pcie_ei_out(int adp);
    return pe0_ei_out;
  endfunction

  function automatic bit pcie_tunnel_up(int adp);
    return pe0_tunnel_up;
  endfunction

  task automatic pcie_send(int adp, bit kind, bytes_t data);
    pcie0.send(kind, data);
  endtask

  function automatic bit pcie_pop(int adp, output bit kind, output int len, output bytes_t data,
                                  output bit nullify);
    if (pcie0.received.size() == 0) return 0;
    kind = pcie0.received[0].kind;
    len = pcie0.received[0].len;
    data = pcie0.received[0].data;
    nullify = pcie0.received[0].nullify;
    void'(pcie0.received.pop_front());
    return 1;
  endfunction

  task automatic pcie_os_send(int adp, bit [127:0] set);
    pcie0.send_os(set);
  endtask

  function automatic bit pcie_os_pop(int adp, output bit [127:0] set);
    if (pcie0.os_received.size() == 0) return 0;
    set = pcie0.os_received.pop_front();
    return 1;
  endfunction

  `include "hu_tb_pcie_tests.svh"
  `include "hu_tb_sleep_tests.svh"
  `include "hu_tb_reset_tests.svh"
  `include "hu_tb_rewrite_tests.svh"
  `include "hu_tb_mix_tests.svh"

  initial begin
    int seed_failures;
    model = new(0);
    for (int a = 0; a < RefNumAdp; a++) for (int c = 0; c < 8; c++) predicted_drops[a][c] = 0;
    if (!$value$plusargs("test=%s", test_name)) test_name = "smoke";
    seed_failures = selfcheck();
    if (seed_failures != 0) $fatal(1, "reference model check values failed");
    checks += 2;
    reset_router();
    start_all();
    if (rewrite_test_named(test_name)) run_rewrite_test(test_name);
    else if (mix_test_named(test_name)) run_mix_test(test_name);
    else run_test(test_name);
    end_checks();
    finish();
  end
