// Reference start flag with the product's update rule, bound into the M105
// mutant. The two may differ only while the close beat of a cut packet waits
// with the packet open in the rotator, where the flag is not read.
module hu_pcie_seg_m105_ref (
    input logic clk,
    input logic rst,
    input logic close_now,
    input logic head_pop,
    input logic keep,
    input logic start,
    input logic in_pkt,
    input logic f_valid,
    input logic f_sop,
    input logic f_end,
    input logic r_open,
    input logic r_done_in
);

  logic f_sop_ref;
  logic started = 1'b0;

  always_ff @(posedge clk) begin
    started <= 1'b1;
    if (close_now) f_sop_ref <= 1'b0;
    else if (head_pop && keep) f_sop_ref <= start;
  end

  always_comb if (!started) assume (rst);

  // Wherever the rotator reads the flag
  always_comb if (started && f_valid && !r_open) assert (f_sop == f_sop_ref);

  // Induction helpers
  always_comb if (started && in_pkt) assert (!f_end);
  always_comb if (started && in_pkt && !(f_valid && f_sop_ref)) assert (r_open && !r_done_in);
  always_comb if (started && f_valid && f_sop != f_sop_ref) assert (r_open && !r_done_in && f_end);

endmodule

bind hu_pcie_seg hu_pcie_seg_m105_ref u_ref (
    .clk        (clk),
    .rst        (rst),
    .close_now  (close_now),
    .head_pop   (head_pop),
    .keep       (keep),
    .start      (start),
    .in_pkt     (in_pkt),
    .f_valid    (f_valid),
    .f_sop      (f_sop),
    .f_end      (f_end),
    .r_open     (r_open),
    .r_done_in  (r_done_in)
);
