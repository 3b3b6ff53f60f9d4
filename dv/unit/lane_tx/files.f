rtl/pkg/hu_pkg.sv
rtl/pkg/hu_own_pkg.sv
rtl/pkg/hu_build_pkg.sv
rtl/if/hu_egr_if.sv
rtl/if/hu_lane_tx_if.sv
rtl/if/hu_crec_if.sv
rtl/if/hu_link_if.sv
rtl/if/hu_cnt_if.sv
rtl/common/hu_fifo.sv
rtl/common/hu_ram_1r1w.sv
rtl/common/macro_models/fakeregfile_128x64.sv
rtl/lane_tx/hu_lane_tx_credit.sv
rtl/lane_tx/hu_lane_tx_pkg.sv
rtl/lane_tx/hu_lane_tx_pack.sv
rtl/lane_tx/hu_lane_tx.sv
rtl/chk/hu_lane_tx_chk.sv
rtl/chk/hu_lane_tx_bind.sv
dv/unit/lane_tx/tb_hu_lane_tx.sv
dv/unit/lane_tx/tb_hu_lane_tx_sets.sv
