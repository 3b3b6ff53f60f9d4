[tasks]
data full
reach full
join_ctl join
join_data join
join_reach join

[options]
data: mode bmc
data: depth 14
reach: mode cover
reach: depth 16
join_ctl: mode bmc
join_ctl: depth 24
join_data: mode bmc
join_data: depth 16
join_reach: mode cover
join_reach: depth 24

[engines]
smtbmc bitwuzla

[script]
full: read_slang hu_pkg.sv hu_own_pkg.sv hu_fifo.sv hu_head_merge.sv hu_pcie_rx.sv hu_pcie_rx_prop.sv --top hu_pcie_rx_prop -G MaxPktBytes=260
full: prep -top hu_pcie_rx_prop
# The join jobs read a free stand-in for the head merge instead of the unit
join_ctl: read_slang hu_pkg.sv hu_own_pkg.sv hu_fifo.sv hu_pcie_rx_join_merge.sv hu_pcie_rx.sv hu_pcie_rx_join_prop.sv --top hu_pcie_rx_join_prop -G MaxPktBytes=512 -G WatchData=0
join_data: read_slang hu_pkg.sv hu_own_pkg.sv hu_fifo.sv hu_pcie_rx_join_merge.sv hu_pcie_rx.sv hu_pcie_rx_join_prop.sv --top hu_pcie_rx_join_prop -G MaxPktBytes=512 -G Narrow=1
join_reach: read_slang hu_pkg.sv hu_own_pkg.sv hu_fifo.sv hu_pcie_rx_join_merge.sv hu_pcie_rx.sv hu_pcie_rx_join_prop.sv --top hu_pcie_rx_join_prop -G MaxPktBytes=512
join: prep -top hu_pcie_rx_join_prop
# Flop optimization drops the data bits that the wrappers tie to zero
flatten
setundef -undriven -anyseq
opt -keepdc -fast

[files]
rtl/pkg/hu_pkg.sv
rtl/pkg/hu_own_pkg.sv
rtl/common/hu_fifo.sv
rtl/common/hu_head_merge.sv
rtl/pcie/hu_pcie_rx.sv
formal/hu_pcie_rx_prop.sv
formal/hu_pcie_rx_join_merge.sv
formal/hu_pcie_rx_join_prop.sv
