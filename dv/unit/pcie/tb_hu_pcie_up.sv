// PCIe adapter testbench on device adapter 8, the Upstream adapter
module tb_hu_pcie_up;

  tb_hu_pcie #(
      .Build(hu_build_pkg::BuildDevice),
      .Adp  (8)
  ) u_tb ();

endmodule
