# The mutant resets its select and pick registers only when rst and clear are
# both high. k-induction with the bound reference shows that whatever they
# hold after a reset or clear is never used, so the mutant behaves as the
# product. It runs on the control port, a lane port with credits and 128
# flows, and the host interface port.
[tasks]
control
lane
hia

[options]
mode prove
depth 2

[engines]
smtbmc yices

[script]
control: read_slang hu_pkg.sv hu_build_pkg.sv mutant.sv M05_ref.sv --top hu_xbar_sched -G Xp=0
lane: read_slang hu_pkg.sv hu_build_pkg.sv mutant.sv M05_ref.sv --top hu_xbar_sched -G Xp=1
hia: read_slang hu_pkg.sv hu_build_pkg.sv mutant.sv M05_ref.sv --top hu_xbar_sched -G Xp=3
prep -top hu_xbar_sched

[files]
@ROOT@/rtl/pkg/hu_pkg.sv
@ROOT@/rtl/pkg/hu_build_pkg.sv
@MUTANT@
@HERE@/M05_ref.sv
