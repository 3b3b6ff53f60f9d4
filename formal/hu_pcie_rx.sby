[tasks]
ctl
data
reach

[options]
ctl: mode prove
data: mode bmc
data: depth 14
reach: mode cover
reach: depth 16

[engines]
ctl: abc pdr
data: smtbmc bitwuzla
reach: smtbmc bitwuzla

[script]
ctl: read_slang hu_pkg.sv hu_own_pkg.sv hu_fifo.sv hu_head_merge.sv hu_pcie_rx.sv hu_pcie_rx_prop.sv --top hu_pcie_rx_prop -G MaxPktBytes=256 -G WatchData=0 -G Narrow=1
reach: read_slang hu_pkg.sv hu_own_pkg.sv hu_fifo.sv hu_head_merge.sv hu_pcie_rx.sv hu_pcie_rx_prop.sv --top hu_pcie_rx_prop -G MaxPktBytes=256 -G WatchData=0 -G Narrow=1
data: read_slang hu_pkg.sv hu_own_pkg.sv hu_fifo.sv hu_head_merge.sv hu_pcie_rx.sv hu_pcie_rx_prop.sv --top hu_pcie_rx_prop -G MaxPktBytes=260
prep -top hu_pcie_rx_prop
# The AIG that pdr reads takes no undefined bits, such as a part select
# past the end of a vector, so they become free inputs here
ctl: flatten
ctl: opt -full
ctl: techmap
ctl: opt -fast
ctl: setundef -undriven -anyseq
ctl: setundef -anyseq

[files]
rtl/pkg/hu_pkg.sv
rtl/pkg/hu_own_pkg.sv
rtl/common/hu_fifo.sv
rtl/common/hu_head_merge.sv
rtl/pcie/hu_pcie_rx.sv
formal/hu_pcie_rx_prop.sv
