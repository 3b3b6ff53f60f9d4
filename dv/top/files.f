-f rtl/host.f
rtl/top/hu_device_router.sv
-f rtl/macros.f
-f rtl/chk.f
dv/ref/hu_ref_pkg.sv
+incdir+dv/top
dv/top/hu_tb_lane.sv
dv/top/hu_tb_u3.sv
dv/top/hu_tb_axi_mem.sv
dv/top/hu_tb_cm.sv
dv/top/hu_tb_host.sv
