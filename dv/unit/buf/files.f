rtl/pkg/hu_pkg.sv
rtl/pkg/hu_own_pkg.sv
rtl/pkg/hu_build_pkg.sv
rtl/if/hu_enq_if.sv
rtl/if/hu_enqev_if.sv
rtl/if/hu_deq_if.sv
rtl/if/hu_pkt_if.sv
rtl/if/hu_pathev_if.sv
rtl/if/hu_cret_if.sv
rtl/if/hu_cnt_if.sv
rtl/if/hu_link_if.sv
rtl/if/hu_crec_if.sv
rtl/common/hu_fifo.sv
rtl/common/hu_ram_sp.sv
rtl/common/hu_ram_1r1w.sv
rtl/common/macro_models/fakeram7_256x256.sv
rtl/common/macro_models/fakeram7_64x256.sv
rtl/common/macro_models/fakeregfile_128x64.sv
rtl/buf/hu_buf_free.sv
rtl/buf/hu_buf_store.sv
rtl/buf/hu_buf_wr.sv
rtl/buf/hu_buf_rd.sv
rtl/buf/hu_buf_cnt.sv
rtl/buf/hu_buf_bound.sv
rtl/buf/hu_buf_queue.sv
rtl/buf/hu_buf.sv
rtl/lane_rx/hu_lane_rx_credit.sv
rtl/chk/hu_buf_chk.sv
rtl/chk/hu_buf_bind.sv
dv/ref/hu_ref_pkg.sv
dv/unit/buf/tb_buf.sv
dv/unit/buf/tb_buf_top.sv
dv/unit/buf/tb_buf_pca.sv
dv/unit/buf/tb_buf_progress.sv
dv/unit/buf/tb_buf_stream.sv
dv/unit/buf/tb_buf_setup.sv
dv/unit/buf/tb_buf_rewrite.sv
dv/unit/buf/tb_buf_lower.sv
dv/unit/buf/tb_buf_commit.sv
formal/hu_buf_queue_chk.sv
formal/hu_buf_queue_bind.sv
dv/unit/buf/tb_buf_reuse.sv
