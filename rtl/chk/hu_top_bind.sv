// Port checkers of both tops
bind hu_host_router hu_top_port_chk #(
    .NumP (2),
    .NumU3(2),
    .NumPe(1)
) u_port_chk (
    .clk            (clk),
    .rst            (rst),
    .link_up        ({p1_link_up, p0_link_up}),
    .link_recovery  ({p1_link_recovery, p0_link_recovery}),
    .rx_valid       ({p1_rx_valid, p0_rx_valid}),
    .rx_sop         ({p1_rx_sop, p0_rx_sop}),
    .rx_sop_dw      ({p1_rx_sop_dw, p0_rx_sop_dw}),
    .rx_eop         ({p1_rx_eop, p0_rx_eop}),
    .rx_eop_dw      ({p1_rx_eop_dw, p0_rx_eop_dw}),
    .rx_data        ({p1_rx_data, p0_rx_data}),
    .tx_valid       ({p1_tx_valid, p0_tx_valid}),
    .tx_ready       ({p1_tx_ready, p0_tx_ready}),
    .tx_sop         ({p1_tx_sop, p0_tx_sop}),
    .tx_sop_dw      ({p1_tx_sop_dw, p0_tx_sop_dw}),
    .tx_eop         ({p1_tx_eop, p0_tx_eop}),
    .tx_eop_dw      ({p1_tx_eop_dw, p0_tx_eop_dw}),
    .tx_data        ({p1_tx_data, p0_tx_data}),
    .tx_poison      ({p1_tx_poison, p0_tx_poison}),
    .u3_in_valid    ({u1_in_valid, u0_in_valid}),
    .u3_in_ready    ({u1_in_ready, u0_in_ready}),
    .u3_in_sop      ({u1_in_sop, u0_in_sop}),
    .u3_in_eop      ({u1_in_eop, u0_in_eop}),
    .u3_out_valid   ({u1_out_valid, u0_out_valid}),
    .u3_out_ready   ({u1_out_ready, u0_out_ready}),
    .u3_out_sop     ({u1_out_sop, u0_out_sop}),
    .u3_out_eop     ({u1_out_eop, u0_out_eop}),
    .u3_out_data    ({u1_out_data, u0_out_data}),
    .pe_in_ready    (pe0_in_ready),
    .pe_os_in_ready (pe0_os_in_ready),
    .pe_out_valid   (pe0_out_valid),
    .pe_out_sop     (pe0_out_sop),
    .pe_out_eop     (pe0_out_eop),
    .pe_os_out_valid(pe0_os_out_valid),
    .pe_ei_out      (pe0_ei_out),
    .pe_tunnel_up   (pe0_tunnel_up),
    .pe_perst_n_out (pe0_perst_n_out)
);

bind hu_device_router hu_top_port_chk #(
    .NumP (3),
    .NumU3(1),
    .NumPe(2),
    .PeUp (2'b01)
) u_port_chk (
    .clk            (clk),
    .rst            (rst),
    .link_up        ({p2_link_up, p1_link_up, p0_link_up}),
    .link_recovery  ({p2_link_recovery, p1_link_recovery, p0_link_recovery}),
    .rx_valid       ({p2_rx_valid, p1_rx_valid, p0_rx_valid}),
    .rx_sop         ({p2_rx_sop, p1_rx_sop, p0_rx_sop}),
    .rx_sop_dw      ({p2_rx_sop_dw, p1_rx_sop_dw, p0_rx_sop_dw}),
    .rx_eop         ({p2_rx_eop, p1_rx_eop, p0_rx_eop}),
    .rx_eop_dw      ({p2_rx_eop_dw, p1_rx_eop_dw, p0_rx_eop_dw}),
    .rx_data        ({p2_rx_data, p1_rx_data, p0_rx_data}),
    .tx_valid       ({p2_tx_valid, p1_tx_valid, p0_tx_valid}),
    .tx_ready       ({p2_tx_ready, p1_tx_ready, p0_tx_ready}),
    .tx_sop         ({p2_tx_sop, p1_tx_sop, p0_tx_sop}),
    .tx_sop_dw      ({p2_tx_sop_dw, p1_tx_sop_dw, p0_tx_sop_dw}),
    .tx_eop         ({p2_tx_eop, p1_tx_eop, p0_tx_eop}),
    .tx_eop_dw      ({p2_tx_eop_dw, p1_tx_eop_dw, p0_tx_eop_dw}),
    .tx_data        ({p2_tx_data, p1_tx_data, p0_tx_data}),
    .tx_poison      ({p2_tx_poison, p1_tx_poison, p0_tx_poison}),
    .u3_in_valid    (u0_in_valid),
    .u3_in_ready    (u0_in_ready),
    .u3_in_sop      (u0_in_sop),
    .u3_in_eop      (u0_in_eop),
    .u3_out_valid   (u0_out_valid),
    .u3_out_ready   (u0_out_ready),
    .u3_out_sop     (u0_out_sop),
    .u3_out_eop     (u0_out_eop),
    .u3_out_data    (u0_out_data),
    .pe_in_ready    ({pe1_in_ready, pe0_in_ready}),
    .pe_os_in_ready ({pe1_os_in_ready, pe0_os_in_ready}),
    .pe_out_valid   ({pe1_out_valid, pe0_out_valid}),
    .pe_out_sop     ({pe1_out_sop, pe0_out_sop}),
    .pe_out_eop     ({pe1_out_eop, pe0_out_eop}),
    .pe_os_out_valid({pe1_os_out_valid, pe0_os_out_valid}),
    .pe_ei_out      ({pe1_ei_out, pe0_ei_out}),
    .pe_tunnel_up   ({pe1_tunnel_up, pe0_tunnel_up}),
    .pe_perst_n_out ({pe1_perst_n_out, pe0_perst_n_out})
);

bind hu_host_router hu_top_state_chk #(
    .NumP        (2),
    .HasUpstream (1'b0),
    .CheckCredits(1'b0)
) u_state_chk (
    .clk          (clk),
    .rst          (rst),
    .upstream_up  (1'b1),
    .sleep_ready  (sleep_ready),
    .sleep_idle   (sleep_idle),
    .stores_clear (stores_clear),
    .credits_clear(credits_clear)
);

bind hu_device_router hu_top_state_chk #(
    .NumP        (3),
    .HasUpstream (1'b1),
    .CheckCredits(1'b1)
) u_state_chk (
    .clk          (clk),
    .rst          (rst),
    .upstream_up  (p0_link_up),
    .sleep_ready  (sleep_ready),
    .sleep_idle   (sleep_idle),
    .stores_clear (stores_clear),
    .credits_clear(credits_clear)
);
