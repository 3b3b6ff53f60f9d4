// Router state checks of a top: Sleep entry and the clear after upstream loss
module hu_top_state_chk #(
    parameter bit HasUpstream  = 1'b1,
    parameter bit CheckCredits = 1'b1
) (
    input logic clk,
    input logic rst,
    input logic upstream_up,
    input logic sleep_ready,
    input logic sleep_idle,
    input logic stores_clear,
    input logic credits_clear
);

  localparam int unsigned LossBudget = 300;
  localparam int unsigned SleepLatency = 2;

  // Every path invalid, every store, output buffer and USB3 store empty and
  // every credit counter at its link-down value
  logic disconnect_clear;

  assign disconnect_clear = stores_clear && credits_clear;

  // Sleep Ready rises only after the stores were idle
  a_sleep_after_idle :
  assert property (@(posedge clk) disable iff (rst) $rose(
      sleep_ready
  ) |-> $past(
      sleep_idle, SleepLatency
  ));

  if (HasUpstream) begin : g_loss
    a_loss_stores :
    assert property (@(posedge clk) disable iff (rst) $fell(
        upstream_up
    ) |-> ##[0:LossBudget] stores_clear);

    if (CheckCredits) begin : g_credits
      a_loss_clear :
      assert property (@(posedge clk) disable iff (rst) $fell(
          upstream_up
      ) |-> ##[0:LossBudget] disconnect_clear);
    end
  end

endmodule
