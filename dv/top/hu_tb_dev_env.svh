// Scoreboard, connection manager over the upstream port, and tests of the
// device testbench, included in its module

  ref_router model;
  longint cycle = 0;
  longint watchdog_limit = 200000;
  int checks = 0;
  int failures = 0;
  string test_name;

  localparam int Up = 1;
  localparam int Down1 = 3;
  localparam int Down2 = 5;
  localparam int Usb = 7;

  ref_pkt expected[int][$];
  int serial = 0;
  int lane_in = 0;
  int lane_delivered = 0;
  int predicted_drops[8][8];

  always @(posedge clk) cycle <= cycle + 1;

  always @(posedge clk) begin
    if (cycle > watchdog_limit) $fatal(1, "%s: watchdog at cycle %0d", test_name, cycle);
  end

  function automatic void fail(string text);
    $error("%s: %s", test_name, text);
    failures++;
  endfunction

  function automatic void check(bit condition, string text);
    checks++;
    if (!condition) fail(text);
  endfunction

  // Expected packets per output stream
  function automatic void expect_at(int out_adp, ref_pkt packet);
    expected[out_adp*128+packet.hopid].push_back(packet);
  endfunction

  function automatic int outstanding();
    int count;
    count = 0;
    foreach (expected[key])
      for (int i = 0; i < expected[key].size(); i++) if (!expected[key][i].may_drop) count++;
    return count;
  endfunction

  function automatic void forgive_all();
    foreach (expected[key]) for (int i = 0; i < expected[key].size(); i++) expected[key][i].may_drop = 1;
  endfunction

  function automatic void seen_at(int out_adp, ref_pkt seen, string where);
    int key;
    int match;
    key = out_adp * 128 + seen.hopid;
    if (!expected.exists(key) || expected[key].size() == 0) begin
      fail($sformatf("%s: unexpected packet %s", where, seen.show()));
      return;
    end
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
      if (!lost.may_drop)
        fail($sformatf("%s: %s was never delivered, the next one on its path was", where, lost.show()));
    end
    checks++;
    if (expected[key][0].in_adp inside {Up, Down1, Down2}) lane_delivered++;
    void'(expected[key].pop_front());
  endfunction

  function automatic int port_of(int adp);
    return (adp - 1) / 2;
  endfunction

  function automatic void predict(int in_adp, ref_pkt packet);
    int out_adp;
    int out_hopid;
    ref_pkt out;
    if (!model.route(in_adp, packet.hopid, out_adp, out_hopid)) begin
      predicted_drops[in_adp][CntNoPath]++;
      return;
    end
    out = packet.copy();
    out.source = packet;
    out.hopid = 7'(out_hopid);
    out.in_adp = in_adp;
    if (model.kind[out_adp] == KindLane0) begin
      if (model.link_up[out_adp]) expect_at(out_adp, out);
    end else if (model.kind[out_adp] == KindUsb3Up) begin
      if (model.usb3_active(out_adp) && !(packet.pdf inside {4'h4, 4'h5, 4'h6})) begin
        ref_pkt item;
        item = new(packet.pdf, 7'd0, packet.len);
        item.data = packet.data;
        expect_at(out_adp, item);
      end
    end else fail($sformatf("path to adapter %0d", out_adp));
  endfunction

  function automatic ref_pkt data_pkt(bit [3:0] pdf, int hopid, int len);
    ref_pkt packet;
    packet = random_pkt(pdf, 7'(hopid), len);
    packet.serial = serial++;
    return packet;
  endfunction

  task automatic lane_send(int port, ref_pkt packet);
    packet.in_adp = 2 * port + 1;
    lane_in++;
    predict(2 * port + 1, packet);
    case (port)
      0: lane0.send(packet);
      1: lane1.send(packet);
      default: lane2.send(packet);
    endcase
  endtask

  // Connection manager behind the upstream port: control packets go out
  // on port 0 at HopID 0 and come back the same way
  ref_pkt ctl_rx[$];
  bit [1:0] seq = 0;
  int hotplug_seen = 0;
  bit [31:0] hotplug_log[$];
  bit event_seen = 0;
  bit [1:0] event_seq;
  ref_pkt ack_q[$];

  always @(posedge clk) begin
    while (lane0.received.size() != 0) begin
      ref_pkt packet;
      packet = lane0.received.pop_front();
      if (packet.hopid != 0) seen_at(Up, packet, "port0");
      else take_control(packet);
    end
    while (lane1.received.size() != 0) seen_at(Down1, lane1.received.pop_front(), "port1");
    while (lane2.received.size() != 0) seen_at(Down2, lane2.received.pop_front(), "port2");
    while (usb0.received.size() != 0) seen_at(Usb, usb0.received.pop_front(), "usb3 adapter 7");
  end

  function automatic void take_control(ref_pkt packet);
    dws_t body;
    bit [1:0] number;
    body = bytes_to_dws(packet.data);
    if (!ctl_crc_ok(body)) fail($sformatf("control packet %s with a bad CRC", packet.show()));
    if (packet.pdf == PdfHotPlug || packet.pdf == PdfNotif && packet.len == 16) begin
      number = (packet.pdf == PdfHotPlug) ? body[2][30:29] : body[2][31:30];
      if (packet.pdf == PdfHotPlug) begin
        hotplug_seen++;
        hotplug_log.push_back(body[2]);
        ack_q.push_back(packet);
        event_seen = 1;
        event_seq = number;
        return;
      end
      if (event_seen && number == event_seq) begin
        ack_q.push_back(packet);
        return;
      end
      event_seen = 1;
      event_seq  = number;
    end
    ctl_rx.push_back(packet);
  endfunction

  task automatic acknowledge(dws_t body, bit hotplug);
    dws_t none;
    bit [31:0] dw3;
    dw3 = '0;
    if (hotplug) begin
      dw3[7:0] = EvHotPlugAck;
      dw3[13:8] = body[2][5:0];
      dw3[31:30] = body[2][30:29];
      lane0.send(ctl_pkt(PdfNotif, make_ctl({body[0][23:0], body[1]}, dw3, none)));
    end else begin
      dw3[31:30] = body[2][31:30];
      lane0.send(ctl_pkt(PdfNotifAck, make_ctl({body[0][23:0], body[1]}, dw3, none)));
    end
  endtask

  initial begin
    forever begin
      @(posedge clk);
      if (ack_q.size() != 0) begin
        ref_pkt event_packet;
        event_packet = ack_q.pop_front();
        acknowledge(bytes_to_dws(event_packet.data), event_packet.pdf == PdfHotPlug);
      end
    end
  end

  task automatic request(bit [3:0] pdf, bit [55:0] route, int space, int adapter, int addr,
                         int size, dws_t data, output dws_t answer, output bit [3:0] answer_pdf,
                         output bit ok);
    bit [31:0] dw3;
    dws_t body;
    int waited;
    dw3 = req_dw3(space, adapter, addr, size, seq);
    body = make_ctl(route, dw3, data);
    ok = 0;
    answer_pdf = 0;
    lane0.send(ctl_pkt(pdf, body));
    waited = 0;
    while (!ok && waited < 4000) begin
      @(posedge clk);
      waited++;
      for (int i = 0; i < ctl_rx.size(); i++) begin
        dws_t got;
        got = bytes_to_dws(ctl_rx[i].data);
        if (got.size() >= 4 && (ctl_rx[i].pdf == pdf && got[2] == dw3 ||
                                ctl_rx[i].pdf == PdfNotif &&
                                got[2][7:0] inside {EvConn, EvAddr, EvAdp, EvLen})) begin
          answer = got;
          answer_pdf = ctl_rx[i].pdf;
          ctl_rx.delete(i);
          ok = 1;
          if (answer_pdf == PdfNotif) acknowledge(answer, 0);
          break;
        end
      end
    end
    seq = seq + 1;
  endtask

  task automatic cfg(bit write, int space, int adp, int addr, int size, dws_t data,
                     output dws_t result);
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
    bit [55:0] route;
    pdf = write ? PdfWrite : PdfRead;
    what = $sformatf("%s space %0d adapter %0d DW %0h size %0d", write ? "write" : "read", space,
                     adp, addr, size);

    // Once enumerated the router is addressed by its own TopologyID
    route = model.topology_valid() ? model.topology() : 56'h0;
    body = make_ctl(route, req_dw3(space, adp, addr, size, seq), write ? data : none);
    want = model.control_down(pdf, body, action, out_adp);
    check(action <= 1, $sformatf("%s: the model does not answer it locally", what));
    request(pdf, route, space, adp, addr, size, write ? data : none, got, got_pdf, ok);
    result.delete();
    if (!ok) begin
      fail($sformatf("%s: no answer", what));
      return;
    end
    if (action == 1) begin
      check(got_pdf == PdfNotif && got[2][7:0] == want[2][7:0], $sformatf(
            "%s: PDF %0h DW3 %08h, expected a notification with code %02h", what, got_pdf,
            got.size() > 2 ? got[2] : 0, want[2][7:0]));
      return;
    end
    check(got_pdf == pdf && got.size() == want.size(),
          $sformatf("%s: PDF %0h with %0d DWs (DW3 %08h), expected %0h with %0d", what, got_pdf,
                    got.size(), got.size() > 2 ? got[2] : 0, pdf, want.size()));
    if (got_pdf != pdf || got.size() != want.size()) return;
    for (int i = 0; i < want.size(); i++) begin
      if (space == SpaceCounter && !write && i >= 3) continue;
      check(got[i] == want[i], $sformatf("%s: response DW %0d (register %0h) is %08h, expected %08h",
                                         what, i, addr + i - 3, got[i], want[i]));
    end
    for (int i = 3; i < got.size() - 1; i++) result.push_back(got[i]);
  endtask

  task automatic cfg_read(int space, int adp, int addr, int size, output dws_t result);
    dws_t none;
    cfg(0, space, adp, addr, size, none, result);
  endtask

  task automatic cfg_write1(int space, int adp, int addr, bit [31:0] value);
    dws_t data;
    dws_t result;
    data.push_back(value);
    cfg(1, space, adp, addr, 1, data, result);
  endtask

  task automatic path_setup(int adp, int hopid, int out_adp, int out_hopid, int credits,
                            int weight = 1, int partner_alloc = 16);
    dws_t data;
    dws_t result;
    if (out_adp == Up) lane0.grant(out_hopid, partner_alloc, 0);
    if (out_adp == Down1) lane1.grant(out_hopid, partner_alloc, 0);
    if (out_adp == Down2) lane2.grant(out_hopid, partner_alloc, 0);
    data.push_back(path_dw0(out_adp, out_hopid, credits));
    data.push_back(path_dw1(1, weight, 0, 0));
    cfg(1, SpacePath, adp, 2 * hopid, 2, data, result);
  endtask

  task automatic wait_synced(int limit = 2000);
    int waited;
    waited = 0;
    while (!(lane0.tx_credit.synced && lane1.tx_credit.synced && lane2.tx_credit.synced &&
             lane0.rx_synced && lane1.rx_synced && lane2.rx_synced) && waited < limit) begin
      @(posedge clk);
      waited++;
    end
    check(waited < limit, $sformatf("credit resync not done after %0d cycles", limit));
  endtask

  task automatic links_up();
    fork
      lane0.bring_up();
      lane1.bring_up();
      lane2.bring_up();
    join
    model.link_up[Up] = 1;
    model.link_up[Down1] = 1;
    model.link_up[Down2] = 1;
    wait_synced();
    repeat (1000) @(posedge clk);
  endtask

  task automatic drain(int limit = 20000);
    int waited;
    waited = 0;
    while ((outstanding() != 0 || !lane0.idle() || !lane1.idle() || !lane2.idle() ||
            !usb0.idle()) && waited < limit) begin
      @(posedge clk);
      waited++;
    end
    repeat (200) @(posedge clk);
    check(outstanding() == 0, $sformatf("%0d expected packets never arrived", outstanding()));
  endtask

  task automatic enumerate();
    dws_t values;
    cfg_read(SpaceRouter, 0, 0, 16, values);
    for (int adp = 0; adp < 8; adp++) cfg_read(SpaceAdapter, adp, 0, model.adapter_dws(adp), values);
    cfg_write1(SpaceRouter, 0, 2, 32'h0000_0001);
    cfg_write1(SpaceRouter, 0, 1, 32'h0010_0000);
    cfg_write1(SpaceRouter, 0, 3, 32'h8000_0000);
    cfg_write1(SpaceRouter, 0, 5, 32'h8000_0000);
    cfg_read(SpaceRouter, 0, 0, 8, values);
  endtask

  task automatic lane_paths();
    for (int k = 0; k < 4; k++) begin
      path_setup(Down1, 8 + k, Down2, 16 + k, 8, k + 1);
      path_setup(Down2, 8 + k, Down1, 16 + k, 8, k + 1);
    end
    repeat (50) @(posedge clk);
  endtask

  // Enumeration through the upstream port, traffic between the downstream ports
  task automatic test_dev_enum();
    start();
    enumerate();
    lane_paths();
    lane1.ready_percent = 70;
    lane2.ready_percent = 70;
    for (int i = 0; i < 300; i++)
      lane_send(1 + $urandom_range(1), data_pkt(4'h9, 8 + $urandom_range(3), $urandom_range(256, 1)));
    drain();
  endtask

  // Upstream loss in mid-traffic: registers back to reset, paths and
  // buffers cleared within 300 cycles, Link Recovery on the ports that stay up
  task automatic test_dev_loss();
    dws_t values;
    longint lost_at;
    longint lr_at[2];
    int ready;
    if (!$value$plusargs("ready=%d", ready)) ready = 30;
    start();
    enumerate();
    lane_paths();
    lane1.ready_percent = ready;
    lane2.ready_percent = ready;
    for (int i = 0; i < 300; i++)
      lane_send(1 + $urandom_range(1), data_pkt(4'h9, 8 + $urandom_range(3), $urandom_range(256, 1)));
    repeat (600) @(posedge clk);

    lane1.send_q.delete();
    lane2.send_q.delete();
    lane1.held_at_sync = -1;
    lane2.held_at_sync = -1;
    lost_at = cycle;
    lane0.take_down();

    // Nothing sent before the loss may be delivered intact after it; a
    // packet half sent is completed poisoned and dropped by the logical layer
    repeat (2) @(posedge clk);
    expected.delete();
    lane1.ready_percent = 100;
    lane2.ready_percent = 100;
    model.reset();
    model.link_up[Down1] = 1;
    model.link_up[Down2] = 1;
    lr_at[0] = -1;
    lr_at[1] = -1;
    repeat (300) begin
      @(posedge clk);
      if (p1_lr_req && lr_at[0] < 0) lr_at[0] = cycle;
      if (p2_lr_req && lr_at[1] < 0) lr_at[1] = cycle;
    end
    $display("loss: Link Recovery requested %0d and %0d cycles after upstream loss",
             lr_at[0] - lost_at, lr_at[1] - lost_at);
    check(lr_at[0] >= 0 && lr_at[1] >= 0, "no Link Recovery request on a downstream port within 300 cycles");
    repeat (600) @(posedge clk);
    check(lane1.held_at_sync == 0 && lane2.held_at_sync == 0, $sformatf(
          "cells still held at the resync after upstream loss: %0d and %0d", lane1.held_at_sync,
          lane2.held_at_sync));
    check(u0_remote_term === 1'b0, "remote termination kept after upstream loss");

    // Plug again: every register at reset, every path gone
    lane0.bring_up();
    model.link_up[Up] = 1;
    wait_synced();
    repeat (500) @(posedge clk);
    cfg_read(SpaceRouter, 0, 0, 16, values);
    cfg_read(SpacePath, Down1, 16, 8, values);
    cfg_read(SpacePath, Down2, 16, 8, values);
    for (int adp = 0; adp < 8; adp++) cfg_read(SpaceAdapter, adp, 0, model.adapter_dws(adp), values);
    lane1.ready_percent = 100;
    lane2.ready_percent = 100;
    drain();
    enumerate();
    lane_paths();
    for (int i = 0; i < 100; i++)
      lane_send(1 + $urandom_range(1), data_pkt(4'h9, 8 + $urandom_range(3), $urandom_range(256, 1)));
    drain();
  endtask

  // Sleep once the buffers are empty, then wake to Uninitialized Plugged
  task automatic test_dev_sleep();
    dws_t values;
    int waited;
    start();
    enumerate();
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

  task automatic start();
    rst <= 1;
    repeat (8) @(posedge clk);
    rst <= 0;
    model.reset();
    links_up();
  endtask

  initial begin
    for (int a = 0; a < 8; a++) for (int c = 0; c < 8; c++) predicted_drops[a][c] = 0;
    model = new(1);
    if (!$value$plusargs("test=%s", test_name)) test_name = "dev_enum";
    if (selfcheck() != 0) $fatal(1, "reference model check values failed");
    checks += 2;
    case (test_name)
      "dev_enum": test_dev_enum();
      "dev_loss": test_dev_loss();
      "dev_sleep": test_dev_sleep();
      default: fail($sformatf("no test named %s", test_name));
    endcase
    repeat (100) @(posedge clk);
    checks++;
    failures += lane1.end_check() + lane2.end_check() + usb0.errors;

    // The upstream port carries control packets only, and upstream loss
    // clears its credits, so its balance is not checked
    failures += lane0.errors + lane0.tx_credit.errors;
    if (failures == 0 && checks > 0) $display("TEST PASSED %s: %0d checks", test_name, checks);
    else $display("TEST FAILED %s: %0d failures in %0d checks", test_name, failures, checks);
    $finish;
  end
