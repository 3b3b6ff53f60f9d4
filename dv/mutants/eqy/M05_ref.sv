// Reference select and pick registers with the product's reset rule, bound
// into the mutant, whose registers keep running through a reset or clear
// that is not both. The mutant must either agree with the reference on every
// field its readers use (the level, group and mask only while s_valid, the
// one-hot pick only while k_valid), or be one cycle out of reset with lv
// cleared, in which case nothing is picked and lvk is empty in both.
module hu_xbar_sched_m05_ref #(
    parameter int unsigned Flows = 2,
    parameter int unsigned FlowBits = 1,
    parameter int unsigned Levels = 8,
    parameter int unsigned LevelBits = 3,
    parameter int unsigned GroupBits = 1,
    parameter int unsigned GroupW = 2
) (
    input logic                 clk,
    input logic                 rst,
    input logic                 clear,
    input logic                 s_valid,
    input logic [LevelBits-1:0] s_level,
    input logic [GroupBits-1:0] s_group,
    input logic [   GroupW-1:0] s_mask,
    input logic                 k_valid,
    input logic [    Flows-1:0] k_onehot,
    input logic [    Flows-1:0] lv       [Levels],
    input logic                 sel_found,
    input logic [LevelBits-1:0] sel_level,
    input logic [GroupBits-1:0] sel_group,
    input logic [   GroupW-1:0] sel_mask,
    input logic                 p_found,
    input logic                 p_ok,
    input logic                 p_commit,
    input logic                 p_last,
    input logic [ FlowBits-1:0] p_flow
);

  logic s_valid_ref;
  logic [LevelBits-1:0] s_level_ref;
  logic [GroupBits-1:0] s_group_ref;
  logic [GroupW-1:0] s_mask_ref;
  logic k_valid_ref;
  logic [Flows-1:0] k_onehot_ref;
  logic started = 1'b0;

  always_ff @(posedge clk) begin
    started <= 1'b1;
    if (rst || clear) begin
      s_valid_ref  <= 1'b0;
      s_level_ref  <= '0;
      s_group_ref  <= '0;
      s_mask_ref   <= '0;
      k_valid_ref  <= 1'b0;
      k_onehot_ref <= '0;
    end else begin
      s_valid_ref  <= !s_valid_ref && sel_found;
      s_level_ref  <= sel_level;
      s_group_ref  <= sel_group;
      s_mask_ref   <= sel_mask;
      k_valid_ref  <= s_valid_ref && p_found && p_ok && p_last;
      k_onehot_ref <= Flows'(1) << p_flow;
    end
  end

  logic lv_empty;
  logic same;
  logic settling;

  always_comb begin
    lv_empty = 1'b1;
    for (int p = 0; p < Levels; p++) lv_empty &= (lv[p] == '0);
    same = (s_valid == s_valid_ref) && (k_valid == k_valid_ref) &&
        (!s_valid || ((s_level == s_level_ref) && (s_group == s_group_ref) &&
                      (s_mask == s_mask_ref))) &&
        (!k_valid || (k_onehot == k_onehot_ref));
    settling = lv_empty && !s_valid_ref && !k_valid_ref;
  end

  always_comb if (!started) assume (rst);
  always_comb if (started) assert (same || settling);
  always_comb if (started && settling) assert (!p_commit && !sel_found);

endmodule

bind hu_xbar_sched hu_xbar_sched_m05_ref #(
    .Flows    (Flows),
    .FlowBits (FlowBits),
    .Levels   (Levels),
    .LevelBits(LevelBits),
    .GroupBits(GroupBits),
    .GroupW   (GroupW)
) u_ref (
    .clk      (clk),
    .rst      (rst),
    .clear    (clear),
    .s_valid  (s_valid),
    .s_level  (s_level),
    .s_group  (s_group),
    .s_mask   (s_mask),
    .k_valid  (k_valid),
    .k_onehot (k_onehot),
    .lv       (lv),
    .sel_found(sel_found),
    .sel_level(sel_level),
    .sel_group(sel_group),
    .sel_mask (sel_mask),
    .p_found  (p_found),
    .p_ok     (p_ok),
    .p_commit (p_commit),
    .p_last   (p_last),
    .p_flow   (p_flow)
);
