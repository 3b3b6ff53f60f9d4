// Cover modules of the coverage build
bind hu_xbar hu_cov_xbar #(
    .Build(Build)
) u_cover (
    .clk(clk),
    .rst(rst)
);

bind hu_lane_rx hu_cov_lane_rx u_cover (
    .clk          (clk),
    .rst          (rst),
    .lane_valid   (lane.valid),
    .lane_sop     (lane.sop),
    .lane_sop_dw  (lane.sop_dw),
    .lane_eop     (lane.eop),
    .lane_eop_dw  (lane.eop_dw),
    .lane_header  (lane_hdr),
    .link_recovery(link_recovery_pin),
    .link_up      (link_up_pin),
    .check_valid  (s1_valid_q),
    .check_sop    (s1_sop_q),
    .flip         (flip),
    .hec_fixed    (hec_fixed),
    .hec_bad      (hec_bad),
    .overrun      (drop_overrun),
    .rec_valid    (cret.rec_valid),
    .rec          (cret.rec)
);

bind hu_lane_tx hu_cov_lane_tx u_cover (
    .clk          (clk),
    .rst          (rst),
    .lane_valid   (lane.valid),
    .lane_ready   (lane.ready),
    .lane_sop     (lane.sop),
    .lane_eop     (lane.eop),
    .lane_sop_dw  (lane.sop_dw),
    .lane_eop_dw  (lane.eop_dw),
    .lane_poison  (lane.poison),
    .link_recovery(link.recovery),
    .crec_valid   (crec.valid),
    .crec         (crec.rec)
);

bind hu_ctl_dec hu_cov_ctl u_cover (
    .clk      (clk),
    .rst      (rst),
    .decide   (decide),
    .pdf      (tag.pdf),
    .ok       (ok),
    .malformed(malformed),
    .local_   (route_local && (tag.in_adp == adp_t'(UpAdp))),
    .forward  (act == ActFwd),
    .error    (act == ActErr),
    .replay   (act == ActReplay),
    .err_code (err_code),
    .dw3      (dw3),
    .addr_bad (addr_bad)
);

bind hu_ctl_notif hu_cov_notif u_cover (
    .clk           (clk),
    .rst           (rst),
    .flush         (flush),
    .start         (head_pop),
    .sent          (pkt_valid && pkt_ready),
    .hotplug       (cur_hotplug_q),
    .retire        (ack_match),
    .ack_valid     (ack_valid),
    .ack_kind_match(ack_hotplug == cur_hotplug_q),
    .ack_seq_match (ack_seq == seq_q),
    .waiting       ((state_q == NsSend) || (state_q == NsWait)),
    .queue_full    (in_valid && !in_ready)
);

bind hu_cfg_rtr hu_cov_rtr u_cover (
    .clk          (clk),
    .rst          (rst),
    .upstream_loss(upstream_loss),
    .state        (state_q)
);

bind hu_buf hu_cov_buf u_cover (
    .clk          (clk),
    .rst          (rst),
    .arrive       (head_valid && u_wr.head_sop),
    .reserve_queue(sop_queue == '0),
    .admit        (admit),
    .admit_shared (admit_shared),
    .drop_overflow(drop_overflow),
    .drop_nopath  (drop_nopath),
    .stall        (u_wr.stall),
    .free_empty   (free_count == '0),
    .request_take (req_take),
    .request_empty(queue_count[req_queue] == '0),
    .decided      (dq_done),
    .granted      (dq_grant),
    .discarded    (dq_discard),
    .stale        (dq_stale || (detach && (pev_queue == dq_queue))),
    .reading      (rd.valid),
    .pev_valid    (pev_valid),
    .pev_queue    (8'(pev_queue)),
    .event_old    (pathev.old_entry),
    .pev_new      (pev_new),
    .walking      (walk_count != '0),
    .shared_in_use(shared_used != '0)
);

bind hu_core hu_cov_core #(
    .Build(Build)
) u_cover (
    .clk       (clk),
    .rst       (rst),
    .link_up   (link_up),
    .notif_busy(u_ctl.u_notif.state_q != '0)
);

bind hu_link hu_cov_link u_cover (
    .clk(clk),
    .rst(rst),
    .state(state),
    .plug(plug_event),
    .unplug(unplug_event),
    .dhp(lane0_ctl.dhp),
    .upstream(IsUpstream),
    .queue_cancel(queue_cancel),
    .upstream_loss(upstream_loss)
);

bind hu_usb3 hu_cov_usb3 u_cover (
    .clk(clk),
    .rst(rst),
    .in_take(from_link.valid && from_link.ready),
    .in_sop(from_link.sop),
    .in_eop(from_link.eop),
    .in_kind(from_link.kind),
    .in_bytes(from_link.bytes),
    .out_take(to_link.valid && to_link.ready),
    .out_sop(to_link.sop),
    .out_kind(to_link.kind),
    .remote_term(remote_term)
);

bind hu_device_router hu_cov_wake u_cover_wake (
    .clk(clk),
    .rst(rst),
    .state(u_core.u_cfg.u_rtr.state_q),
    .wake_on_plug(u_core.u_cfg.u_rtr.cs5_q.wake_on_plug),
    .wake_on_usb3(u_core.u_cfg.u_rtr.cs5_q.wake_on_usb3),
    .wake_pin(wake),
    .downstream_up({p2_link_up, p1_link_up}),
    .usb3_activity(u0_in_valid)
);

bind hu_head_merge hu_cov_merge u_cover (
    .clk(clk),
    .rst(rst),
    .start(in_valid && in_ready && in_sop),
    .head_valid(in_desc.head_valid),
    .spill(spill_q)
);

bind hu_pcie hu_cov_pcie u_cover (
    .clk         (clk),
    .rst         (rst),
    .clear       (clear_q),
    .up          (Up),
    .active      (active),
    .enq_take    (enq.valid && enq.ready),
    .enq_sop     (enq.sop),
    .enq_pdf     (enq.desc.pdf),
    .enq_dw      (enq.data[31:0]),
    .egr_start   (egr.valid && egr.sop),
    .egr_pdf     (egr.desc.pdf),
    .in_take     (port.in_valid && port.in_ready),
    .in_sop      (port.in_sop),
    .in_eop      (port.in_eop),
    .in_kind     (port.in_kind),
    .in_len      (port.in_len),
    .in_last     (port.in_last),
    .in_nullify  (port.in_nullify),
    .rx_head     (u_rx.d_valid && !u_rx.s_busy && !u_rx.spill && !clear_q && u_rx.d.sop),
    .rx_take     (u_rx.d_take),
    .rx_pdf      (u_rx.d.pdf),
    .rx_len      (u_rx.d.len),
    .rx_poison   (u_rx.d.poison),
    .rx_dw       (u_rx.d.data[31:0]),
    .rx_pe       (u_rx.pe),
    .rx_link_up  (u_rx.link_up),
    .rx_perst    (u_rx.perst),
    .rx_tunnel_up(u_rx.tunnel_up),
    .open        (u_rx.t_open),
    .open_tag    (u_rx.t_tag),
    .open_next   (u_rx.t_next),
    .open_len    (u_rx.t_len),
    .perst_n_out (port.perst_n_out)
);
