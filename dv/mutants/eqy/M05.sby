# The mutant resets its select and pick registers only when rst and clear are
# both high. k-induction with the bound reference shows that whatever they
# hold after a reset or clear is never used, so the mutant behaves as the
# product. Run on a lane crossbar port, which has credits and 128 flows.
[options]
mode prove
depth 2

[engines]
smtbmc yices

[script]
read_slang hu_pkg.sv hu_build_pkg.sv mutant.sv M05_ref.sv --top hu_xbar_sched -G Xp=1
prep -top hu_xbar_sched

[files]
@ROOT@/rtl/pkg/hu_pkg.sv
@ROOT@/rtl/pkg/hu_build_pkg.sv
@MUTANT@
@HERE@/M05_ref.sv
