rtl/pkg/hu_pkg.sv
rtl/pkg/hu_own_pkg.sv
rtl/pkg/hu_build_pkg.sv
rtl/if/hu_u3_if.sv
rtl/if/hu_lookup_if.sv
rtl/if/hu_enq_if.sv
rtl/if/hu_egr_if.sv
rtl/if/hu_cnt_if.sv
rtl/common/hu_fifo.sv
rtl/common/hu_head_merge.sv
rtl/common/hu_ram_1r1w.sv
rtl/common/macro_models/fakeregfile_128x64.sv
rtl/usb3/hu_usb3_seg.sv
rtl/usb3/hu_usb3_rsm.sv
rtl/usb3/hu_usb3.sv
rtl/chk/hu_usb3_chk.sv
rtl/chk/hu_usb3_bind.sv
rtl/chk/hu_head_merge_chk.sv
rtl/chk/hu_head_merge_bind.sv
dv/unit/usb3/tb_hu_usb3.sv
dv/unit/usb3/tb_hu_usb3_reset.sv
