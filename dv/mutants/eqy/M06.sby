# The mutant sets Segment Open on abort instead of clearing it. The bound
# reference keeps the product's value, and k-induction shows the two agree
# whenever abort can read the register, so the mutant behaves as the product.
[options]
mode prove
depth 3

[engines]
smtbmc yices

[script]
read_slang hu_pkg.sv hu_own_pkg.sv hu_build_pkg.sv hu_fifo.sv hu_head_merge.sv hu_ram_1r1w.sv fakeregfile_128x64.sv mutant.sv M06_ref.sv --top hu_usb3_rsm
prep -top hu_usb3_rsm

[files]
@ROOT@/rtl/pkg/hu_pkg.sv
@ROOT@/rtl/pkg/hu_own_pkg.sv
@ROOT@/rtl/pkg/hu_build_pkg.sv
@ROOT@/rtl/common/hu_fifo.sv
@ROOT@/rtl/common/hu_head_merge.sv
@ROOT@/rtl/common/hu_ram_1r1w.sv
@ROOT@/rtl/common/macro_models/fakeregfile_128x64.sv
@MUTANT@
@HERE@/M06_ref.sv
