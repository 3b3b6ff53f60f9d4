// Testbench tops, one per store mode
module tb_buf_lane;
  tb_buf #(
      .Build(hu_build_pkg::BuildHost),
      .Adp  (1)
  ) u_tb ();
endmodule

module tb_buf_proto;
  tb_buf #(
      .Build(hu_build_pkg::BuildHost),
      .Adp  (6)
  ) u_tb ();
endmodule

module tb_buf_ctl;
  tb_buf #(
      .Build(hu_build_pkg::BuildHost),
      .Adp  (0)
  ) u_tb ();
endmodule
