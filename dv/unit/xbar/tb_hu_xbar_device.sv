// Crossbar testbench on the device build
module tb_hu_xbar_device;

  tb_hu_xbar #(.Build(hu_build_pkg::BuildDevice)) u_tb ();

endmodule
