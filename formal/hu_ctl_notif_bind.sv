// Reference checker on every hu_ctl_notif
bind hu_ctl_notif hu_ctl_notif_chk #(
    .Ports       (Ports),
    .QueueDepth  (QueueDepth),
    .TimeoutShift(TimeoutShift)
) u_hu_ctl_notif_chk (
    .clk          (clk),
    .rst          (rst),
    .flush        (flush),
    .ev_valid     (ev_valid),
    .ev_ready     (ev_ready),
    .ev_hotplug   (ev_hotplug),
    .ev_unplug    (ev_unplug),
    .ev_adapter   (ev_adapter),
    .ev_code      (ev_code),
    .err_valid    (err_valid),
    .err_ready    (err_ready),
    .err_adapter  (err_adapter),
    .err_code     (err_code),
    .ack_valid    (ack_valid),
    .ack_hotplug  (ack_hotplug),
    .ack_seq      (ack_seq),
    .notif_timeout(notif_timeout),
    .pkt_valid    (pkt_valid),
    .pkt_ready    (pkt_ready),
    .pkt_pdf      (pkt_pdf),
    .pkt_data     (pkt_data)
);
