rtl/pkg/hu_pkg.sv
rtl/pkg/hu_own_pkg.sv
rtl/pkg/hu_build_pkg.sv
rtl/ctl/hu_ctl_pkg.sv
rtl/if/hu_egr_if.sv
rtl/if/hu_enq_if.sv
rtl/if/hu_cret_if.sv
rtl/if/hu_cfg_if.sv
rtl/if/hu_notify_if.sv
rtl/if/hu_cnt_if.sv
rtl/common/hu_fifo.sv
rtl/common/hu_head_merge.sv
rtl/common/hu_ram_1r1w.sv
rtl/ctl/hu_ctl_rxcrc.sv
rtl/ctl/hu_ctl_notif.sv
rtl/ctl/hu_ctl_dec.sv
rtl/ctl/hu_ctl_resp.sv
rtl/ctl/hu_ctl.sv
rtl/chk/hu_ctl_chk.sv
rtl/chk/hu_ctl_bind.sv
rtl/chk/hu_head_merge_chk.sv
rtl/chk/hu_head_merge_bind.sv
dv/unit/ctl/hu_ctl_tb.sv
