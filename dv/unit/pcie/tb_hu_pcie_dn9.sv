// PCIe adapter testbench on device adapter 9, a Downstream adapter
module tb_hu_pcie_dn9;

  tb_hu_pcie #(
      .Build(hu_build_pkg::BuildDevice),
      .Adp  (9)
  ) u_tb ();

endmodule
