// Scoreboard, connection manager and checks of the device testbench, included in its module

  localparam int Up = 1;
  localparam int Down1 = 3;
  localparam int Down2 = 5;
  localparam int Usb = 7;

  ref_router model;
  longint cycle = 0;
  longint watchdog_limit = 400000;
  int checks = 0;
  int base_checks = 0;
  int failures = 0;
  string test_name;

  // Expected packets per output stream, keyed by adapter * 128 + HopID
  ref_pkt expected[int][$];
  int missing_allowed = 0;
  int delivered = 0;
  int delivered_serials[$];
  int serial = 0;

  // Drops the model predicts, by adapter and error counter
  int predicted[RefNumAdp][8];

  // Every packet the model expects at an output, and what became of it
  int expected_total = 0;
  int forgotten = 0;

  // Outcome of the last packet through predict, kept per port in send order
  // where the receive spacing rule is followed
  typedef enum int {
    OutNone,
    OutExpected,
    OutLinkDiscard,
    OutPoisoned,
    OutUsb3
  } outcome_e;

  typedef struct {
    ref_pkt packet;
    bit routed;
    bit framing;
    outcome_e outcome;
    ref_pkt out;
    int out_adp;
  } sent_t;

  sent_t last_sent;
  bit spacing_track[3];
  sent_t sent_order[3][$];
  ref_spacing spacing[3];
  int overruns_seen[3];
  int starts_seen[3];

  // Control packets among the drops that the lane counters count
  int control_drops = 0;

  // Beats that end a 256-byte packet and start a 4-byte one
  int rx_open_len[3];
  int end_256_start_4[3];

  // Poisoned packets end as Poisoned at the ingress buffer or the egress
  int poisoned_predicted = 0;

  // Data packets into the lanes and out of the router
  int data_in = 0;
  int data_out = 0;

  // USB3 reassembly the model expects
  bytes_t u3_partial;
  bit u3_open = 0;
  int u3_segments = 0;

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

  //--------------------------------------------------------------------------
  // Scoreboard

  function automatic void expect_at(int out_adp, ref_pkt packet);
    expected[out_adp*128+packet.hopid].push_back(packet);
    expected_total++;
  endfunction

  function automatic int outstanding();
    int count;
    count = 0;
    foreach (expected[key])
      for (int i = 0; i < expected[key].size(); i++) if (!expected[key][i].may_drop) count++;
    return count;
  endfunction

  function automatic void allow_loss_all();
    foreach (expected[key]) for (int i = 0; i < expected[key].size(); i++) expected[key][i].may_drop = 1;
  endfunction

  function automatic void forget_expected();
    foreach (expected[key]) begin
      forgotten += expected[key].size();
      expected[key].delete();
    end
  endfunction

  // Expected packets that are still waiting and may be lost
  function automatic int waiting_allowed();
    int count;
    count = 0;
    foreach (expected[key])
      for (int i = 0; i < expected[key].size(); i++) if (expected[key][i].may_drop) count++;
    return count;
  endfunction

  // Packets of one stream arrive in order; an expected packet skipped over
  // is a loss, an error unless it was allowed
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
      if (lost.may_drop) missing_allowed++;
      else fail($sformatf("%s: %s never arrived, a later one on its path did", where, lost.show()));
    end
    checks++;
    delivered_serials.push_back(expected[key][0].serial);
    void'(expected[key].pop_front());
    delivered++;
    if (seen.hopid != 0) data_out++;
  endfunction

  // A lane packet from in_adp through the model
  function automatic void predict(int in_adp, ref_pkt packet, bit [31:0] fault, int dw_delta);
    bit [31:0] fixed;
    int header_kind;
    int out_adp;
    int out_hopid;
    ref_pkt out;
    last_sent.packet = packet;
    last_sent.routed = 0;
    last_sent.framing = 0;
    last_sent.outcome = OutNone;
    last_sent.out = null;
    last_sent.out_adp = 0;
    header_kind = classify_header(packet.header() ^ fault, fixed);
    if (header_kind == 2) begin
      predicted[in_adp][CntHecDropped]++;
      return;
    end
    if (header_kind == 1) predicted[in_adp][CntHecCorrected]++;
    if (!model.route(in_adp, fixed[22:16], out_adp, out_hopid)) begin
      predicted[in_adp][CntNoPath]++;
      return;
    end
    last_sent.routed = 1;
    last_sent.framing = (dw_delta != 0);
    last_sent.out_adp = out_adp;
    if (dw_delta != 0) predicted[in_adp][CntFraming]++;
    out = packet.copy();
    out.source = packet;
    out.hopid = 7'(out_hopid);
    out.in_adp = in_adp;
    out.in_hopid = packet.hopid;
    if (dw_delta != 0) out.poison = 1;
    case (model.kind[out_adp])
      KindLane0: begin
        if (!model.link_up[out_adp]) begin
          predicted[out_adp][CntLinkDiscard]++;
          last_sent.outcome = OutLinkDiscard;
        end else if (out.poison) begin
          poisoned_predicted++;
          last_sent.outcome = OutPoisoned;
        end else begin
          expect_at(out_adp, out);
          last_sent.outcome = OutExpected;
          last_sent.out = out;
        end
      end
      KindUsb3Up: begin
        predict_usb3_out(out);
        last_sent.outcome = OutUsb3;
      end
      KindPcieDown, KindPcieUp: predict_pcie_out(out_adp, out);
      default: fail($sformatf("path to adapter %0d of kind %0d", out_adp, model.kind[out_adp]));
    endcase
  endfunction

  // Tunneled packets become link items at the USB3 adapter
  function automatic void predict_usb3_out(ref_pkt packet);
    ref_pkt item;
    if (packet.poison || !model.usb3_active(Usb)) begin
      u3_open = 0;
      return;
    end
    case (packet.pdf)
      4'h4: begin
        u3_partial = packet.data;
        u3_open = 1;
        u3_segments = 1;
      end
      4'h5, 4'h6: begin
        if (u3_open) foreach (packet.data[i]) u3_partial.push_back(packet.data[i]);
        u3_segments++;
        if (u3_partial.size() > 1044) u3_open = 0;
        if (u3_open && packet.pdf == 4'h6) begin
          if (usb3_length_ok(u3_partial)) begin
            item = new(4'h4, 7'd0, u3_partial.size());
            item.data = u3_partial;
            expect_at(Usb, item);
          end else begin
            predicted[Usb][CntFraming] += u3_segments;
          end
          u3_open = 0;
        end
      end
      4'h0, 4'h1, 4'h2, 4'h3, 4'h7, 4'hE: begin
        u3_open = 0;
        item = new(packet.pdf, 7'd0, packet.len);
        item.data = packet.data;
        expect_at(Usb, item);
      end
      default: ;
    endcase
  endfunction

  function automatic ref_pkt data_pkt(bit [3:0] pdf, int hopid, int len);
    ref_pkt packet;
    packet = random_pkt(pdf, 7'(hopid), len);
    packet.serial = serial++;
    return packet;
  endfunction

  // Send a packet from the partner of USB4 port p
  task automatic lane_send(int port, ref_pkt packet, bit [31:0] fault = 0, int dw_delta = 0);
    lane_item item;
    item = new(packet, fault, dw_delta);
    lane_send_item(port, item);
  endtask

  // The same with the item's own placement on the wire. A cut item loses
  // its end beat to a link drop, so it is predicted as ending early.
  task automatic lane_send_item(int port, lane_item item, bit cut = 0);
    ref_pkt packet;
    bit [31:0] fault;
    int dw_delta;
    packet = item.packet;
    fault = item.fault;
    dw_delta = cut ? -1 : item.dw_delta;
    packet.fault = fault;
    if (packet.hopid == 0 && port != 0) begin
      ref_pkt out;
      out = packet.copy();
      out.source = packet;
      last_sent.packet = packet;
      last_sent.routed = 1;
      last_sent.framing = 0;
      last_sent.outcome = OutNone;
      last_sent.out = null;
      last_sent.out_adp = Up;
      if (fault == 0 && dw_delta == 0) begin
        expect_at(Up, out);
        last_sent.outcome = OutExpected;
        last_sent.out = out;
      end
    end else predict(2 * port + 1, packet, fault, dw_delta);
    if (spacing_track[port]) sent_order[port].push_back(last_sent);
    if (packet.hopid != 0) data_in++;
    case (port)
      0: lane0.send_item(item);
      1: lane1.send_item(item);
      default: lane2.send_item(item);
    endcase
  endtask

  task automatic usb3_send(ref_pkt item);
    bytes_t parts[$];
    bit [3:0] pdfs[$];
    if (item.pdf == 4'h4) usb3_segments(item.data, parts, pdfs);
    else begin
      parts.push_back(item.data);
      pdfs.push_back(item.pdf);
    end
    if (model.usb3_active(Usb)) begin
      foreach (parts[i]) begin
        ref_pkt segment;
        segment = new(pdfs[i], 7'd8, parts[i].size());
        segment.data = parts[i];
        segment.serial = serial++;
        predict(Usb, segment, 0, 0);
      end
    end else predicted[Usb][CntNoPath]++;
    usb.send(item);
  endtask

  function automatic bit lanes_idle();
    return lane0.idle() && lane1.idle() && lane2.idle() && usb.idle();
  endfunction

  //--------------------------------------------------------------------------
  // Connection manager behind port 0. It sends control packets on HopID 0
  // through the partner of the upstream port and reads what comes back there.

  ref_pkt ctl_rx[$];
  dws_t error_rx[$];
  int cm_errors = 0;
  bit [1:0] cm_seq = 0;
  int cm_timeout = 3000;
  int cm_retries = 3;
  int cm_retry_count = 0;

  // A write to the TopologyID may be answered with the old or the new value,
  // since the specification leaves it open
  bit [55:0] topology_before;

  // Events from this router, numbered by the route string they carry:
  // every new one is acted on once, copies are acknowledged again
  ref_event_seq event_numbers = new();
  int events_new = 0;
  int event_copies = 0;
  int acks_sent = 0;
  int acks_to_lose = 0;
  int acks_to_repeat = 0;
  bit acks_enabled = 1;
  bit [31:0] hotplug_log[$];
  longint event_cycle[$];
  bit [31:0] event_log[$];

  function automatic bit [55:0] own_route();
    return model.topology_valid() ? model.topology() : 56'h0;
  endfunction

  task automatic cm_send(ref_pkt packet);
    lane0.send(packet);
  endtask

  function automatic bit [55:0] route_of(dws_t body);
    return {body[0][23:0], body[1]};
  endfunction

  bit trace_control = $test$plusargs("trace_control");

  // Everything on HopID 0 that reaches the CM
  task automatic cm_take(ref_pkt packet);
    dws_t body;
    bit is_event;
    body = bytes_to_dws(packet.data);
    is_event = 0;
    if (trace_control)
      $display("trace %0d: control packet PDF %0h at the CM, DW3 %08h", cycle, packet.pdf,
               body.size() > 2 ? body[2] : 32'h0);
    if (expected.exists(Up * 128)) begin
      for (int i = 0; i < expected[Up*128].size(); i++) begin
        if (expected[Up*128][i].differs(packet) == "") begin
          seen_at(Up, packet, "port 0");
          return;
        end
      end
    end
    if (body.size() == 4 && route_of(body) == model.topology() && ctl_crc_ok(body)) begin
      if (packet.pdf == PdfHotPlug) is_event = 1;
      if (packet.pdf == PdfNotif && body[2][7:0] inside {EvConn, EvAddr, EvAdp, EvLen}) is_event = 1;
    end
    if (is_event) event_in(packet.pdf, body);
    else ctl_rx.push_back(packet);
  endtask

  task automatic event_in(bit [3:0] pdf, dws_t body);
    bit [1:0] seq;
    bit [1:0] wanted;
    int kind;
    seq = event_seq_of(pdf, body[2]);
    wanted = event_numbers.expected(route_of(body));
    kind = event_numbers.take(route_of(body), seq);
    if (kind == 1) event_copies++;
    else begin
      events_new++;
      if (kind == 2) begin
        $error("cm: event %0h DW3 %08h has sequence number %0d, expected %0d", pdf, body[2], seq,
               wanted);
        cm_errors++;
      end
      event_log.push_back(body[2]);
      event_cycle.push_back(cycle);
      if (pdf == PdfHotPlug) hotplug_log.push_back(body[2]);
      else error_rx.push_back(body);
    end
    if (!acks_enabled) return;
    if (acks_to_lose > 0) begin
      acks_to_lose--;
      return;
    end
    acknowledge(pdf, body);
    if (acks_to_repeat > 0) begin
      acks_to_repeat--;
      acknowledge(pdf, body);
    end
  endtask

  // A new enumeration starts the sequence numbers again
  function automatic void cm_forget();
    event_numbers.clear();
  endfunction

  task automatic acknowledge(bit [3:0] pdf, dws_t body);
    dws_t none;
    bit [31:0] dw3;
    dw3 = '0;
    if (pdf == PdfHotPlug) begin
      dw3[7:0] = EvHotPlugAck;
      dw3[13:8] = body[2][5:0];
      dw3[31:30] = body[2][30:29];
      lane0.send(ctl_pkt(PdfNotif, make_ctl(route_of(body), dw3, none)));
    end else begin
      dw3[31:30] = body[2][31:30];
      lane0.send(ctl_pkt(PdfNotifAck, make_ctl(route_of(body), dw3, none)));
    end
    acks_sent++;
  endtask

  // One request at a time: send, wait for the response with the same DW3
  // or an error notification, send again on time-out
  task automatic request(bit [3:0] pdf, bit [55:0] route, int space, int adapter, int addr,
                         int size, dws_t data, output dws_t answer, output bit [3:0] answer_pdf,
                         output bit ok);
    bit [31:0] dw3;
    dws_t body;
    int tries;
    dw3 = req_dw3(space, adapter, addr, size, cm_seq);
    body = make_ctl(route, dw3, data);
    ok = 0;
    answer_pdf = 0;
    tries = 0;
    error_rx.delete();
    while (!ok && tries <= cm_retries) begin
      int waited;
      if (tries > 0) cm_retry_count++;
      cm_send(ctl_pkt(pdf, body));
      waited = 0;
      while (!ok && waited < cm_timeout) begin
        @(posedge clk);
        waited++;
        for (int i = 0; i < ctl_rx.size(); i++) begin
          dws_t got;
          got = bytes_to_dws(ctl_rx[i].data);
          if (ctl_rx[i].pdf == pdf && got.size() >= 4 && got[2] == dw3) begin
            answer = got;
            answer_pdf = pdf;
            ctl_rx.delete(i);
            ok = 1;
            break;
          end
        end
        if (!ok && error_rx.size() != 0) begin
          answer = error_rx.pop_front();
          answer_pdf = PdfNotif;
          ok = 1;
        end
      end
      tries++;
    end
    if (ok && !ctl_crc_ok(answer)) begin
      $error("cm: answer to a request of type %0h has a bad CRC", pdf);
      cm_errors++;
    end
    if (ok && route_of(answer) != model.topology() && route_of(answer) != topology_before) begin
      $error("cm: answer carries route %014h, the router's TopologyID is %014h", route_of(answer),
             model.topology());
      cm_errors++;
    end
    cm_seq = cm_seq + 1;
  endtask

  // Configuration access checked against the model
  task automatic cfg(bit write, int space, int adp, int addr, int size, dws_t data,
                     output dws_t result, input bit [55:0] route = own_route());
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
    body = make_ctl(route, req_dw3(space, adp, addr, size, cm_seq), write ? data : none);
    topology_before = model.topology();
    want = model.control_down(pdf, body, action, out_adp);
    result.delete();
    if (action > 1) begin
      fail($sformatf("%s: the model does not answer it here (action %0d)", what, action));
      return;
    end
    request(pdf, route, space, adp, addr, size, write ? data : none, got, got_pdf, ok);
    if (!ok) begin
      fail($sformatf("%s: no answer", what));
      return;
    end
    if (action == 1) begin
      check(got_pdf == PdfNotif && got.size() == 4 && got[2][7:0] == want[2][7:0] &&
            got[2][13:8] == want[2][13:8],
            $sformatf("%s: PDF %0h DW3 %08h, expected a notification with code %02h adapter %0d",
                      what, got_pdf, got.size() > 2 ? got[2] : 0, want[2][7:0], want[2][13:8]));
      return;
    end
    check(got_pdf == pdf && got.size() == want.size(),
          $sformatf("%s: PDF %0h with %0d DWs, expected %0h with %0d", what, got_pdf, got.size(),
                    pdf, want.size()));
    if (got_pdf != pdf || got.size() != want.size()) return;
    for (int i = 0; i < want.size() - 1; i++) begin
      if (i < 2 && route_of(got) == topology_before) continue;
      // Counters are compared with the testbench's own prediction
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

  task automatic cfg_write(int space, int adp, int addr, dws_t data);
    dws_t result;
    cfg(1, space, adp, addr, data.size(), data, result);
  endtask

  task automatic cfg_write1(int space, int adp, int addr, bit [31:0] value);
    dws_t data;
    data.push_back(value);
    cfg_write(space, adp, addr, data);
  endtask

  // Path setup in the documented order, from the far end back: the hop after
  // this router gets its allocation first, then this router's entry, both
  // DWs in one write
  task automatic path_setup(int adp, int hopid, int out_adp, int out_hopid, int credits,
                            int weight = 1, bit ise = 0, bit ese = 0, int partner_alloc = 16,
                            bit partner_ise = 0);
    dws_t data;
    case (out_adp)
      Up: lane0.grant(out_hopid, partner_alloc, partner_ise);
      Down1: lane1.grant(out_hopid, partner_alloc, partner_ise);
      Down2: lane2.grant(out_hopid, partner_alloc, partner_ise);
      default: ;
    endcase
    data.push_back(path_dw0(out_adp, out_hopid, credits));
    data.push_back(path_dw1(1, weight, ise, ese));
    cfg_write(SpacePath, adp, 2 * hopid, data);
  endtask

  // Teardown in the documented order: this router's entry first
  task automatic path_remove(int adp, int hopid);
    bit [31:0] dw1;
    dw1 = model.path_space[adp][2*hopid+1];
    dw1[31] = 0;
    cfg_write1(SpacePath, adp, 2 * hopid + 1, dw1);
  endtask

  //--------------------------------------------------------------------------
  // Lane pins by port

  logic pin_rx_valid[3];
  logic pin_rx_sop[3];
  logic pin_rx_eop[3];
  logic [2:0] pin_rx_sop_dw[3];
  logic [2:0] pin_rx_eop_dw[3];
  logic [255:0] pin_rx_data[3];
  logic pin_tx_valid[3];
  logic pin_tx_ready[3];
  logic pin_tx_sop[3];
  logic pin_tx_eop[3];
  logic [2:0] pin_tx_sop_dw[3];
  logic [2:0] pin_tx_eop_dw[3];
  logic [255:0] pin_tx_data[3];
  logic pin_tx_poison[3];
  logic pin_link_up[3];
  logic pin_link_recovery[3];

  assign pin_rx_valid[0] = p0_rx_valid;
  assign pin_rx_sop[0] = p0_rx_sop;
  assign pin_rx_eop[0] = p0_rx_eop;
  assign pin_rx_sop_dw[0] = p0_rx_sop_dw;
  assign pin_rx_eop_dw[0] = p0_rx_eop_dw;
  assign pin_rx_data[0] = p0_rx_data;
  assign pin_tx_valid[0] = p0_tx_valid;
  assign pin_tx_ready[0] = p0_tx_ready;
  assign pin_tx_sop[0] = p0_tx_sop;
  assign pin_tx_eop[0] = p0_tx_eop;
  assign pin_tx_sop_dw[0] = p0_tx_sop_dw;
  assign pin_tx_eop_dw[0] = p0_tx_eop_dw;
  assign pin_tx_data[0] = p0_tx_data;
  assign pin_tx_poison[0] = p0_tx_poison;
  assign pin_link_up[0] = p0_link_up;
  assign pin_link_recovery[0] = p0_link_recovery;

  assign pin_rx_valid[1] = p1_rx_valid;
  assign pin_rx_sop[1] = p1_rx_sop;
  assign pin_rx_eop[1] = p1_rx_eop;
  assign pin_rx_sop_dw[1] = p1_rx_sop_dw;
  assign pin_rx_eop_dw[1] = p1_rx_eop_dw;
  assign pin_rx_data[1] = p1_rx_data;
  assign pin_tx_valid[1] = p1_tx_valid;
  assign pin_tx_ready[1] = p1_tx_ready;
  assign pin_tx_sop[1] = p1_tx_sop;
  assign pin_tx_eop[1] = p1_tx_eop;
  assign pin_tx_sop_dw[1] = p1_tx_sop_dw;
  assign pin_tx_eop_dw[1] = p1_tx_eop_dw;
  assign pin_tx_data[1] = p1_tx_data;
  assign pin_tx_poison[1] = p1_tx_poison;
  assign pin_link_up[1] = p1_link_up;
  assign pin_link_recovery[1] = p1_link_recovery;

  assign pin_rx_valid[2] = p2_rx_valid;
  assign pin_rx_sop[2] = p2_rx_sop;
  assign pin_rx_eop[2] = p2_rx_eop;
  assign pin_rx_sop_dw[2] = p2_rx_sop_dw;
  assign pin_rx_eop_dw[2] = p2_rx_eop_dw;
  assign pin_rx_data[2] = p2_rx_data;
  assign pin_tx_valid[2] = p2_tx_valid;
  assign pin_tx_ready[2] = p2_tx_ready;
  assign pin_tx_sop[2] = p2_tx_sop;
  assign pin_tx_eop[2] = p2_tx_eop;
  assign pin_tx_sop_dw[2] = p2_tx_sop_dw;
  assign pin_tx_eop_dw[2] = p2_tx_eop_dw;
  assign pin_tx_data[2] = p2_tx_data;
  assign pin_tx_poison[2] = p2_tx_poison;
  assign pin_link_up[2] = p2_link_up;
  assign pin_link_recovery[2] = p2_link_recovery;

  function automatic bit [31:0] dw_of(logic [255:0] data, logic [2:0] index);
    return data[32*index+:32];
  endfunction

  // Header of the packet that starts in a transmit beat
  function automatic bit [31:0] tx_header(int port);
    return dw_of(pin_tx_data[port], pin_tx_sop_dw[port]);
  endfunction

  function automatic bit [31:0] rx_header(int port);
    return dw_of(pin_rx_data[port], pin_rx_sop_dw[port]);
  endfunction

  function automatic bit [6:0] header_hopid(bit [31:0] header);
    return header[22:16];
  endfunction

  function automatic bit [3:0] header_pdf(bit [31:0] header);
    return header[31:28];
  endfunction

  // A beat whose end belongs to the packet open before it, not to one that
  // starts in the same beat
  function automatic bit ends_open(bit sop, bit eop, logic [2:0] sop_dw, logic [2:0] eop_dw);
    return eop && (!sop || eop_dw < sop_dw);
  endfunction

  //--------------------------------------------------------------------------
  // Receive spacing rule at the router's pins

  // A routed start inside the window of an earlier start is dropped as an
  // overrun. A port with spacing_track set maps its starts to the packets
  // sent through lane_send in order, so an overrun takes its packet out of
  // the prediction. On any other port the partner must keep the rule.
  initial
    for (int p = 0; p < 3; p++) begin
      spacing_track[p] = 0;
      spacing[p] = new();
      overruns_seen[p] = 0;
      starts_seen[p] = 0;
      rx_open_len[p] = 0;
      end_256_start_4[p] = 0;
    end

  function automatic void drop_expected(ref_pkt out, int out_adp);
    int key;
    key = out_adp * 128 + out.hopid;
    if (!expected.exists(key)) return;
    for (int i = 0; i < expected[key].size(); i++)
      if (expected[key][i] == out) begin
        expected[key].delete(i);
        expected_total--;
        return;
      end
    fail($sformatf("overrun of %s, which already left the router", out.show()));
  endfunction

  function automatic void rx_start(int port, bit [31:0] header);
    bit overrun;
    sent_t sent;
    starts_seen[port]++;
    overrun = spacing[port].start(cycle, header);
    if (!spacing_track[port]) begin
      if (overrun) fail($sformatf("port %0d: partner start %08h at cycle %0d breaks the spacing rule",
                                  port, header, cycle));
      return;
    end
    if (sent_order[port].size() == 0) begin
      fail($sformatf("port %0d: start %08h at cycle %0d with no packet sent", port, header, cycle));
      return;
    end
    sent = sent_order[port].pop_front();
    if ((sent.packet.header() ^ sent.packet.fault) != header) begin
      fail($sformatf("port %0d: start %08h at cycle %0d, expected %s", port, header, cycle,
                     sent.packet.show()));
      return;
    end
    if (!overrun || !sent.routed) return;
    overruns_seen[port]++;
    predicted[2*port+1][CntRxOverrun]++;
    if (sent.packet.hopid == 0) control_drops++;
    if (sent.framing) predicted[2*port+1][CntFraming]--;
    case (sent.outcome)
      OutExpected: drop_expected(sent.out, sent.out_adp);
      OutLinkDiscard: predicted[sent.out_adp][CntLinkDiscard]--;
      OutPoisoned: poisoned_predicted--;
      OutUsb3: fail($sformatf("port %0d: overrun of a USB3 segment, which the test does not model", port));
      default: ;
    endcase
  endfunction

  always @(posedge clk) begin
    if (!rst)
      for (int p = 0; p < 3; p++)
        if (pin_rx_valid[p] && pin_link_up[p] && !pin_link_recovery[p]) begin
          if (pin_rx_sop[p] && rx_open_len[p] == 256 && length_of(rx_header(p)) == 4 &&
              ends_open(pin_rx_sop[p], pin_rx_eop[p], pin_rx_sop_dw[p], pin_rx_eop_dw[p]))
            end_256_start_4[p]++;
          if (pin_rx_sop[p]) begin
            rx_open_len[p] = length_of(rx_header(p));
            rx_start(p, rx_header(p));
          end
        end
  end

  //--------------------------------------------------------------------------
  // Traffic out of the router goes to the scoreboard or to the CM

  int poisoned_seen_before[3];

  always @(posedge clk) begin
    while (lane0.received.size() != 0) begin
      ref_pkt packet;
      packet = lane0.received.pop_front();
      if (packet.hopid == 0) cm_take(packet);
      else if (!pcie_lane_seen(Up, packet)) seen_at(Up, packet, "port 0");
    end
    while (lane1.received.size() != 0) begin
      ref_pkt packet;
      packet = lane1.received.pop_front();
      if (!pcie_lane_seen(Down1, packet)) seen_at(Down1, packet, "port 1");
    end
    while (lane2.received.size() != 0) begin
      ref_pkt packet;
      packet = lane2.received.pop_front();
      if (!pcie_lane_seen(Down2, packet)) seen_at(Down2, packet, "port 2");
    end
    while (usb.received.size() != 0) seen_at(Usb, usb.received.pop_front(), "usb3 adapter 7");
  end

  // Beat trace of one port's transmit side between two cycles, for failure cases
  int trace_port = -1;
  longint trace_from = 0;
  longint trace_to = 0;
  initial begin
    void'($value$plusargs("trace_port=%d", trace_port));
    void'($value$plusargs("trace_from=%d", trace_from));
    void'($value$plusargs("trace_to=%d", trace_to));
  end

  always @(posedge clk) begin
    if (trace_port >= 0 && trace_port < 3 && cycle >= trace_from && cycle <= trace_to)
      $display("trace %0d: port %0d valid %b ready %b sop %b at %0d eop %b at %0d poison %b DW0 %08h up %b rec %b",
               cycle, trace_port, pin_tx_valid[trace_port], pin_tx_ready[trace_port],
               pin_tx_sop[trace_port], pin_tx_sop_dw[trace_port], pin_tx_eop[trace_port],
               pin_tx_eop_dw[trace_port], pin_tx_poison[trace_port], pin_tx_data[trace_port][31:0],
               pin_link_up[trace_port], pin_link_recovery[trace_port]);
  end

  //--------------------------------------------------------------------------
  // Credit records: every SYNC carries the allocation of the entry

  int sync_errors = 0;
  function automatic void check_sync(int adp, bit [25:0] record);
    path_t entry;
    int want;
    if (record[25:23] != RecSync) return;
    entry = model.path(adp, record[22:16]);
    want = entry.valid ? entry.credits : 0;
    if (int'(record[15:8]) != want) begin
      $error("adapter %0d: SYNC of HopID %0d gives allocation %0d, the entry has %0d", adp,
             record[22:16], record[15:8], want);
      sync_errors++;
    end
    if (int'(record[7:0]) > want + LanePool) begin
      $error("adapter %0d: SYNC of HopID %0d holds %0d cells, above %0d allocated plus the pool", adp,
             record[22:16], record[7:0], want);
      sync_errors++;
    end
  endfunction

  bit sync_check_on = 1;
  always @(posedge clk) begin
    if (!rst && sync_check_on) begin
      if (p0_crec_out_valid) check_sync(Up, p0_crec_out);
      if (p1_crec_out_valid) check_sync(Down1, p1_crec_out);
      if (p2_crec_out_valid) check_sync(Down2, p2_crec_out);
    end
  end

  // The router's sender hands over no flow-controlled packet from Recovery,
  // link down or reset until the partner's SYNC_DONE
  bit sender_free[3];

  function automatic void watch_sender(int port, bit link_up, bit link_recovery, bit crec_valid,
                                       bit [25:0] crec, bit tx_valid, bit tx_ready, bit tx_sop,
                                       bit [6:0] tx_hopid);
    if (tx_valid && tx_ready && tx_sop && tx_hopid != 0 && !sender_free[port]) begin
      $error("port %0d: packet on HopID %0d handed over before the credit resync finished", port,
             tx_hopid);
      sync_errors++;
    end
    if (!link_up || link_recovery) sender_free[port] = 0;
    else if (crec_valid && crec[25:23] == RecSyncDone) sender_free[port] = 1;
  endfunction

  always @(posedge clk) begin
    if (rst) for (int p = 0; p < 3; p++) sender_free[p] = 0;
    else begin
      watch_sender(0, p0_link_up, p0_link_recovery, p0_crec_in_valid, p0_crec_in, p0_tx_valid,
                   p0_tx_ready, p0_tx_sop, header_hopid(tx_header(0)));
      watch_sender(1, p1_link_up, p1_link_recovery, p1_crec_in_valid, p1_crec_in, p1_tx_valid,
                   p1_tx_ready, p1_tx_sop, header_hopid(tx_header(1)));
      watch_sender(2, p2_link_up, p2_link_recovery, p2_crec_in_valid, p2_crec_in, p2_tx_valid,
                   p2_tx_ready, p2_tx_sop, header_hopid(tx_header(2)));
    end
  end

  //--------------------------------------------------------------------------
  // Bring-up

  task automatic reset_router(int cycles = 8);
    rst <= 1;
    repeat (cycles) @(posedge clk);
    rst <= 0;
    model.reset();
  endtask

  task automatic wait_port_synced(int port, int limit = 2000);
    int waited;
    bit done;
    waited = 0;
    do begin
      @(posedge clk);
      waited++;
      case (port)
        0: done = lane0.tx_credit.synced && lane0.rx_synced;
        1: done = lane1.tx_credit.synced && lane1.rx_synced;
        default: done = lane2.tx_credit.synced && lane2.rx_synced;
      endcase
    end while (!done && waited < limit);
    check(done, $sformatf("port %0d: credit resync not done after %0d cycles", port, limit));
  endtask

  task automatic port_up(int port);
    case (port)
      0: lane0.bring_up();
      1: lane1.bring_up();
      default: lane2.bring_up();
    endcase
    model.link_up[2*port+1] = 1;
    wait_port_synced(port);
  endtask

  task automatic port_down(int port);
    case (port)
      0: lane0.take_down();
      1: lane1.take_down();
      default: lane2.take_down();
    endcase
    model.link_up[2*port+1] = 0;
  endtask

  // Wait for a number of new events, or give up after limit cycles
  task automatic wait_events(int count, int limit = 4000);
    int waited;
    waited = 0;
    while (events_new < count && waited < limit) begin
      @(posedge clk);
      waited++;
    end
  endtask

  // This router sits behind adapter 3 of the host router, at depth 1
  localparam bit [55:0] OwnRoute = 56'h03;

  task automatic enumerate(int notif_timeout = 4);
    dws_t values;
    cm_forget();
    cfg_read(SpaceRouter, 0, 0, 7, values);
    cfg_write1(SpaceRouter, 0, 4, 32'(notif_timeout));
    cfg_write1(SpaceRouter, 0, 2, OwnRoute[31:0]);
    cfg_write1(SpaceRouter, 0, 1, 32'h0010_0000);
    cfg_write1(SpaceRouter, 0, 3, {8'h80, OwnRoute[55:32]});
    cfg_write1(SpaceRouter, 0, 5, 32'h8000_0000);
    cfg_read(SpaceRouter, 0, 6, 1, values);
  endtask

  // Upstream port up and enumerated, downstream ports up with their plug events
  task automatic start_all(int notif_timeout = 4);
    int events_before;
    port_up(0);
    enumerate(notif_timeout);
    events_before = events_new;
    port_up(1);
    port_up(2);
    wait_events(events_before + 2);
    check(events_new == events_before + 2, $sformatf("%0d events after two downstream plugs, expected 2",
                                              events_new - events_before));
    repeat (20) @(posedge clk);
  endtask

  //--------------------------------------------------------------------------
  // End of test

  // Control packets are paced like a CM that waits for each answer, because
  // a burst would overrun the four reserve cells of HopID 0
  task automatic wait_delivered(int limit = 3000);
    int waited;
    waited = 0;
    while (outstanding() != 0 && waited < limit) begin
      @(posedge clk);
      waited++;
    end
  endtask

  task automatic drain(int limit = 40000);
    int waited;
    waited = 0;
    while ((outstanding() != 0 || !lanes_idle()) && waited < limit) begin
      @(posedge clk);
      waited++;
    end
    repeat (200) @(posedge clk);
    check(outstanding() == 0, $sformatf("%0d expected packets never arrived", outstanding()));
    if (outstanding() != 0) begin
      int shown;
      shown = 0;
      foreach (expected[key])
        for (int i = 0; i < expected[key].size() && shown < 8; i++)
          if (!expected[key][i].may_drop) begin
            $display("  missing at adapter %0d: %s", key / 128, expected[key][i].show());
            shown++;
          end
    end
  endtask

  // Error counters 0 to 6 of an adapter against the prediction
  task automatic check_counters(int adp, int first = 0, int last = 4);
    dws_t values;
    string names[8] = '{"HecCorrected", "HecDropped", "NoPath", "Framing", "Overflow", "Poisoned",
                        "LinkDiscard", "RxOverrun"};
    cfg_read(SpaceCounter, adp, 0, 8, values);
    if (values.size() != 8) return;
    for (int c = first; c <= last; c++)
      check(values[c] == predicted[adp][c], $sformatf(
            "adapter %0d counter %s is %0d, expected %0d", adp, names[c], values[c], predicted[adp][c]));
  endtask

  function automatic int counted_drops(dws_t values);
    return values[CntHecDropped] + values[CntNoPath] + values[CntOverflow] + values[CntPoisoned] +
        values[CntLinkDiscard] + values[CntRxOverrun];
  endfunction

  // Data packets in against data packets out plus the drops the router counted
  task automatic check_balance();
    dws_t values;
    int drops;
    int poisoned_out;
    drops = 0;
    foreach (model.kind[a]) begin
      if (model.kind[a] != KindLane0) continue;
      cfg_read(SpaceCounter, a, 0, 8, values);
      if (values.size() == 8) drops += counted_drops(values);
    end
    poisoned_out = lane0.poisoned_count + lane1.poisoned_count + lane2.poisoned_count;
    drops -= control_drops;
    check(data_in == data_out + drops, $sformatf(
          "packets in %0d, out %0d, counted drops %0d (%0d of them leaving poisoned)", data_in,
          data_out, drops, poisoned_out));
  endtask

  // Every event acknowledged once is retired: no copy comes after a full
  // retransmit period
  bit retire_check_on = 1;

  task automatic check_retired();
    int copies;
    int news;
    int period;
    if (!retire_check_on || !acks_enabled || !p0_link_up) return;
    period = 256 * int'(model.router_space[4][7:0]) + 300;
    repeat (300) @(posedge clk);
    copies = event_copies;
    news = events_new;
    repeat (period) @(posedge clk);
    check(event_copies == copies && events_new == news, $sformatf(
          "%0d copies and %0d new events after the test, with every event acknowledged",
          event_copies - copies, events_new - news));
  endtask

  task automatic end_checks();
    int waited;
    check_retired();
    repeat (300) @(posedge clk);
    waited = 0;
    while (outstanding() != 0 && waited < 20000) begin
      @(posedge clk);
      waited++;
    end
    checks++;
    failures += lane0.end_check() + lane1.end_check() + lane2.end_check();
    failures += usb.errors + cm_errors + sync_errors;
    failures += pcie0.errors + pcie1.errors;
  endtask

  // Every packet the model expected is accounted for: delivered, lost where
  // the test allowed it, or written off by a reset
  task automatic finish();
    int accounted;
    int own_checks;
    accounted = delivered + missing_allowed + waiting_allowed() + forgotten;
    own_checks = checks - base_checks;
    $display("%s: %0d packets expected by the model, %0d delivered, %0d allowed losses, %0d written off",
             test_name, expected_total, delivered, missing_allowed + waiting_allowed(), forgotten);
    if (accounted != expected_total || outstanding() != 0) begin
      $error("%s: %0d packets expected by the model, %0d accounted for, %0d never arrived", test_name,
             expected_total, accounted, outstanding());
      failures++;
    end
    if (own_checks == 0) begin
      $error("%s: the test made no check of its own", test_name);
      failures++;
    end
    if (failures == 0) $display("TEST PASSED %s: %0d checks", test_name, checks);
    else $display("TEST FAILED %s: %0d failures in %0d checks", test_name, failures, checks);
    $finish;
  endtask

  `include "hu_dev_tests.svh"

  // PCIe port pins by adapter: pe0 is adapter 8, pe1 adapter 9
  task automatic pcie_pins(int adp, bit [4:0] ltssm, bit link_up, bit ei_in);
    if (adp == 8) begin
      pcie0.ltssm <= ltssm;
      pcie0.link_up <= link_up;
      pcie0.ei_in <= ei_in;
    end else begin
      pcie1.ltssm <= ltssm;
      pcie1.link_up <= link_up;
      pcie1.ei_in <= ei_in;
    end
  endtask

  function automatic bit pcie_perst_n_out(int adp);
    return (adp == 8) ? pe0_perst_n_out : pe1_perst_n_out;
  endfunction

  function automatic bit pcie_ei_out(int adp);
    return (adp == 8) ? pe0_ei_out : pe1_ei_out;
  endfunction

  function automatic bit pcie_tunnel_up(int adp);
    return (adp == 8) ? pe0_tunnel_up : pe1_tunnel_up;
  endfunction

  task automatic pcie_send(int adp, bit kind, bytes_t data);
    if (adp == 8) pcie0.send(kind, data);
    else pcie1.send(kind, data);
  endtask

  function automatic bit pcie_pop(int adp, output bit kind, output int len, output bytes_t data,
                                  output bit nullify);
    if (adp == 8) begin
      if (pcie0.received.size() == 0) return 0;
      kind = pcie0.received[0].kind;
      len = pcie0.received[0].len;
      data = pcie0.received[0].data;
      nullify = pcie0.received[0].nullify;
      void'(pcie0.received.pop_front());
    end else begin
      if (pcie1.received.size() == 0) return 0;
      kind = pcie1.received[0].kind;
      len = pcie1.received[0].len;
      data = pcie1.received[0].data;
      nullify = pcie1.received[0].nullify;
      void'(pcie1.received.pop_front());
    end
    return 1;
  endfunction

  task automatic pcie_os_send(int adp, bit [127:0] set);
    if (adp == 8) pcie0.send_os(set);
    else pcie1.send_os(set);
  endtask

  function automatic bit pcie_os_pop(int adp, output bit [127:0] set);
    if (adp == 8) begin
      if (pcie0.os_received.size() == 0) return 0;
      set = pcie0.os_received.pop_front();
    end else begin
      if (pcie1.os_received.size() == 0) return 0;
      set = pcie1.os_received.pop_front();
    end
    return 1;
  endfunction

  `include "hu_tb_pcie_tests.svh"
  `include "hu_dev_state_tests.svh"
  `include "hu_dev_path_tests.svh"
  `include "hu_dev_sleep_tests.svh"
  `include "hu_dev_lane_tests.svh"
  `include "hu_dev_reset_tests.svh"
  `include "hu_dev_count_tests.svh"
  `include "hu_dev_rewrite_tests.svh"
  `include "hu_dev_mix_tests.svh"

  initial begin
    model = new(1);
    for (int a = 0; a < RefNumAdp; a++) for (int c = 0; c < 8; c++) predicted[a][c] = 0;
    if (!$value$plusargs("test=%s", test_name)) test_name = "enum";
    if (selfcheck() != 0) $fatal(1, "reference check values failed");
    checks += 2;
    base_checks = checks + 1;
    reset_router();
    run_test(test_name);
    end_checks();
    finish();
  end
