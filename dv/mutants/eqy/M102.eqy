# The size check only elaborates an $error when the buffer is too small. The
# receive buffer holds 16 beats against 8 for the largest packet, so neither
# the < nor the <= form fires and the logic is unchanged. Both sides take the
# two buffers as the same black box because the fault is not in them.
[gold]
read_slang @ROOT@/rtl/pkg/hu_pkg.sv @ROOT@/rtl/pkg/hu_own_pkg.sv @ROOT@/rtl/common/hu_fifo.sv @ROOT@/rtl/common/hu_head_merge.sv @ROOT@/rtl/pcie/hu_pcie_rx.sv --top hu_pcie_rx --blackboxed-module hu_fifo
prep -top hu_pcie_rx

[gate]
read_slang @ROOT@/rtl/pkg/hu_pkg.sv @ROOT@/rtl/pkg/hu_own_pkg.sv @ROOT@/rtl/common/hu_fifo.sv @ROOT@/rtl/common/hu_head_merge.sv @MUTANT@ --top hu_pcie_rx --blackboxed-module hu_fifo
prep -top hu_pcie_rx

[strategy sat]
use sat
depth 5
