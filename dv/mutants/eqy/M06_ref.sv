// Reference Segment Open register with the product's update rule, bound into
// the mutant. While a data packet is open the two must agree, and abort, the
// register's only reader, needs an open data packet.
module hu_usb3_rsm_m06_ref (
    input logic clk,
    input logic rst,
    input logic clear,
    input logic abort,
    input logic step,
    input logic head_eop,
    input logic in_data_pkt,
    input logic seg_open
);

  logic seg_open_ref;
  logic started = 1'b0;

  always_ff @(posedge clk) begin
    started <= 1'b1;
    if (rst || clear) seg_open_ref <= 1'b0;
    else if (abort) seg_open_ref <= 1'b0;
    else if (step) seg_open_ref <= !head_eop;
  end

  always_comb if (!started) assume (rst);
  always_comb if (started && in_data_pkt) assert (seg_open == seg_open_ref);
  always_comb if (abort) assert (in_data_pkt);

endmodule

bind hu_usb3_rsm hu_usb3_rsm_m06_ref u_ref (
    .clk        (clk),
    .rst        (rst),
    .clear      (clear),
    .abort      (abort),
    .step       (step),
    .head_eop   (head.eop),
    .in_data_pkt(in_data_pkt),
    .seg_open   (seg_open)
);
