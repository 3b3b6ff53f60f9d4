// Adapter table and PCIe capability tests, shared by both top-level testbenches.
// The including module provides pcie_pins, pcie_perst_n_out, pcie_ei_out and
// pcie_tunnel_up for each of its PCIe adapters.

  // ADP_CS_2 of every adapter against the model's type table
  task automatic test_adp_types();
    dws_t values;
    int max_adapter;
    max_adapter = model.max_adapter();

    cfg_read(SpaceRouter, 0, 1, 1, values);
    check(values.size() == 1 && values[0][19:14] == 6'(max_adapter), $sformatf(
          "Max Adapter reads %0d, expected %0d", values.size() ? values[0][19:14] : -1,
          max_adapter));

    for (int adp = 0; adp <= max_adapter; adp++) begin
      cfg_read(SpaceAdapter, adp, 2, 1, values);
      check(values.size() == 1 && values[0] == {8'h01, model.type_of(adp)}, $sformatf(
            "adapter %0d ADP_CS_2 reads %08h, expected %08h", adp, values.size() ? values[0] : 0,
            {8'h01, model.type_of(adp)}));
    end

    // One past Max Adapter has no spaces
    cfg_read(SpaceAdapter, max_adapter + 1, 2, 1, values);
    cfg_read(SpaceCounter, max_adapter + 1, 0, 1, values);
  endtask

  // PCIe capability of one adapter: read-only fields follow the port's
  // pins, PE and (in a Downstream adapter) RST take writes
  task automatic pcie_cap_one(int adp);
    dws_t values;
    bit up;
    bit [4:0] ltssm;
    up = (model.kind[adp] == KindPcieUp);

    cfg_read(SpaceAdapter, adp, 8, 2, values);
    check(pcie_perst_n_out(adp) == !up, $sformatf(
          "adapter %0d perst_n_out is %0b after reset", adp, pcie_perst_n_out(adp)));
    check(pcie_ei_out(adp) && !pcie_tunnel_up(adp), $sformatf(
          "adapter %0d ei_out %0b tunnel_up %0b with PE clear", adp, pcie_ei_out(adp),
          pcie_tunnel_up(adp)));

    // Status fields from the pins
    for (int round = 0; round < 3; round++) begin
      ltssm = 5'($urandom);
      model.pcie_ltssm[adp] = ltssm;
      model.pcie_link_up[adp] = round[0] ^ 1'b1;
      model.pcie_ei_in[adp] = round[0];
      pcie_pins(adp, ltssm, round[0] ^ 1'b1, round[0]);
      repeat (10) @(posedge clk);
      cfg_read(SpaceAdapter, adp, 9, 1, values);
    end

    // PE and RST, with every other bit written as one
    cfg_write1(SpaceAdapter, adp, 9, 32'hFFFF_FFFF);
    cfg_read(SpaceAdapter, adp, 9, 1, values);
    check(values.size() == 1 && values[0][31], $sformatf("adapter %0d PE did not set", adp));
    repeat (20) @(posedge clk);

    // No path at entry 8, so the tunnel stays down and PERST# stays put
    check(pcie_perst_n_out(adp) == !up && pcie_ei_out(adp) && !pcie_tunnel_up(adp), $sformatf(
          "adapter %0d with PE set and no path: perst_n_out %0b ei_out %0b tunnel_up %0b", adp,
          pcie_perst_n_out(adp), pcie_ei_out(adp), pcie_tunnel_up(adp)));

    cfg_write1(SpaceAdapter, adp, 9, 32'h4000_0000);
    cfg_read(SpaceAdapter, adp, 9, 1, values);
    cfg_write1(SpaceAdapter, adp, 9, 32'h0000_0000);
    cfg_read(SpaceAdapter, adp, 8, 2, values);

    model.pcie_ltssm[adp] = 0;
    model.pcie_link_up[adp] = 0;
    model.pcie_ei_in[adp] = 1;
    pcie_pins(adp, 0, 0, 1);
  endtask

  task automatic test_pcie_cap();
    for (int adp = 0; adp <= model.max_adapter(); adp++) if (model.is_pcie(adp)) pcie_cap_one(adp);
  endtask

  // Tunneled PCIe traffic. The adapter's reference model predicts the
  // tunneled packets of what the port sends and the port packets and
  // ordered sets of what the tunnel brings. The includer routes lane packets
  // of a tunnel's HopID through pcie_lane_seen and the model's PCIe outputs
  // through predict_pcie_out.
  hu_pcie_ref_pkg::pcie_tx_model pcie_tx[RefNumAdp];
  hu_pcie_ref_pkg::pcie_rx_model pcie_rx[RefNumAdp];
  int pcie_tunnel_of[int];
  int pcie_control_seen[RefNumAdp][16];
  longint pcie_control_first[RefNumAdp][16];
  longint pcie_control_last[RefNumAdp][16];
  bit pcie_ei_last[RefNumAdp];
  int pcie_port_checked[RefNumAdp];
  int pcie_os_checked[RefNumAdp];

  // Repeat period of the 2h and PERST packets, and how far lane latency
  // may move one repeat against the one before
  localparam int PcieRepeat = 1024;
  localparam int PcieRepeatSlack = 128;

  initial
    foreach (pcie_port_checked[a]) begin
      pcie_port_checked[a] = 0;
      pcie_os_checked[a] = 0;
      pcie_ei_last[a] = 1;
      for (int pdf = 0; pdf < 16; pdf++) begin
        pcie_control_seen[a][pdf] = 0;
        pcie_control_first[a][pdf] = 0;
        pcie_control_last[a][pdf] = 0;
      end
    end

  // Electrical idle and PERST packets of a tunnel repeat on a timer, so
  // they are checked as they come instead of predicted. A repeat with an
  // unchanged level must follow the one before by 1,024 cycles, give or
  // take the slack. A Downstream adapter's PERST state here is always
  // inactive, and an Upstream adapter sends no PERST packet at all.
  function automatic bit pcie_lane_seen(int lane_adp, ref_pkt seen);
    int adp;
    int pdf;
    bit repeated;
    longint gap;
    if (!pcie_tunnel_of.exists(lane_adp * 128 + seen.hopid)) return 0;
    if (!(seen.pdf inside {4'h2, 4'h5, 4'h6})) return 0;
    adp = pcie_tunnel_of[lane_adp*128+seen.hopid];
    pdf = seen.pdf;
    check(seen.len == 4 && seen.data.size() >= 4, $sformatf(
          "adapter %0d: control packet %0h of %0d bytes", adp, pdf, seen.len));
    if (pdf == 2 && seen.data.size() >= 4) begin
      check(seen.data[3] == 8'(model.pcie_ei_in[adp]) && seen.data[0] == 0, $sformatf(
            "adapter %0d: electrical idle packet %02h%02h%02h%02h with ei_in %0b", adp,
            seen.data[0], seen.data[1], seen.data[2], seen.data[3], model.pcie_ei_in[adp]));
      repeated = pcie_control_seen[adp][2] != 0 && seen.data[3][0] == pcie_ei_last[adp];
      pcie_ei_last[adp] = seen.data[3][0];
    end else begin
      check(model.kind[adp] == KindPcieDown && pdf == 6, $sformatf(
            "adapter %0d: PERST packet %0h from a%s adapter", adp, pdf,
            (model.kind[adp] == KindPcieUp) ? "n Upstream" : " Downstream"));
      repeated = pcie_control_seen[adp][pdf] != 0;
    end

    if (repeated) begin
      gap = cycle - pcie_control_last[adp][pdf];
      check(gap >= PcieRepeat - PcieRepeatSlack && gap <= PcieRepeat + PcieRepeatSlack, $sformatf(
            "adapter %0d: packet %0h repeated after %0d cycles, expected %0d", adp, pdf, gap,
            PcieRepeat));
    end
    if (pcie_control_seen[adp][pdf] == 0) pcie_control_first[adp][pdf] = cycle;
    pcie_control_seen[adp][pdf]++;
    pcie_control_last[adp][pdf] = cycle;
    return 1;
  endfunction

  // Count of one repeating control packet since its first, which the
  // timer allows within the slack
  function automatic void pcie_repeat_count(int adp, int pdf, string what);
    longint span;
    int fewest;
    int most;
    span = cycle - pcie_control_first[adp][pdf];
    fewest = 1 + int'((span - PcieRepeatSlack) / (PcieRepeat + PcieRepeatSlack));
    most = 1 + int'(span / (PcieRepeat - PcieRepeatSlack));
    if (fewest < 1) fewest = 1;
    check(pcie_control_seen[adp][pdf] >= fewest && pcie_control_seen[adp][pdf] <= most, $sformatf(
          "adapter %0d: %0d %s packets in %0d cycles, expected %0d to %0d", adp,
          pcie_control_seen[adp][pdf], what, span, fewest, most));
  endfunction

  function automatic void predict_pcie_out(int adp, ref_pkt packet);
    hu_pcie_ref_pkg::tun_pkt_t tunneled;
    tunneled.pdf = packet.pdf;
    tunneled.poison = packet.poison;
    tunneled.data = {};
    for (int i = 0; i < packet.len; i++) tunneled.data.push_back(packet.data[i]);
    if (pcie_rx[adp] == null)
      fail($sformatf("adapter %0d: tunneled packet %0h with no tunnel open", adp, packet.pdf));
    else pcie_rx[adp].receive(tunneled);
  endfunction

  // Port packets and ordered sets against the model, in order. A PCIe port
  // without an open tunnel must receive nothing, in every test.
  always @(posedge clk) begin
    bit kind;
    int len;
    bytes_t data;
    bit nullify;
    bit [127:0] set;
    for (int adp = 0; adp < RefNumAdp && model != null; adp++) begin
      if (!model.is_pcie(adp)) continue;
      while (pcie_pop(adp, kind, len, data, nullify)) begin
        hu_pcie_ref_pkg::port_exp_t want;
        string what;
        pcie_port_checked[adp]++;
        if (pcie_rx[adp] == null || pcie_rx[adp].port_q.size() == 0) begin
          fail($sformatf("adapter %0d: port got a packet of %0d bytes the model did not predict",
                         adp, data.size()));
          continue;
        end
        want = pcie_rx[adp].port_q.pop_front();
        what = $sformatf("adapter %0d port packet %0d", adp, pcie_port_checked[adp]);
        check(kind == want.kind && len == want.len && nullify == want.nullify, $sformatf(
              "%s: kind %0b length %0d nullify %0b, expected %0b %0d %0b", what, kind, len,
              nullify, want.kind, want.len, want.nullify));
        check(data.size() >= want.min_bytes && data.size() <= want.max_bytes, $sformatf(
              "%s: %0d bytes, expected %0d to %0d", what, data.size(), want.min_bytes,
              want.max_bytes));
        for (int i = 0; i < data.size() && i < want.data.size(); i++)
          if (data[i] != want.data[i]) begin
            fail($sformatf("%s: byte %0d is %02h, expected %02h", what, i, data[i], want.data[i]));
            break;
          end
      end
      while (pcie_os_pop(adp, set)) begin
        bit [127:0] want_set;
        pcie_os_checked[adp]++;
        if (pcie_rx[adp] == null || pcie_rx[adp].os_q.size() == 0) begin
          fail($sformatf("adapter %0d: port got ordered set %032h the model did not predict", adp,
                         set));
          continue;
        end
        want_set = pcie_rx[adp].os_q.pop_front();
        check(set == want_set, $sformatf("adapter %0d ordered set %0d is %032h, expected %032h", adp,
                                         pcie_os_checked[adp], set, want_set));
      end
    end
  end

  function automatic hu_pcie_ref_pkg::port_pkt_t pcie_packet(bit kind, int len);
    hu_pcie_ref_pkg::port_pkt_t packet;
    packet.kind = kind;
    packet.len = len;
    packet.nullify = 0;
    packet.data = {};
    for (int i = 0; i < len; i++) packet.data.push_back(8'($urandom));
    return packet;
  endfunction

  // A packet from the port, with its tunneled packets expected at the lane
  task automatic pcie_from_port(int adp, int lane_adp, int hop_out,
                                hu_pcie_ref_pkg::port_pkt_t packet);
    hu_pcie_ref_pkg::tun_pkt_t tunneled[$];
    pcie_tx[adp].packet(packet, tunneled);
    foreach (tunneled[i]) begin
      ref_pkt out;
      out = new(tunneled[i].pdf, 7'(hop_out), tunneled[i].data.size());
      out.data = tunneled[i].data;
      expect_at(lane_adp, out);
    end
    pcie_send(adp, packet.kind, packet.data);
  endtask

  // Tunneled packets from the far end, sent into a lane port
  task automatic pcie_into_tunnel(int port, int hop_in, hu_pcie_ref_pkg::tun_pkt_t tunneled[$]);
    foreach (tunneled[i]) begin
      ref_pkt packet;
      packet = new(tunneled[i].pdf, 7'(hop_in), tunneled[i].data.size());
      packet.data = tunneled[i].data;
      lane_send(port, packet);
    end
  endtask

  // Paths both ways and PE on a trained port. An Upstream adapter then
  // needs PERST Inactive from the far end.
  task automatic pcie_tunnel_open(int adp, int port, int hop_out, int hop_in);
    int lane_adp;
    bit up;
    hu_pcie_ref_pkg::pcie_tx_model far;
    hu_pcie_ref_pkg::tun_pkt_t tunneled[$];
    lane_adp = 2 * port + 1;
    up = (model.kind[adp] == KindPcieUp);
    pcie_tx[adp] = new();
    pcie_rx[adp] = new(up);
    far = new();
    pcie_tunnel_of[lane_adp*128+hop_out] = adp;

    // Port trained, its transmitter out of electrical idle
    model.pcie_ltssm[adp] = 5'h10;
    model.pcie_link_up[adp] = 1;
    model.pcie_ei_in[adp] = 0;
    pcie_pins(adp, 5'h10, 1, 0);
    pcie_rx[adp].set_link_up(1);

    path_setup(adp, 8, lane_adp, hop_out, 8);
    path_setup(lane_adp, hop_in, adp, 8, 8);
    repeat (20) @(posedge clk);
    cfg_write1(SpaceAdapter, adp, 9, 32'h8000_0000);
    pcie_rx[adp].set_pe(1);
    repeat (50) @(posedge clk);

    if (up) begin
      tunneled.push_back(far.perst(0));
      pcie_into_tunnel(port, hop_in, tunneled);
      repeat (200) @(posedge clk);
      check(pcie_perst_n_out(adp), $sformatf("adapter %0d: PERST# still asserted after 6h", adp));
    end
  endtask

  // Waits for the model's port packets and ordered sets, then checks the
  // repeating control packets of the tunnel so far
  task automatic pcie_tunnel_drain(int adp);
    int waited;
    waited = 0;
    while ((outstanding() != 0 || pcie_rx[adp].port_q.size() != 0 ||
            pcie_rx[adp].os_q.size() != 0) && waited < 20000) begin
      @(posedge clk);
      waited++;
    end
    check(pcie_rx[adp].port_q.size() == 0 && pcie_rx[adp].os_q.size() == 0, $sformatf(
          "adapter %0d: %0d port packets and %0d ordered sets never arrived", adp,
          pcie_rx[adp].port_q.size(), pcie_rx[adp].os_q.size()));

    // Wait out one repeat so that a stopped timer shows
    repeat (PcieRepeat + PcieRepeatSlack) @(posedge clk);
    check(pcie_control_seen[adp][2] >= 1 && cycle - pcie_control_last[adp][2] <=
          PcieRepeat + PcieRepeatSlack, $sformatf(
          "adapter %0d: %0d electrical idle packets, the last %0d cycles ago", adp,
          pcie_control_seen[adp][2], cycle - pcie_control_last[adp][2]));
    pcie_repeat_count(adp, 2, "electrical idle");
    if (model.kind[adp] == KindPcieDown) begin
      check(pcie_control_seen[adp][6] >= 1 && cycle - pcie_control_last[adp][6] <=
            PcieRepeat + PcieRepeatSlack, $sformatf(
            "adapter %0d: %0d PERST Inactive packets, the last %0d cycles ago", adp,
            pcie_control_seen[adp][6], cycle - pcie_control_last[adp][6]));
      pcie_repeat_count(adp, 6, "PERST Inactive");
    end
    $display("adapter %0d: %0d electrical idle and %0d PERST Inactive packets", adp,
             pcie_control_seen[adp][2], pcie_control_seen[adp][6]);
  endtask

  // One TLP and one DLLP each way through PCIe adapter adp and USB4 port
  // port
  task automatic pcie_traffic_one(int adp, int port, int hop_out, int hop_in);
    int lane_adp;
    hu_pcie_ref_pkg::pcie_tx_model far;
    hu_pcie_ref_pkg::tun_pkt_t tunneled[$];
    lane_adp = 2 * port + 1;
    far = new();
    pcie_tunnel_open(adp, port, hop_out, hop_in);

    // Port to tunnel
    pcie_from_port(adp, lane_adp, hop_out, pcie_packet(hu_pcie_ref_pkg::KindTlp, 300));
    pcie_from_port(adp, lane_adp, hop_out, pcie_packet(hu_pcie_ref_pkg::KindDllp, 8));

    // Tunnel to port, with the far transmitter leaving electrical idle
    tunneled.push_back(far.ei(0));
    far.packet(pcie_packet(hu_pcie_ref_pkg::KindTlp, 280), tunneled);
    far.packet(pcie_packet(hu_pcie_ref_pkg::KindDllp, 8), tunneled);
    pcie_into_tunnel(port, hop_in, tunneled);

    pcie_tunnel_drain(adp);
    check(pcie_port_checked[adp] == 2, $sformatf(
          "adapter %0d: the port got %0d packets, 2 were sent", adp, pcie_port_checked[adp]));
    check(pcie_tunnel_up(adp) && !pcie_ei_out(adp) && !pcie_rx[adp].ei, $sformatf(
          "adapter %0d: tunnel_up %0b ei_out %0b", adp, pcie_tunnel_up(adp), pcie_ei_out(adp)));
  endtask

  // Ordered sets each way through PCIe adapter adp and USB4 port port,
  // checked in order at the lane and at the port
  task automatic pcie_os_one(int adp, int port, int hop_out, int hop_in, int count);
    int lane_adp;
    hu_pcie_ref_pkg::tun_pkt_t tunneled[$];
    lane_adp = 2 * port + 1;
    pcie_tunnel_open(adp, port, hop_out, hop_in);

    // Port to tunnel, one 1h each
    for (int i = 0; i < count; i++) begin
      bit [127:0] set;
      hu_pcie_ref_pkg::tun_pkt_t want;
      ref_pkt out;
      set = {$urandom, $urandom, $urandom, $urandom};
      want = hu_pcie_ref_pkg::ord_set(set);
      out = new(want.pdf, 7'(hop_out), want.data.size());
      out.data = want.data;
      expect_at(lane_adp, out);
      pcie_os_send(adp, set);
    end

    // Tunnel to port
    for (int i = 0; i < count; i++)
      tunneled.push_back(hu_pcie_ref_pkg::ord_set({$urandom, $urandom, $urandom, $urandom}));
    pcie_into_tunnel(port, hop_in, tunneled);

    pcie_tunnel_drain(adp);
    check(pcie_os_checked[adp] == count, $sformatf(
          "adapter %0d: the port got %0d ordered sets, %0d were sent", adp, pcie_os_checked[adp],
          count));
    check(pcie_port_checked[adp] == 0, $sformatf(
          "adapter %0d: the port got %0d packets, none were sent", adp, pcie_port_checked[adp]));
  endtask
