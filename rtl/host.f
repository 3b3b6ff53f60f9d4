rtl/pkg/hu_pkg.sv
rtl/pkg/hu_own_pkg.sv
rtl/pkg/hu_build_pkg.sv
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
rtl/common/hu_fifo.sv
rtl/common/hu_ram_1r1w.sv
rtl/common/hu_ram_sp.sv
rtl/top/hu_core.sv
rtl/top/hu_host_router.sv
