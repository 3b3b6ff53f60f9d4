// Checker binding of the USB3 adapter
bind hu_usb3 hu_usb3_chk #(
    .InBeats(InBeats)
) u_hu_usb3_chk (
    .clk            (clk),
    .rst            (rst),
    .clear          (clear),
    .active         (active),
    .path_enable    (ctl.u3_path_enable),
    .path_valid     (ctl.u3_valid),
    .remote_term    (remote_term),
    .from_link_valid(from_link.valid),
    .from_link_ready(from_link.ready),
    .enq_valid      (enq.valid),
    .enq_ready      (enq.ready),
    .enq_sop        (enq.sop),
    .enq_eop        (enq.eop),
    .enq_data       (enq.data),
    .enq_desc       (enq.desc),
    .to_link_valid  (to_link.valid),
    .to_link_ready  (to_link.ready),
    .to_link_sop    (to_link.sop),
    .to_link_eop    (to_link.eop),
    .to_link_kind   (to_link.kind),
    .to_link_data   (to_link.data),
    .to_link_bytes  (to_link.bytes),
    .egr_valid      (egr.valid),
    .egr_sop        (egr.sop),
    .egr_len        (egr.desc.len),
    .room_ret       (egr.room_ret),
    .wr_ptr         (u_rsm.wr_ptr),
    .commit_ptr     (u_rsm.commit_ptr),
    .rd_ptr         (u_rsm.rd_ptr)
);
