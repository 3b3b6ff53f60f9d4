# The widened loop reads set_valid[3], set_id[3] and set_kind[3], past the end
# of the three sources. That read gives the default value, which counts nothing.
[gold]
read_slang @ROOT@/rtl/pkg/hu_pkg.sv @ROOT@/rtl/pkg/hu_own_pkg.sv @ROOT@/rtl/cfg/hu_cfg_cnt.sv --top hu_cfg_cnt
prep -top hu_cfg_cnt
memory_map

[gate]
read_slang @ROOT@/rtl/pkg/hu_pkg.sv @ROOT@/rtl/pkg/hu_own_pkg.sv @MUTANT@ --top hu_cfg_cnt
prep -top hu_cfg_cnt
memory_map

[strategy sat]
use sat
depth 5
