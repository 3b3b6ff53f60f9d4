# The close beat that a restart writes carries the start flag set. The bound
# reference keeps the product's flag, and k-induction shows the two agree
# whenever the rotator reads it, because the cut packet is then still open.
[options]
mode prove
depth 4

[engines]
smtbmc yices

[script]
read_slang hu_pkg.sv hu_own_pkg.sv hu_fifo.sv mutant.sv M105_ref.sv --top hu_pcie_seg
prep -top hu_pcie_seg

[files]
@ROOT@/rtl/pkg/hu_pkg.sv
@ROOT@/rtl/pkg/hu_own_pkg.sv
@ROOT@/rtl/common/hu_fifo.sv
@MUTANT@
@HERE@/M105_ref.sv
