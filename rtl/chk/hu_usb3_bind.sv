// Checker binding of the USB3 adapter
bind hu_usb3 hu_usb3_chk #(
    .InBeats(InBeats)
) u_hu_usb3_chk (
    .clk(clk),
    .rst(rst),
    .clear(clear_q),
    .active(active),
    .path_enable(ctl.u3_path_enable),
    .path_valid(ctl.u3_valid),
    .remote_term(remote_term),
    .from_link_valid(from_link.valid),
    .enq_valid(enq.valid),
    .enq_ready(enq.ready),
    .enq_sop(enq.sop),
    .enq_eop(enq.eop),
    .enq_data(enq.data),
    .enq_desc(enq.desc),
    .to_link_valid(to_link.valid),
    .to_link_ready(to_link.ready),
    .to_link_sop(to_link.sop),
    .to_link_eop(to_link.eop),
    .to_link_kind(to_link.kind),
    .to_link_data(to_link.data),
    .to_link_bytes(to_link.bytes),
    .egr_valid(egr.valid),
    .egr_sop(egr.sop),
    .egr_len(egr.desc.len),
    .room_ret(egr.room_ret),
    .wr_ptr(u_rsm.wr_ptr),
    .commit_ptr(u_rsm.commit_ptr),
    .rd_ptr(u_rsm.rd_ptr),
    .seg_wr_ptr(u_seg.wr_ptr),
    .seg_commit_ptr(u_seg.commit_ptr),
    .seg_rd_ptr(u_seg.rd_ptr),
    .empty(empty),
    .seg_out_push(u_seg.f_valid),
    .seg_out_head(u_seg.head_valid),
    .seg_out_count(u_seg.out_count),
    .seg_out_tail(u_seg.tail_count),
    .seg_idle       ((u_seg.wr_ptr == u_seg.rd_ptr) && !u_seg.w_in_item && !u_seg.w_drop
        && !u_seg.store_we_q && !u_seg.item_we_q && (u_seg.items == '0) && !u_seg.info_pending
        && !u_seg.next_valid && !u_seg.r_busy && !u_seg.f_valid && (u_seg.out_count == '0) && (u_seg.skid_count == '0)),
    .rsm_idle       ((u_rsm.in_count == '0) && !u_rsm.head_valid && (u_rsm.wr_ptr == u_rsm.rd_ptr)
        && !u_rsm.in_data_pkt && !u_rsm.half && !u_rsm.flush_pending && !u_rsm.seg_open
        && !u_rsm.store_we_q && !u_rsm.f_valid && (u_rsm.out_count == '0) && !u_rsm.term_pending
        && !u_rsm.o_mid)
);
