# The widened loop writes mask[BeatBytes], one bit past the end of the byte
# mask. A write out of range is ignored, so the function is unchanged.
# wrap rtl/lane_rx/hu_lane_rx.sv hu_lane_rx_eqy
[gold]
read_slang @ROOT@/rtl/pkg/hu_pkg.sv @ROOT@/rtl/pkg/hu_own_pkg.sv @ROOT@/rtl/pkg/hu_build_pkg.sv @ROOT@/rtl/if/hu_lane_rx_if.sv @ROOT@/rtl/if/hu_link_if.sv @ROOT@/rtl/if/hu_lookup_if.sv @ROOT@/rtl/if/hu_pathev_if.sv @ROOT@/rtl/if/hu_enq_if.sv @ROOT@/rtl/if/hu_cret_if.sv @ROOT@/rtl/if/hu_crec_if.sv @ROOT@/rtl/if/hu_cnt_if.sv @ROOT@/rtl/lane_rx/hu_lane_rx_credit.sv @ROOT@/rtl/lane_rx/hu_lane_rx.sv @WORK@/wrap.sv --top hu_lane_rx_eqy
prep -top hu_lane_rx_eqy
memory_map

[gate]
read_slang @ROOT@/rtl/pkg/hu_pkg.sv @ROOT@/rtl/pkg/hu_own_pkg.sv @ROOT@/rtl/pkg/hu_build_pkg.sv @ROOT@/rtl/if/hu_lane_rx_if.sv @ROOT@/rtl/if/hu_link_if.sv @ROOT@/rtl/if/hu_lookup_if.sv @ROOT@/rtl/if/hu_pathev_if.sv @ROOT@/rtl/if/hu_enq_if.sv @ROOT@/rtl/if/hu_cret_if.sv @ROOT@/rtl/if/hu_crec_if.sv @ROOT@/rtl/if/hu_cnt_if.sv @ROOT@/rtl/lane_rx/hu_lane_rx_credit.sv @MUTANT@ @WORK@/wrap.sv --top hu_lane_rx_eqy
prep -top hu_lane_rx_eqy
memory_map

[strategy sat]
use sat
depth 5
