rtl/pkg/hu_pkg.sv
rtl/pkg/hu_own_pkg.sv
rtl/pkg/hu_build_pkg.sv
rtl/if/hu_axi_if.sv
rtl/if/hu_axil_if.sv
rtl/if/hu_enq_if.sv
rtl/if/hu_egr_if.sv
rtl/if/hu_lookup_if.sv
rtl/if/hu_cnt_if.sv
rtl/common/hu_fifo.sv
rtl/common/hu_head_merge.sv
rtl/hia/hu_hia_pkg.sv
rtl/hia/hu_hia_fetch.sv
rtl/hia/hu_hia_axi.sv
rtl/hia/hu_hia_regs.sv
rtl/hia/hu_hia_retire.sv
rtl/hia/hu_hia_tx.sv
rtl/hia/hu_hia_rx.sv
rtl/hia/hu_hia.sv
rtl/chk/hu_hia_chk.sv
rtl/chk/hu_hia_tx_chk.sv
rtl/chk/hu_hia_rx_chk.sv
rtl/chk/hu_hia_bind.sv
rtl/chk/hu_head_merge_chk.sv
rtl/chk/hu_head_merge_bind.sv
dv/unit/hia/hu_hia_tb_pkg.sv
dv/unit/hia/hu_hia_tb_mem.sv
dv/unit/hia/hu_hia_tb.sv
dv/unit/hia/hu_hia_tb_busy.sv
