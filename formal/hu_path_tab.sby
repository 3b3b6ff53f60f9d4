[tasks]
prove

[options]
mode prove

[engines]
abc pdr

[script]
read_slang hu_pkg.sv hu_own_pkg.sv hu_build_pkg.sv hu_lookup_if.sv hu_ptcfg_if.sv hu_pathev_if.sv hu_ram_1r1w.sv hu_path_tab.sv hu_path_tab_prop.sv --top hu_path_tab_prop
prep -top hu_path_tab_prop

[files]
build/formal/pkg/hu_pkg.sv
rtl/pkg/hu_own_pkg.sv
rtl/pkg/hu_build_pkg.sv
rtl/if/hu_lookup_if.sv
rtl/if/hu_ptcfg_if.sv
rtl/if/hu_pathev_if.sv
rtl/common/hu_ram_1r1w.sv
rtl/path_tab/hu_path_tab.sv
formal/hu_path_tab_prop.sv
