rtl/pkg/hu_pkg.sv
rtl/pkg/hu_own_pkg.sv
rtl/pkg/hu_build_pkg.sv
rtl/if/hu_lane_rx_if.sv
rtl/if/hu_link_if.sv
rtl/if/hu_lookup_if.sv
rtl/if/hu_pathev_if.sv
rtl/if/hu_enq_if.sv
rtl/if/hu_cret_if.sv
rtl/if/hu_crec_if.sv
rtl/if/hu_cnt_if.sv
rtl/lane_rx/hu_lane_rx_credit.sv
rtl/lane_rx/hu_lane_rx.sv
rtl/chk/hu_lane_rx_chk.sv
rtl/chk/hu_lane_rx_bind.sv
dv/unit/lane_rx/tb_lane_rx.sv
