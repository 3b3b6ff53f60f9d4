// Counter-set monitor for the lane egress testbench. Counter sets count at
// the ingress only, so the egress must never raise a set event.
module tb_hu_lane_tx_sets (
    input logic clk,
    input logic rst,
    input logic set_valid
);

  int unsigned cycles = 0;
  int unsigned events = 0;

  always @(posedge clk) begin
    if (!rst) begin
      cycles <= cycles + 1;
      if (set_valid) begin
        events <= events + 1;
        $error("lane egress raised a counter-set event at cycle %0d", cycles);
      end
    end
  end

  final $display("counter-set monitor: %0d cycles checked, %0d set events", cycles, events);

endmodule

bind tb_hu_lane_tx tb_hu_lane_tx_sets u_sets (
    .clk      (clk),
    .rst      (rst),
    .set_valid(cnt.set_valid)
);
