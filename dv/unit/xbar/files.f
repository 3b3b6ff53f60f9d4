+incdir+dv/unit/xbar
rtl/pkg/hu_pkg.sv
rtl/pkg/hu_own_pkg.sv
rtl/pkg/hu_build_pkg.sv
rtl/if/hu_enqev_if.sv
rtl/if/hu_deq_if.sv
rtl/if/hu_pkt_if.sv
rtl/if/hu_egr_if.sv
rtl/if/hu_pathev_if.sv
rtl/common/hu_fifo.sv
rtl/xbar/hu_xbar_sched.sv
rtl/xbar/hu_xbar_ingress.sv
rtl/xbar/hu_xbar.sv
rtl/chk/hu_xbar_chk.sv
rtl/chk/hu_xbar_ingress_chk.sv
rtl/chk/hu_xbar_sched_chk.sv
rtl/chk/hu_xbar_bind.sv
dv/unit/xbar/tb_hu_xbar.sv
dv/unit/xbar/tb_hu_xbar_device.sv
