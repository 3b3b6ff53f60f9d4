-f rtl/host.f
rtl/top/hu_device_router.sv
-f rtl/macros.f
rtl/chk/hu_buf_bind.sv
rtl/chk/hu_buf_chk.sv
rtl/chk/hu_cfg_bind.sv
rtl/chk/hu_cfg_chk.sv
rtl/chk/hu_ctl_bind.sv
rtl/chk/hu_ctl_chk.sv
rtl/chk/hu_head_merge_bind.sv
rtl/chk/hu_head_merge_chk.sv
rtl/chk/hu_hia_bind.sv
rtl/chk/hu_hia_chk.sv
rtl/chk/hu_hia_rx_chk.sv
rtl/chk/hu_hia_tx_chk.sv
rtl/chk/hu_lane_rx_bind.sv
rtl/chk/hu_lane_rx_chk.sv
rtl/chk/hu_lane_tx_bind.sv
rtl/chk/hu_lane_tx_chk.sv
rtl/chk/hu_link_bind.sv
rtl/chk/hu_link_chk.sv
rtl/chk/hu_path_tab_bind.sv
rtl/chk/hu_path_tab_chk.sv
rtl/chk/hu_pcie_bind.sv
rtl/chk/hu_pcie_chk.sv
rtl/chk/hu_stream_chk.sv
rtl/chk/hu_top_bind.sv
rtl/chk/hu_top_port_chk.sv
rtl/chk/hu_top_state_chk.sv
rtl/chk/hu_usb3_bind.sv
rtl/chk/hu_usb3_chk.sv
rtl/chk/hu_xbar_bind.sv
rtl/chk/hu_xbar_chk.sv
rtl/chk/hu_xbar_ingress_chk.sv
rtl/chk/hu_xbar_sched_chk.sv
dv/ref/hu_ref_pkg.sv
+incdir+dv/sys
dv/top/hu_tb_u3.sv
dv/sys/hu_sys_pcie.sv
dv/top/hu_tb_axi_mem.sv
dv/top/hu_tb_cm.sv
dv/sys/hu_sys_half.sv
dv/sys/hu_sys_link.sv
dv/sys/hu_sys_tb.sv
