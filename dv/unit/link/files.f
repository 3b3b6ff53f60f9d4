rtl/pkg/hu_pkg.sv
rtl/pkg/hu_own_pkg.sv
rtl/pkg/hu_build_pkg.sv
rtl/if/hu_link_if.sv
rtl/if/hu_notify_if.sv
rtl/link/hu_link.sv
rtl/chk/hu_link_chk.sv
rtl/chk/hu_link_bind.sv
dv/unit/link/tb_hu_link.sv
