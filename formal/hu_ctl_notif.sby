[tasks]
prove

[options]
mode prove

[engines]
abc pdr

[script]
read_slang hu_pkg.sv hu_own_pkg.sv hu_fifo.sv hu_ctl_notif.sv hu_ctl_notif_prop.sv --top hu_ctl_notif_prop
prep -top hu_ctl_notif_prop

[files]
rtl/pkg/hu_pkg.sv
rtl/pkg/hu_own_pkg.sv
rtl/common/hu_fifo.sv
rtl/ctl/hu_ctl_notif.sv
formal/hu_ctl_notif_prop.sv
