# The swap exchanges the major and minor bytes of the design version, which
# are both 01h in version 1.1, so the elaborated logic is unchanged.
[gold]
read_slang @ROOT@/rtl/pkg/hu_pkg.sv @ROOT@/rtl/pkg/hu_own_pkg.sv @ROOT@/rtl/pkg/hu_build_pkg.sv @ROOT@/rtl/cfg/hu_cfg_rtr.sv --top hu_cfg_rtr
prep -top hu_cfg_rtr

[gate]
read_slang @ROOT@/rtl/pkg/hu_pkg.sv @ROOT@/rtl/pkg/hu_own_pkg.sv @ROOT@/rtl/pkg/hu_build_pkg.sv @MUTANT@ --top hu_cfg_rtr
prep -top hu_cfg_rtr

[strategy sat]
use sat
depth 5
