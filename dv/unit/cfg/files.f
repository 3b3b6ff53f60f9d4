rtl/pkg/hu_pkg.sv
rtl/pkg/hu_own_pkg.sv
rtl/pkg/hu_build_pkg.sv
rtl/if/hu_cfg_if.sv
rtl/if/hu_ptcfg_if.sv
rtl/if/hu_cnt_if.sv
rtl/cfg/hu_cfg_rtr.sv
rtl/cfg/hu_cfg_adp.sv
rtl/cfg/hu_cfg_cnt.sv
rtl/cfg/hu_cfg.sv
rtl/chk/hu_cfg_chk.sv
rtl/chk/hu_cfg_bind.sv
dv/unit/cfg/hu_cfg_tb.sv
