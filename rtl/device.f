rtl/pkg/hu_pkg.sv
rtl/pkg/hu_own_pkg.sv
rtl/pkg/hu_build_pkg.sv
rtl/ctl/hu_ctl_pkg.sv
rtl/if/hu_axi_if.sv
rtl/if/hu_axil_if.sv
rtl/if/hu_cfg_if.sv
rtl/if/hu_cnt_if.sv
rtl/if/hu_crec_if.sv
rtl/if/hu_cret_if.sv
rtl/if/hu_deq_if.sv
rtl/if/hu_egr_if.sv
rtl/if/hu_enq_if.sv
rtl/if/hu_enqev_if.sv
rtl/if/hu_lane_rx_if.sv
rtl/if/hu_lane_tx_if.sv
rtl/if/hu_link_if.sv
rtl/if/hu_lookup_if.sv
rtl/if/hu_notify_if.sv
rtl/if/hu_pathev_if.sv
rtl/if/hu_pkt_if.sv
rtl/if/hu_ptcfg_if.sv
rtl/if/hu_u3_if.sv
rtl/if/hu_pcie_if.sv
rtl/common/hu_cnt_merge.sv
rtl/common/hu_fifo.sv
rtl/common/hu_head_merge.sv
rtl/common/hu_ram_1r1w.sv
rtl/common/hu_ram_sp.sv
rtl/path_tab/hu_path_tab.sv
rtl/lane_rx/hu_lane_rx.sv
rtl/lane_rx/hu_lane_rx_credit.sv
rtl/buf/hu_buf.sv
rtl/buf/hu_buf_cnt.sv
rtl/buf/hu_buf_bound.sv
rtl/buf/hu_buf_queue.sv
rtl/buf/hu_buf_free.sv
rtl/buf/hu_buf_rd.sv
rtl/buf/hu_buf_store.sv
rtl/buf/hu_buf_wr.sv
rtl/xbar/hu_xbar.sv
rtl/xbar/hu_xbar_ingress.sv
rtl/xbar/hu_xbar_sched.sv
rtl/lane_tx/hu_lane_tx_pkg.sv
rtl/lane_tx/hu_lane_tx_pack.sv
rtl/lane_tx/hu_lane_tx.sv
rtl/lane_tx/hu_lane_tx_credit.sv
rtl/link/hu_link.sv
rtl/ctl/hu_ctl_dec.sv
rtl/ctl/hu_ctl_resp.sv
rtl/ctl/hu_ctl.sv
rtl/ctl/hu_ctl_notif.sv
rtl/ctl/hu_ctl_rxcrc.sv
rtl/cfg/hu_cfg.sv
rtl/cfg/hu_cfg_adp.sv
rtl/cfg/hu_cfg_cnt.sv
rtl/cfg/hu_cfg_rtr.sv
rtl/usb3/hu_usb3.sv
rtl/usb3/hu_usb3_rsm.sv
rtl/usb3/hu_usb3_seg.sv
rtl/pcie/hu_pcie_seg.sv
rtl/pcie/hu_pcie_send.sv
rtl/pcie/hu_pcie_rx.sv
rtl/pcie/hu_pcie.sv
rtl/top/hu_core.sv
rtl/top/hu_device_router.sv
