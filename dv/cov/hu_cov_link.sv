// Link states and Hot Plug Events of one USB4 port
module hu_cov_link
  import hu_own_pkg::*;
(
    input logic        clk,
    input logic        rst,
    input lane_state_e state,
    input logic        plug,
    input logic        unplug,
    input logic        dhp,
    input logic        upstream,
    input logic        queue_cancel,
    input logic        upstream_loss
);

  c_down_to_up :
  cover property (@(posedge clk) disable iff (rst) state == LsDown ##1 state == LsUp);

  c_up_to_recovery :
  cover property (@(posedge clk) disable iff (rst) state == LsUp ##1 state == LsRecovery);

  c_recovery_to_up :
  cover property (@(posedge clk) disable iff (rst) state == LsRecovery ##1 state == LsUp);

  c_recovery_to_down :
  cover property (@(posedge clk) disable iff (rst) state == LsRecovery ##1 state == LsDown);

  c_up_to_down :
  cover property (@(posedge clk) disable iff (rst) state == LsUp ##1 state == LsDown);

  covergroup cg_hot_plug with function sample (bit valid, bit unplug, bit dhp);
    cp_event: coverpoint unplug iff (valid) {bins plug = {0}; bins unplug = {1};}
    cp_dhp: coverpoint dhp iff (valid) {bins reported = {0}; bins disabled = {1};}
    x_event_dhp: cross cp_event, cp_dhp iff (valid);
  endgroup

  cg_hot_plug cover_hot_plug = new();

  // Sample every cycle with a valid flag. Verilator leaves garbage counts in a
  // covergroup whose sample call folds away in one instance (the upstream port).
  always @(posedge clk) begin
    cover_hot_plug.sample(!rst && !upstream && (plug || unplug), unplug, dhp);
  end

  c_event_queue_full :
  cover property (@(posedge clk) disable iff (rst) queue_cancel);

  c_upstream_loss :
  cover property (@(posedge clk) disable iff (rst) upstream_loss);

endmodule
