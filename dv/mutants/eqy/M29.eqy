# The widened loop reads the registered set_valid, set_id and set_kind of a
# fourth source, past the end of the three. Such a read gives x in simulation,
# which never counts. The gate marks every read past the end of an array as x
# (memory_memx) and ties it to zero, which counts nothing as well, because
# otherwise the memory mapping keeps a spare word with a free initial value.
[gold]
read_slang @ROOT@/rtl/pkg/hu_pkg.sv @ROOT@/rtl/pkg/hu_own_pkg.sv @ROOT@/rtl/cfg/hu_cfg_cnt.sv --top hu_cfg_cnt
prep -top hu_cfg_cnt
memory_map

[gate]
read_slang @ROOT@/rtl/pkg/hu_pkg.sv @ROOT@/rtl/pkg/hu_own_pkg.sv @MUTANT@ --top hu_cfg_cnt
hierarchy -top hu_cfg_cnt
proc
memory_memx
setundef -zero
prep -top hu_cfg_cnt
memory_map

[strategy sat]
use sat
depth 5
