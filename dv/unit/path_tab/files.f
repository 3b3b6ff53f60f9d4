rtl/pkg/hu_pkg.sv
rtl/pkg/hu_own_pkg.sv
rtl/pkg/hu_build_pkg.sv
rtl/if/hu_lookup_if.sv
rtl/if/hu_ptcfg_if.sv
rtl/if/hu_pathev_if.sv
rtl/common/hu_ram_1r1w.sv
rtl/common/macro_models/fakeregfile_128x64.sv
rtl/path_tab/hu_path_tab.sv
rtl/chk/hu_path_tab_chk.sv
rtl/chk/hu_path_tab_bind.sv
dv/unit/path_tab/tb_path_tab.sv
