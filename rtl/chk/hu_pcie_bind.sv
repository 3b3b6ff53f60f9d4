// Checker binding of the PCIe adapter
bind hu_pcie hu_pcie_chk #(
    .InBeats(InBeats),
    .Up(Up),
    .MaxPktBytes(MaxPktBytes)
) u_hu_pcie_chk (
    .clk(clk),
    .rst(rst),
    .clear(clear_q),
    .pe(ctl.pe),
    .active(active),
    .path_valid(path_now.dw1.valid),
    .enq_valid(enq.valid),
    .enq_ready(enq.ready),
    .enq_sop(enq.sop),
    .enq_eop(enq.eop),
    .enq_data(enq.data),
    .enq_desc(enq.desc),
    .egr_valid(egr.valid),
    .room_ret(egr.room_ret),
    .out_valid(port.out_valid),
    .out_sop(port.out_sop),
    .out_eop(port.out_eop),
    .out_kind(port.out_kind),
    .out_len(port.out_len),
    .out_last(port.out_last),
    .out_nullify(port.out_nullify),
    .ei_out(port.ei_out),
    .perst_n_out(port.perst_n_out),
    .tunnel_up(port.tunnel_up),
    .empty(empty),
    .idle(seg_idle && (u_rx.fifo_count == '0) && !u_rx.m_valid && !u_rx.skid_valid && !u_rx.d_valid
        && !u_rx.s_busy && !u_rx.spill && !u_rx.port_valid && !u_rx.out_valid)
);
