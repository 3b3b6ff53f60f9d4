[tasks]
grant
progress

[options]
mode prove

[engines]
abc pdr

[script]
grant: read_slang hu_pkg.sv hu_build_pkg.sv hu_xbar_ingress.sv hu_xbar_ingress_prop.sv --top hu_xbar_ingress_prop
progress: read_slang hu_pkg.sv hu_build_pkg.sv hu_xbar_ingress.sv hu_xbar_ingress_prop.sv --top hu_xbar_ingress_prop -G CheckProgress=1
prep -top hu_xbar_ingress_prop

[files]
rtl/pkg/hu_pkg.sv
rtl/pkg/hu_build_pkg.sv
rtl/xbar/hu_xbar_ingress.sv
formal/hu_xbar_ingress_prop.sv
