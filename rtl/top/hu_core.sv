// Router core shared by both builds. It holds the path tables, packet
// buffers, crossbar, lane units, link units and the control unit; the
// protocol adapters (USB3, PCIe, host interface) sit in the tops and attach
// through the proto_* ports. Crossbar-facing interfaces are indexed by
// crossbar port, configuration-facing ones by adapter number.
module hu_core
  import hu_pkg::*;
  import hu_own_pkg::*;
  import hu_build_pkg::*;
#(
    parameter build_e Build = BuildHost,
    localparam int unsigned NumP = num_ports(Build),
    localparam int unsigned NumX = num_proto(Build),
    localparam int unsigned NumPe = num_pcie(Build)
) (
    input logic clk,
    input logic rst,

    hu_lane_rx_if.dst lane_rx[NumP],
    hu_lane_tx_if.src lane_tx[NumP],
    hu_crec_if.dst    crec_in[NumP],
    hu_crec_if.src    crec_out[NumP],
    input  logic [NumP-1:0] link_up,
    input  logic [NumP-1:0] link_recovery,
    output logic [NumP-1:0] lr_req,
    output logic [NumP-1:0] lane_disable,

           hu_enq_if.dst                    proto_enq        [ NumX],
           hu_egr_if.xbar                   proto_egr        [ NumX],
           hu_lookup_if.table_              proto_lookup     [ NumX],
           hu_cnt_if.dst                    proto_cnt        [ NumX],
    output adp_ctl_t                        proto_ctl        [ NumX],
    input  logic               [  NumX-1:0] proto_remote_term,
    input  logic               [  NumX-1:0] proto_empty,
    output pcie_ctl_t                       pcie_ctl         [NumPe],
    input  pcie_sts_t                       pcie_sts         [NumPe],
    output logic               [NumAdp-1:0] adp_up,
    output logic                            clear,

    input logic wake,
    input logic usb3_activity,
    output logic sleep_ready,
    output logic sleep_idle,
    output logic stores_clear,
    output logic [NumP-1:0] credits_clear
);

  localparam int unsigned NumXp = num_xbar_ports(Build);
  localparam int unsigned CtlXp = xbar_port(Build, 0);

  // Crossbar-side interfaces, by crossbar port
  hu_enq_if enq[NumXp] ();
  hu_enqev_if enqev[NumXp] ();
  hu_deq_if deq[NumXp] ();
  hu_pkt_if rd[NumXp] ();
  hu_egr_if egr[NumXp] ();
  hu_pathev_if pathev[NumXp] ();
  hu_lookup_if lookup[NumXp] ();
  hu_cret_if cret[NumXp] ();

  // Configuration-side interfaces, by adapter
  hu_ptcfg_if ptcfg[NumAdp] ();
  hu_cnt_if cnt[3*NumAdp] ();
  hu_cfg_if cfg_req ();
  hu_notify_if notify[NumPorts] ();
  hu_link_if link_st[NumP] ();

  rtr_ctl_t rtr;
  adp_ctl_t adp_ctl[NumAdp];
  pcie_ctl_t adp_pcie_ctl[NumAdp];
  pcie_sts_t adp_pcie_sts[NumAdp];
  lane_state_e lane_state[NumAdp];
  logic [NumAdp-1:0] adp_link_up;
  logic [NumAdp-1:0] remote_term;
  logic [NumP-1:0] remove_paths;
  logic [NumP-1:0] port_upstream_loss;
  logic [NumP-1:0] rx_lr_req;
  logic upstream_loss;
  logic upstream_loss_q;

  // Unit status, every bit driven from a register in its unit
  logic [NumXp-1:0] buf_empty;
  logic [NumXp-1:0] table_none_valid;
  logic [NumP-1:0] tx_empty;
  logic [NumP-1:0] tx_credits_clear;
  logic [NumP-1:0] hotplug_queued;
  logic [NumP-1:0] port_change;
  logic ctl_idle;
  logic stores_empty;
  logic stores_idle_q;
  logic hotplug;
  logic router_unplugged;

  // Only lane egresses can discard, so the other bits stay low
  /* verilator lint_off UNUSEDSIGNAL */
  logic [NumXp-1:0] discard_pulse;
  /* verilator lint_on UNUSEDSIGNAL */

  // Upstream loss. Only port 0 of the device build can be upstream. Synthesis
  // keeps the link units whole, so their constant outputs would otherwise
  // leave a gate in front of the clear's fan-out.
  localparam logic [NumP-1:0] UpstreamPorts = (Build == BuildDevice) ? NumP'(1) : '0;

  assign upstream_loss = |(port_upstream_loss & UpstreamPorts);

  // The clear goes out in the cycle the link unit sees the loss, so nothing
  // that arrives after it is taken. It comes straight from the link unit's
  // loss register, like a reset, and layout buffers its fan-out.
  assign clear = upstream_loss;

  always_ff @(posedge clk) begin
    if (rst) upstream_loss_q <= 1'b0;
    else upstream_loss_q <= upstream_loss;
  end

  // Links and lane adapters
  for (genvar p = 0; p < NumP; p++) begin : g_port
    localparam int unsigned Adp = port_adapter(p);
    localparam int unsigned Xp = xbar_port(Build, Adp);

    hu_link #(
        .Build(Build),
        .Port (p)
    ) u_link (
        .clk          (clk),
        .rst          (rst),
        .clear        (clear),
        .unplugged    (router_unplugged),
        .link_up      (link_up[p]),
        .link_recovery(link_recovery[p]),
        .lane0_ctl    (adp_ctl[Adp]),
        .lane_disable (lane_disable[p]),
        .st           (link_st[p]),
        .notify       (notify[p]),
        .remove_paths (remove_paths[p]),
        .upstream_loss(port_upstream_loss[p])
    );

    hu_path_tab #(
        .Build(Build),
        .Adp  (Adp)
    ) u_path_tab (
        .clk       (clk),
        .rst       (rst),
        .clear     (clear),
        .lookup    (lookup[Xp]),
        .cfg       (ptcfg[Adp]),
        .ev        (pathev[Xp]),
        .remove_all(remove_paths[p]),
        .none_valid(table_none_valid[Xp])
    );

    hu_lane_rx #(
        .Build(Build),
        .Adp  (Adp)
    ) u_lane_rx (
        .clk              (clk),
        .rst              (rst),
        .clear            (clear),
        .lane             (lane_rx[p]),
        .link             (link_st[p]),
        .link_up_pin      (link_up[p]),
        .link_recovery_pin(link_recovery[p]),
        .lookup           (lookup[Xp]),
        .pathev           (pathev[Xp]),
        .enq              (enq[Xp]),
        .cret             (cret[Xp]),
        .crec             (crec_out[p]),
        .lr_req           (rx_lr_req[p]),
        .cnt              (cnt[3*Adp])
    );

    hu_buf #(
        .Build(Build),
        .Adp  (Adp)
    ) u_buf (
        .clk   (clk),
        .rst   (rst),
        .clear (clear),
        .enq   (enq[Xp]),
        .enqev (enqev[Xp]),
        .deq   (deq[Xp]),
        .rd    (rd[Xp]),
        .pathev(pathev[Xp]),
        .cret  (cret[Xp]),
        .cnt   (cnt[3*Adp+1]),
        .empty (buf_empty[Xp])
    );

    hu_cnt_if cnt_tx ();

    hu_lane_tx #(
        .Build(Build),
        .Adp  (Adp)
    ) u_lane_tx (
        .clk              (clk),
        .rst              (rst),
        .clear            (clear),
        .egr              (egr[Xp]),
        .lane             (lane_tx[p]),
        .crec             (crec_in[p]),
        .link             (link_st[p]),
        .link_up_pin      (link_up[p]),
        .link_recovery_pin(link_recovery[p]),
        .cnt              (cnt_tx),
        .empty            (tx_empty[p]),
        .credits_clear    (tx_credits_clear[p])
    );

    // Packets the crossbar throws away for a down link count with the egress's
    hu_cnt_merge u_cnt_merge (
        .clk      (clk),
        .rst      (rst),
        .clear    (clear),
        .first    (cnt_tx),
        .extra_inc(NumErrCnt'(discard_pulse[Xp]) << ErrLinkDiscard),
        .merged   (cnt[3*Adp+2])
    );

    assign hotplug_queued[p] = notify[p].valid;
    if (Build == BuildDevice && p == 0) begin : g_upstream
      assign port_change[p] = 1'b0;
    end else begin : g_downstream
      assign port_change[p] = link_st[p].came_up || link_st[p].went_down;
    end

    // After upstream loss, ports that stay up resynchronize their credits
    assign lr_req[p] = rx_lr_req[p] || (upstream_loss_q && link_st[p].up);

    assign lane_state[Adp] = adp_ctl[Adp].lane_disable ? LsDisabled :
        !link_st[p].up ? LsDown : link_st[p].recovery ? LsRecovery : LsUp;
    assign lane_state[Adp+1] = lane_state[Adp];
    assign adp_up[Adp] = link_st[p].up;
    assign adp_up[Adp+1] = 1'b0;
    assign adp_link_up[Adp] = link_st[p].up;
    assign adp_link_up[Adp+1] = link_st[p].up;
    assign remote_term[Adp] = 1'b0;
    assign remote_term[Adp+1] = 1'b0;
  end

  for (genvar p = NumP; p < NumPorts; p++) begin : g_no_port
    assign notify[p].valid = 1'b0;
    assign notify[p].hotplug = 1'b0;
    assign notify[p].unplug = 1'b0;
    assign notify[p].adapter = '0;
    assign notify[p].code = EvErrConn;
  end

  // Protocol adapters' buffers and path tables
  for (genvar k = 0; k < NumX; k++) begin : g_proto
    localparam int unsigned Adp = proto_adapter(Build, k);
    localparam int unsigned Xp = xbar_port(Build, Adp);

    hu_path_tab #(
        .Build(Build),
        .Adp  (Adp)
    ) u_path_tab (
        .clk       (clk),
        .rst       (rst),
        .clear     (clear),
        .lookup    (lookup[Xp]),
        .cfg       (ptcfg[Adp]),
        .ev        (pathev[Xp]),
        .remove_all(1'b0),
        .none_valid(table_none_valid[Xp])
    );

    hu_buf #(
        .Build(Build),
        .Adp  (Adp)
    ) u_buf (
        .clk   (clk),
        .rst   (rst),
        .clear (clear),
        .enq   (enq[Xp]),
        .enqev (enqev[Xp]),
        .deq   (deq[Xp]),
        .rd    (rd[Xp]),
        .pathev(pathev[Xp]),
        .cret  (cret[Xp]),
        .cnt   (cnt[3*Adp+1]),
        .empty (buf_empty[Xp])
    );

    // Lookup port out to the adapter
    assign lookup[Xp].req = proto_lookup[k].req;
    assign lookup[Xp].hopid = proto_lookup[k].hopid;
    assign proto_lookup[k].valid = lookup[Xp].valid;
    assign proto_lookup[k].entry = lookup[Xp].entry;

    // Enqueue from the adapter
    assign enq[Xp].valid = proto_enq[k].valid;
    assign proto_enq[k].ready = enq[Xp].ready;
    assign enq[Xp].sop = proto_enq[k].sop;
    assign enq[Xp].eop = proto_enq[k].eop;
    assign enq[Xp].data = proto_enq[k].data;
    assign enq[Xp].desc = proto_enq[k].desc;
    assign enq[Xp].poison = proto_enq[k].poison;

    // Egress to the adapter
    assign proto_egr[k].valid = egr[Xp].valid;
    assign proto_egr[k].sop = egr[Xp].sop;
    assign proto_egr[k].eop = egr[Xp].eop;
    assign proto_egr[k].data = egr[Xp].data;
    assign proto_egr[k].desc = egr[Xp].desc;
    assign proto_egr[k].poison = egr[Xp].poison;
    assign proto_egr[k].debit_valid = egr[Xp].debit_valid;
    assign proto_egr[k].debit_hopid = egr[Xp].debit_hopid;
    assign proto_egr[k].refund_valid = egr[Xp].refund_valid;
    assign proto_egr[k].refund_hopid = egr[Xp].refund_hopid;
    assign egr[Xp].room_ret = proto_egr[k].room_ret;
    assign egr[Xp].ded_ok = proto_egr[k].ded_ok;
    assign egr[Xp].ded_last = proto_egr[k].ded_last;
    assign egr[Xp].shared_ok = proto_egr[k].shared_ok;
    assign egr[Xp].hold = proto_egr[k].hold;
    assign egr[Xp].discard = proto_egr[k].discard;

    // Counters from the adapter
    assign cnt[3*Adp].err_inc = proto_cnt[k].err_inc;
    assign cnt[3*Adp].set_valid = proto_cnt[k].set_valid;
    assign cnt[3*Adp].set_id = proto_cnt[k].set_id;
    assign cnt[3*Adp].set_kind = proto_cnt[k].set_kind;
    assign cnt[3*Adp+2].err_inc = '0;
    assign cnt[3*Adp+2].set_valid = 1'b0;
    assign cnt[3*Adp+2].set_id = '0;
    assign cnt[3*Adp+2].set_kind = SetPackets;

    // Protocol buffers return no lane credits
    assign cret[Xp].occ_req = 1'b0;
    assign cret[Xp].occ_hopid = '0;
    assign cret[Xp].rec_valid = 1'b0;
    assign cret[Xp].rec = '0;

    assign proto_ctl[k] = adp_ctl[Adp];
    assign lane_state[Adp] = LsDisabled;
    assign adp_up[Adp] = 1'b0;
    assign adp_link_up[Adp] = 1'b0;
    assign remote_term[Adp] = proto_remote_term[k];
  end

  // Control unit
  hu_buf #(
      .Build(Build),
      .Adp  (0)
  ) u_ctl_buf (
      .clk   (clk),
      .rst   (rst),
      .clear (clear),
      .enq   (enq[CtlXp]),
      .enqev (enqev[CtlXp]),
      .deq   (deq[CtlXp]),
      .rd    (rd[CtlXp]),
      .pathev(pathev[CtlXp]),
      .cret  (cret[CtlXp]),
      .cnt   (cnt[1]),
      .empty (buf_empty[CtlXp])
  );

  hu_ctl #(
      .Build(Build)
  ) u_ctl (
      .clk          (clk),
      .rst          (rst),
      .clear        (clear),
      .egr          (egr[CtlXp]),
      .enq          (enq[CtlXp]),
      .cret         (cret[CtlXp]),
      .cfg          (cfg_req),
      .notify       (notify),
      .rtr          (rtr),
      .adp_up       (adp_up),
      .upstream_loss(upstream_loss),
      .cnt          (cnt[0]),
      .idle         (ctl_idle)
  );

  hu_cfg #(
      .Build(Build)
  ) u_cfg (
      .clk          (clk),
      .rst          (rst),
      .req          (cfg_req),
      .pt           (ptcfg),
      .rtr          (rtr),
      .adp_ctl      (adp_ctl),
      .pcie_ctl     (adp_pcie_ctl),
      .pcie_sts     (adp_pcie_sts),
      .lane_state   (lane_state),
      .link_up      (adp_link_up),
      .remote_term  (remote_term),
      .cnt          (cnt),
      .upstream_loss(upstream_loss),
      .stores_idle  (stores_idle_q),
      .wake         (wake),
      .hotplug      (hotplug),
      .usb3_activity(usb3_activity),
      .sleep_ready  (sleep_ready),
      .unplugged    (router_unplugged)
  );

  assign table_none_valid[CtlXp] = 1'b1;
  assign pathev[CtlXp].valid = 1'b0;
  assign pathev[CtlXp].hopid = '0;
  assign pathev[CtlXp].old_entry = '0;
  assign pathev[CtlXp].new_entry = '0;
  assign cnt[2].err_inc = '0;
  assign cnt[2].set_valid = 1'b0;
  assign cnt[2].set_id = '0;
  assign cnt[2].set_kind = SetPackets;
  assign lane_state[0] = LsDisabled;
  assign adp_up[0] = 1'b0;
  assign adp_link_up[0] = 1'b0;
  assign remote_term[0] = 1'b0;

  // PCIe capability fields, by adapter
  for (genvar a = 0; a < NumAdp; a++) begin : g_pcie_cap
    if (is_pcie(Build, a)) begin : g_pcie
      assign pcie_ctl[pcie_index(Build, a)] = adp_pcie_ctl[a];
      assign adp_pcie_sts[a] = pcie_sts[pcie_index(Build, a)];
    end else begin : g_other
      /* verilator lint_off UNUSEDSIGNAL */
      pcie_ctl_t unused_ctl;
      /* verilator lint_on UNUSEDSIGNAL */
      assign unused_ctl = adp_pcie_ctl[a];
      assign adp_pcie_sts[a] = '0;
    end
  end

  // Adapters with neither paths nor a buffer
  for (genvar a = 0; a < NumAdp; a++) begin : g_idle_adp
    if (!has_path_table(Build, a)) begin : g_no_table
      assign ptcfg[a].ready_next = 1'b1;
      assign ptcfg[a].rd_resp_valid = 1'b0;
      assign ptcfg[a].rd_entry = '0;
    end
    if (adp_role(Build, a) == RoleNone) begin : g_absent
      assign lane_state[a] = LsDisabled;
      assign adp_up[a] = 1'b0;
      assign adp_link_up[a] = 1'b0;
      assign remote_term[a] = 1'b0;
    end
    if (adp_role(Build, a) inside {RoleLane1, RoleNone}) begin : g_no_cnt
      for (genvar s = 0; s < 3; s++) begin : g_src
        assign cnt[3*a+s].err_inc = '0;
        assign cnt[3*a+s].set_valid = 1'b0;
        assign cnt[3*a+s].set_id = '0;
        assign cnt[3*a+s].set_kind = SetPackets;
      end
    end
  end

  // Store status for Sleep entry and the disconnect check
  assign stores_empty = (&buf_empty) && (&tx_empty) && (&proto_empty);
  assign sleep_idle = stores_empty && ctl_idle && !(|hotplug_queued);
  assign stores_clear = stores_empty && (&table_none_valid);
  assign credits_clear = tx_credits_clear;
  assign hotplug = |port_change;

  always_ff @(posedge clk) begin
    if (rst) stores_idle_q <= 1'b0;
    else stores_idle_q <= sleep_idle;
  end

  // Crossbar
  hu_xbar #(
      .Build(Build)
  ) u_xbar (
      .clk          (clk),
      .rst          (rst),
      .clear        (clear),
      .enqev        (enqev),
      .deq          (deq),
      .rd           (rd),
      .egr          (egr),
      .pathev       (pathev),
      .discard_pulse(discard_pulse)
  );

endmodule
