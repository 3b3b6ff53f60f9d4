// Router state checks of a top: Sleep entry and the clear after upstream loss
module hu_top_state_chk #(
    parameter int unsigned NumP = 3,
    parameter bit HasUpstream = 1'b1,
    parameter bit CheckCredits = 1'b1
) (
    input logic clk,
    input logic rst,
    input logic upstream_up,
    input logic sleep_ready,
    input logic sleep_idle,
    input logic stores_clear,
    input logic [NumP-1:0] credits_clear
);

  localparam int unsigned LossBudget = 300;
  localparam int unsigned SleepLatency = 2;

  // Since the upstream link went down, every path invalid and every store
  // empty in some cycle, and each lane egress at its link-down credit values
  // in some cycle. The partners of the lanes answer at their own times, so
  // the cycles need not be the same.
  logic stores_seen_q;
  logic [NumP-1:0] credits_seen_q;
  logic stores_seen;
  logic [NumP-1:0] credits_seen;
  logic disconnect_clear;

  assign stores_seen = stores_clear || stores_seen_q;
  assign credits_seen = credits_clear | credits_seen_q;
  assign disconnect_clear = !upstream_up && stores_seen && (&credits_seen);

  always_ff @(posedge clk) begin
    if (rst || upstream_up) begin
      stores_seen_q  <= 1'b0;
      credits_seen_q <= '0;
    end else begin
      stores_seen_q  <= stores_seen;
      credits_seen_q <= credits_seen;
    end
  end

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
      for (genvar p = 0; p < NumP; p++) begin : g_egress
        a_loss_clear :
        assert property (@(posedge clk) disable iff (rst) $fell(
            upstream_up
        ) |-> ##[0:LossBudget] credits_clear[p]);
      end
    end
  end

endmodule
