// Events of both routers at the CM, predicted by the router models

  typedef struct packed {
    bit [3:0] pdf;
    bit [31:0] dw3;
  } event_due_t;

  // Predicted events of each router in order, its newest event, and the
  // write cycles of that event and of its copies
  event_due_t host_due[$];
  event_due_t device_due[$];
  event_due_t host_newest;
  event_due_t device_newest;
  longint host_sends[$];
  longint device_sends[$];
  int host_copies = 0;
  int device_copies = 0;
  int events_matched = 0;
  int event_next = 0;

  function automatic void due(bit device, bit [3:0] pdf, bit [31:0] dw3);
    event_due_t item;
    item.pdf = pdf;
    item.dw3 = dw3;
    if (device) device_due.push_back(item);
    else host_due.push_back(item);
  endfunction

  // Every event the CM has taken so far, against the predictions. The CM
  // itself sorts copies from new events by the route and number.
  function automatic void match_events();
    while (event_next < cm.event_log.size()) begin
      route_t route;
      event_due_t got;
      event_due_t want;
      longint written;
      bit copy;
      bit device;
      string who;
      route = cm.event_log[event_next].route;
      got.pdf = cm.event_log[event_next].pdf;
      got.dw3 = cm.event_log[event_next].dw3;
      written = cm.event_log[event_next].written;
      copy = cm.event_log[event_next].copy;
      event_next++;
      if (route != 56'h0 && route != DeviceRoute) begin
        fail($sformatf("event %0h DW3 %08h from route %014h, which names no router", got.pdf,
                       got.dw3, route));
        continue;
      end
      device = (route == DeviceRoute);
      who = device ? "device" : "host";
      if (copy) begin
        want = device ? device_newest : host_newest;
        check(got == want, $sformatf(
              "%s router: copy of event %0h DW3 %08h, its newest event was %0h DW3 %08h", who,
              got.pdf, got.dw3, want.pdf, want.dw3));
        if (device) begin
          device_copies++;
          device_sends.push_back(written);
        end else begin
          host_copies++;
          host_sends.push_back(written);
        end
        continue;
      end
      if (device ? device_due.size() == 0 : host_due.size() == 0)
        fail($sformatf("%s router: event %0h DW3 %08h was not predicted", who, got.pdf, got.dw3));
      else begin
        want = device ? device_due.pop_front() : host_due.pop_front();
        check(got == want, $sformatf("%s router: event %0h DW3 %08h, expected %0h DW3 %08h", who,
                                     got.pdf, got.dw3, want.pdf, want.dw3));
        events_matched++;
      end
      if (device) begin
        device_newest = got;
        device_sends.delete();
        device_sends.push_back(written);
      end else begin
        host_newest = got;
        host_sends.delete();
        host_sends.push_back(written);
      end
    end
  endfunction

  task automatic wait_due(int limit = 3000);
    int waited;
    waited = 0;
    match_events();
    while ((host_due.size() != 0 || device_due.size() != 0) && waited < limit) begin
      @(posedge clk);
      waited++;
      match_events();
    end
    check(host_due.size() == 0 && device_due.size() == 0, $sformatf(
          "%0d host and %0d device events predicted and not seen within %0d cycles",
          host_due.size(), device_due.size(), limit));
    host_due.delete();
    device_due.delete();
  endtask

  task automatic wait_cycles(int count);
    repeat (count) begin
      @(posedge clk);
      match_events();
    end
  endtask

  // Plug or unplug host port 1 (adapter 3) or device port 1 or 2 (adapters
  // 3 and 5). The pin changes at the next clock edge.
  task automatic set_port(bit device, int adp, bit up);
    ref_router model;
    model = device ? device_model : host_model;
    if (!device) h_p1_plugged <= up;
    else if (adp == 3) d_p1_plugged <= up;
    else d_p2_plugged <= up;
    if (up) model.link_up[adp] = 1;
    else model.unplug(adp);
    due(device, PdfHotPlug, model.hot_plug(adp, !up));
  endtask

  // A read past the end of router space, refused with EvErrAddr
  task automatic read_past_end(bit device);
    dws_t none;
    dws_t body;
    dws_t want;
    dws_t got;
    bit [3:0] got_pdf;
    bit ok;
    bit same;
    int action;
    int out_adp;
    route_t route;
    route = device ? DeviceRoute : 56'h0;
    body = make_ctl(route, req_dw3(SpaceRouter, 0, 15, 2, cm.seq), none);
    want = host_model.control_down(PdfRead, body, action, out_adp);
    if (device) begin
      check(action == 2 && out_adp == HostPort, "the host model does not forward a read to the device");
      want = device_model.control_down(PdfRead, body, action, out_adp);
    end
    check(action == 1 && want.size() == 4, "the model does not refuse a read past router space");
    if (want.size() != 4) return;
    due(device, PdfNotif, want[2]);
    cm.request(PdfRead, route, SpaceRouter, 0, 15, 2, none, got, got_pdf, ok);
    same = ok && got_pdf == PdfNotif && got.size() == 4;
    if (same) for (int i = 0; i < 4; i++) same &= (got[i] == want[i]);
    check(same, $sformatf("%s router, read past router space: PDF %0h DW3 %08h, expected a Notification with DW3 %08h",
                          device ? "device" : "host", got_pdf, got.size() > 2 ? got[2] : 0,
                          want[2]));
  endtask

  // Each resend of an unacknowledged event follows the last one by the
  // Notification Timeout, give or take the delay through the routers
  function automatic void check_resends(bit device, int period, int at_least);
    longint sends[$];
    string who;
    string cycles;
    if (device) sends = device_sends;
    else sends = host_sends;
    who = device ? "device" : "host";
    check(sends.size() > at_least, $sformatf("%s router: event sent %0d times while unacknowledged, expected %0d or more",
                                             who, sends.size(), at_least + 1));
    cycles = "";
    foreach (sends[i]) cycles = {cycles, $sformatf(" %0d", sends[i])};
    $display("%s router: event written at cycles%s", who, cycles);
    for (int i = 1; i < sends.size(); i++) begin
      longint apart;
      apart = sends[i] - sends[i-1];
      check(apart >= period - 16 && apart <= period + 16, $sformatf(
            "%s router: sends %0d and %0d of an event written %0d cycles apart, expected %0d", who,
            i - 1, i, apart, period));
    end
  endfunction

  // After an event's acknowledgements are released at most one more copy
  // may come, from a timer that expired as the first arrived
  task automatic expect_resends_stop(bit device, int period);
    int copies_then;
    wait_cycles(300);
    copies_then = device ? device_copies : host_copies;
    wait_cycles(2 * period + 100);
    check((device ? device_copies : host_copies) <= copies_then + 1, $sformatf(
          "%s router: %0d copies after the acknowledgement", device ? "device" : "host",
          (device ? device_copies : host_copies) - copies_then));
  endtask

  function automatic void event_summary();
    $display("events: %0d matched, copies %0d from the host and %0d from the device, %0d request retries",
             events_matched, host_copies, device_copies, cm.retry_count);
  endfunction

  // Hot Plug Events and error Notifications of both routers, one of each
  // router in the same cycle, so that they meet the CM with the same numbers
  task automatic test_events();
    int retries_before;

    // The host's plug of port 0 at start took its number 0, and the
    // device's first event takes 0 as well
    due(0, PdfHotPlug, host_model.hot_plug(HostPort, 0));
    wait_due();
    set_port(1, 3, 1);
    wait_due();

    // Numbers 1, 2 and 3 of both
    @(posedge clk);
    set_port(0, 3, 1);
    set_port(1, 5, 1);
    wait_due();
    @(posedge clk);
    set_port(0, 3, 0);
    set_port(1, 3, 0);
    wait_due();
    @(posedge clk);
    set_port(0, 3, 1);
    set_port(1, 5, 0);
    wait_due();

    // Error Notifications take the numbers after the wrap, 0 for each router
    retries_before = cm.retry_count;
    read_past_end(0);
    read_past_end(1);
    wait_due();
    check(cm.retry_count == retries_before, $sformatf(
          "%0d requests sent again, the error Notifications answered them the first time",
          cm.retry_count - retries_before));

    @(posedge clk);
    set_port(0, 3, 0);
    set_port(1, 3, 1);
    wait_due();

    // Every acknowledgement reaches its router well inside the device's
    // 1,024 cycles, and the host sends its events once
    wait_cycles(1500);
    check(host_copies == 0 && device_copies == 0, $sformatf(
          "%0d host and %0d device copies while every event was acknowledged", host_copies,
          device_copies));
    check(events_matched == 12, $sformatf("%0d events matched, 12 expected", events_matched));
    event_summary();
  endtask

  // Acknowledgements held back by the CM, so both routers send their
  // events again with the same numbers in between each other's copies
  task automatic test_event_retry();
    localparam int HostPeriod = 512;
    localparam int DevicePeriod = 1024;

    // The host resends after 2 x 256 cycles, the device after 4 x 256
    cfg_write1(0, SpaceRouter, 0, 4, 32'd2);
    due(0, PdfHotPlug, host_model.hot_plug(HostPort, 0));
    set_port(1, 3, 1);
    wait_due();
    wait_cycles(600);

    // Hot Plug Events numbered 1 by both routers, neither acknowledged
    cm.ack_held[56'h0] = 1;
    cm.ack_held[DeviceRoute] = 1;
    @(posedge clk);
    set_port(0, 3, 1);
    set_port(1, 5, 1);
    wait_due();
    wait_cycles(3300);
    check_resends(0, HostPeriod, 5);
    check_resends(1, DevicePeriod, 2);

    // The host's is acknowledged, the device's copies go on
    cm.ack_held[56'h0] = 0;
    expect_resends_stop(0, HostPeriod);
    check_resends(1, DevicePeriod, 4);
    cm.ack_held[DeviceRoute] = 0;
    expect_resends_stop(1, DevicePeriod);

    // An error Notification from the device, numbered 2 and retried while
    // the host's own 2 is answered and acknowledged
    cm.ack_held[DeviceRoute] = 1;
    read_past_end(1);
    wait_due();
    read_past_end(0);
    wait_due();
    wait_cycles(2600);
    check_resends(1, DevicePeriod, 2);
    cm.ack_held[DeviceRoute] = 0;
    expect_resends_stop(1, DevicePeriod);

    // Both routers go on with 3
    @(posedge clk);
    set_port(0, 3, 0);
    set_port(1, 3, 0);
    wait_due();
    wait_cycles(1500);
    check(events_matched == 8, $sformatf("%0d events matched, 8 expected", events_matched));
    event_summary();
  endtask

  // Upstream loss numbers the device's events from 0 again while the host
  // goes on, so the CM must forget the device's number when it enumerates
  // it. The device's events before the loss are error Notifications, so
  // that no downstream port is up through the loss.
  task automatic test_event_reenum();
    due(0, PdfHotPlug, host_model.hot_plug(HostPort, 0));
    wait_due();
    read_past_end(1);
    read_past_end(1);
    set_port(0, 3, 1);
    wait_due();
    wait_cycles(600);

    // Cable out and in again: the host reports both, the device starts over
    cable.unplug();
    host_model.unplug(HostPort);
    device_model.reset();
    device_model.link_up[DevicePort] = 0;
    due(0, PdfHotPlug, host_model.hot_plug(HostPort, 1));
    wait_due();
    wait_cycles(300);
    cable_plug();
    due(0, PdfHotPlug, host_model.hot_plug(HostPort, 0));
    wait_due();
    enumerate_device();

    // The device's first events after the loss are 0 and 1, met by the
    // host's 0 after its wrap
    @(posedge clk);
    set_port(0, 3, 0);
    set_port(1, 3, 1);
    wait_due();
    set_port(1, 5, 1);
    wait_due();
    wait_cycles(1500);
    check(host_copies == 0 && device_copies == 0, $sformatf(
          "%0d host and %0d device copies while every event was acknowledged", host_copies,
          device_copies));
    check(events_matched == 9, $sformatf("%0d events matched, 9 expected", events_matched));
    event_summary();
  endtask
