+incdir+dv/unit/pcie
rtl/pkg/hu_pkg.sv
rtl/pkg/hu_own_pkg.sv
rtl/pkg/hu_build_pkg.sv
rtl/if/hu_pcie_if.sv
rtl/if/hu_lookup_if.sv
rtl/if/hu_enq_if.sv
rtl/if/hu_egr_if.sv
rtl/if/hu_cnt_if.sv
rtl/common/hu_fifo.sv
rtl/common/hu_head_merge.sv
rtl/pcie/hu_pcie_seg.sv
rtl/pcie/hu_pcie_send.sv
rtl/pcie/hu_pcie_rx.sv
rtl/pcie/hu_pcie.sv
rtl/chk/hu_pcie_chk.sv
rtl/chk/hu_pcie_bind.sv
dv/ref/hu_pcie_ref_pkg.sv
dv/unit/pcie/tb_hu_pcie.sv
dv/unit/pcie/tb_hu_pcie_up.sv
dv/unit/pcie/tb_hu_pcie_dn9.sv
dv/unit/pcie/tb_hu_pcie_pair.sv
