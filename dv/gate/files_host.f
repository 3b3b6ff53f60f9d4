+define+HU_GATE_NETLIST
dv/ref/hu_ref_pkg.sv
dv/ref/hu_pcie_ref_pkg.sv
+incdir+dv/top
dv/top/hu_tb_lane.sv
dv/top/hu_tb_u3.sv
dv/top/hu_tb_pcie.sv
dv/top/hu_tb_axi_mem.sv
dv/top/hu_tb_cm.sv
dv/top/hu_tb_host.sv
dv/gate/hu_gate_reset_tb.sv
dv/gate/hu_gate_state_stub.sv
dv/gate/hu_gate_host_bind.sv
-f rtl/macros.f
