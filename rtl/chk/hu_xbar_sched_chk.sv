// Decision pacing, packet counts and room of one crossbar egress scheduler
module hu_xbar_sched_chk #(
    parameter int unsigned Flows = 128,
    parameter int unsigned FlowBits = 7,
    parameter int unsigned CountBits = 8,
    parameter int unsigned RoomBits = 7,
    parameter int unsigned RoomInit = 32,
    parameter int unsigned NumSlots = 4,
    parameter int unsigned BackBits = 3
) (
    input logic clk,
    input logic rst,
    input logic clear,

    input logic                 p_commit,
    input logic [ FlowBits-1:0] p_flow,
    input logic [    Flows-1:0] cnt_nz,
    input logic [    Flows-1:0] ev_hit,
    input logic [CountBits-1:0] count       [Flows],
    input logic [ RoomBits-1:0] room,
    input logic                 discard,
    input logic                 hold,
    input logic [ NumSlots-1:0] sl_busy,
    input logic [ NumSlots-1:0] sl_done,
    input logic [ NumSlots-1:0] res_valid,
    input logic                 debit_valid,
    input logic [ FlowBits-1:0] debit_flow,
    input logic                 refund_valid,
    input logic [ FlowBits-1:0] refund_flow,
    input logic                 settle_valid,
    input logic [ FlowBits-1:0] settle_flow,
    input logic                 req_valid,
    input logic                 k_valid,
    input logic [    Flows-1:0] k_onehot,
    input logic                 p_spent,
    input logic                 s_valid,
    input logic [    Flows-1:0] s_picked,
    input logic                 fast,
    input logic [    Flows-1:0] fast_flows,
    input logic [    Flows-1:0] elig,
    input logic [ BackBits-1:0] turn_back   [Flows]
);

  // A disable reads current values, and the registered clear has already
  // fallen at the edge that closes its cycle, so a copy of it masks the
  // cycle whose values that edge samples. A reset is not masked that way,
  // so the properties that look ahead carry the sampled reset in their
  // antecedent.
  logic clear_d;
  logic off;

  always_ff @(posedge clk) clear_d <= !rst && clear;

  assign off = rst || clear || clear_d;

  localparam int unsigned MaxBeats = 8;

  // Counts never go below zero or wrap
  a_count_positive :
  assert property (@(posedge clk) disable iff (off) p_commit |-> cnt_nz[p_flow]);

  for (genvar f = 0; f < Flows; f++) begin : g_flow
    a_count_no_wrap :
    assert property (@(posedge clk) disable iff (off) ev_hit[f] |-> count[f] != {CountBits{1'b1}});

    // Each turn given back stands for a request that was in a slot
    a_turn_back_bounded :
    assert property (@(posedge clk) disable iff (off) turn_back[f] <= BackBits'(NumSlots));
  end

  // At most one decision every two cycles
  a_decision_pace :
  assert property (@(posedge clk) disable iff (off) p_commit |=> !p_commit);

  // A decision reserves a maximum packet it has room for
  a_room_reserved :
  assert property (@(posedge clk) disable iff (off)
      p_commit && !discard |-> room >= RoomBits'(MaxBeats));

  a_room_bounded :
  assert property (@(posedge clk) disable iff (off) room <= RoomBits'(RoomInit));

  a_hold_stops :
  assert property (@(posedge clk) disable iff (off) hold && !discard |-> !p_commit);

  a_slot_free :
  assert property (@(posedge clk) disable iff (off) p_commit |-> !(&sl_busy));

  // No credit is moved while discarding
  a_no_debit_discarding :
  assert property (@(posedge clk) disable iff (off) p_commit && discard |=> !debit_valid);

  // Every answer belongs to a request still waiting in its slot
  for (genvar s = 0; s < NumSlots; s++) begin : g_slot
    a_answer_awaited :
    assert property (@(posedge clk) disable iff (off) res_valid[s] |-> sl_busy[s] && !sl_done[s]);
  end

  // Debits in flight per flow, settled by a grant or a refund
  int owed[Flows];

  always_ff @(posedge clk) begin
    if (rst || clear) begin
      for (int f = 0; f < Flows; f++) owed[f] <= 0;
    end else begin
      for (int f = 0; f < Flows; f++) begin
        owed[f] <= owed[f] + int'(debit_valid && (debit_flow == FlowBits'(f))) -
            int'(refund_valid && (refund_flow == FlowBits'(f))) -
            int'(settle_valid && (settle_flow == FlowBits'(f)));
      end
    end
  end

  a_refund_debited :
  assert property (@(posedge clk) disable iff (off) refund_valid |-> owed[refund_flow] > 0);

  a_settle_debited :
  assert property (@(posedge clk) disable iff (off) settle_valid |-> owed[settle_flow] > 0);

  a_owed_bounded :
  assert property (@(posedge clk) disable iff (off)
      debit_valid |-> owed[debit_flow] < int'(NumSlots));

  // The select reads the kill vector without k_valid
  a_kill_onehot :
  assert property (@(posedge clk) disable iff (off) k_valid |-> $onehot(k_onehot));

  a_kill_idle :
  assert property (@(posedge clk) disable iff (off) !k_valid |-> k_onehot == '0);

  // A pick that took the last usable credit of its flow keeps that flow out
  // of the next pick, which the select made from a vector sampled before
  // the debit
  a_spent_not_repicked :
  assert property (@(posedge clk) disable iff (off)
      !rst && p_commit && p_spent && !discard |-> ##2 !s_valid || !s_picked[$past(
      p_flow, 2
  )]);

  // The select is skipped only when it could pick one flow alone, and that
  // flow is the pick of the next cycle
  a_fast_alone :
  assert property (@(posedge clk) disable iff (off) fast |-> $onehot(
      fast_flows
  ) && (elig == fast_flows));

  a_fast_picked :
  assert property (@(posedge clk) disable iff (off) !rst && fast |=> s_valid && (s_picked == $past(
      fast_flows
  )));

  a_idle_in_reset :
  assert property (@(posedge clk) rst |=> !(debit_valid || refund_valid || req_valid));

endmodule
