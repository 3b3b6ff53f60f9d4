// Checker of the control unit
bind hu_ctl hu_ctl_chk #(
    .RingBeats(RingBeats),
    .Ports    (NumPorts)
) u_ctl_chk (
    .clk(clk),
    .rst(rst),
    .clear(clear_q),
    .upstream_loss(loss_q),
    .egr_valid(egr.valid),
    .egr_sop(egr.sop),
    .egr_eop(egr.eop),
    .room_ret(egr.room_ret),
    .enq_valid(enq.valid),
    .enq_ready(enq.ready),
    .enq_sop(enq.sop),
    .enq_eop(enq.eop),
    .enq_data(enq.data),
    .enq_desc(enq.desc),
    .crc_valid(crc_valid),
    .rec_ready(rec_ready),
    .cfg_req_valid(cfg.req_valid),
    .cfg_req_ready(cfg.req_ready),
    .cfg_req_last(cfg.req_last),
    .cfg_req_addr(cfg.req_addr),
    .notif_valid(notif_valid),
    .notif_take(notif_take),
    .eng_mid(eng_mid_q),
    .notif_seq(u_notif.seq_q),
    .ack_match(u_notif.ack_match),
    .err_inc(cnt.err_inc),
    .idle(idle),
    .hotplug_hold(hotplug_hold_q),
    .hotplug_taken(u_notif.in_valid && u_notif.in_ready && u_notif.in_event.hotplug),
    .notify_ready(ev_ready_q),
    .intake_full(intake_full_q),
    .intake_ready(intake_ready),
    .state_idle   ((u_notif.state_q == u_notif.NsIdle) && (u_notif.queue_count == '0)
        && (state_q == EsIdle) && (rec_count == '0) && !rx_mid_q && !out_valid_q
        && (in_count == '0) && !merged_valid
        && !u_rxcrc.s1_valid_q && !(u_rxcrc.s2_valid_q && u_rxcrc.s2_last_q) && !u_rxcrc.s3_last_q
        && !u_rxcrc.s4_last_q && !u_rxcrc.out_valid && (intake_full_q == '0))
);
