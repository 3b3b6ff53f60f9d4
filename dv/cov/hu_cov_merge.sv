// Packets of both forms through a head DW merge
module hu_cov_merge (
    input logic clk,
    input logic rst,
    input logic start,
    input logic head_valid,
    input logic spill
);

  c_head_moved :
  cover property (@(posedge clk) disable iff (rst) start && head_valid);

  c_plain_passed :
  cover property (@(posedge clk) disable iff (rst) start && !head_valid);

  c_spill_beat :
  cover property (@(posedge clk) disable iff (rst) spill);

endmodule
