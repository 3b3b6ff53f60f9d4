rtl/pkg/hu_pkg.sv
rtl/pkg/hu_own_pkg.sv
rtl/pkg/hu_build_pkg.sv
rtl/if/hu_cnt_if.sv
rtl/common/hu_cnt_merge.sv
dv/unit/common/tb_cnt_merge.sv
rtl/common/hu_head_merge.sv
rtl/chk/hu_head_merge_chk.sv
rtl/chk/hu_head_merge_bind.sv
dv/unit/common/tb_head_merge.sv
