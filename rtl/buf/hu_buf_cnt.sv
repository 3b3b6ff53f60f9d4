// Error counters and counter-set events of the packet buffer. An overflow
// drop and a poisoned discard can fall in one cycle; the discard then waits
// in a per-set count and goes out in the next cycle without a drop. A no-path
// drop and a walker free in one cycle are counted the same way, the second
// one waiting in a backlog for a cycle with neither. A full backlog holds off
// the walker or the discard that would add to it, so no count is lost.
module hu_buf_cnt
  import hu_own_pkg::*;
(
    input logic       clk,
    input logic       rst,
    input logic       clear,
    input logic       overflow,
    input logic       overflow_counted,
    input logic [2:0] overflow_set,
    input logic       nopath_drop,
    input logic       nopath_walk,
    input logic       discard,
    input logic       discard_counted,
    input logic [2:0] discard_set,

    output logic               nopath_full,
    output logic [CntSets-1:0] owed_full,

    hu_cnt_if.src cnt
);

  localparam logic [7:0] OwedMax = 8'hFF;

  logic [        7:0] owed        [CntSets];
  logic [CntSets-1:0] owed_any;
  logic [        2:0] owed_pick;
  logic               discard_now;
  logic [        7:0] nopath_owed;

  always_comb begin
    owed_pick = '0;
    for (int n = CntSets - 1; n >= 0; n--) begin
      owed_any[n] = (owed[n] != '0);
      if (owed_any[n]) owed_pick = 3'(n);
    end
  end

  assign discard_now = discard_counted && !overflow_counted;

  // The counts arrive late in the cycle, so each backlog's change is
  // registered and applied in the next cycle. owed is that sum and always
  // up to date.
  logic [        7:0] owed_base [CntSets];
  logic [CntSets-1:0] owed_add;
  logic [CntSets-1:0] owed_take;

  always_comb begin
    for (int n = 0; n < CntSets; n++) begin
      owed[n] = owed_base[n] + 8'(owed_add[n]) - 8'(owed_take[n]);
      owed_full[n] = (owed[n] == OwedMax);
    end
  end

  always_ff @(posedge clk) begin
    if (rst || clear) begin
      for (int n = 0; n < CntSets; n++) owed_base[n] <= '0;
      owed_add  <= '0;
      owed_take <= '0;
    end else begin
      for (int n = 0; n < CntSets; n++) begin
        owed_base[n] <= owed[n];
        owed_add[n] <= discard_counted && overflow_counted && (discard_set == 3'(n)) &&
            (owed[n] != OwedMax);
        owed_take[n] <= !overflow_counted && !discard_counted && (owed_any != '0) &&
            (owed_pick == 3'(n));
      end
    end
  end

  logic [7:0] nopath_base;
  logic       nopath_add;
  logic       nopath_take;

  assign nopath_owed = nopath_base + 8'(nopath_add) - 8'(nopath_take);
  assign nopath_full = (nopath_owed == OwedMax);

  always_ff @(posedge clk) begin
    if (rst || clear) begin
      nopath_base <= '0;
      nopath_add  <= 1'b0;
      nopath_take <= 1'b0;
    end else begin
      nopath_base <= nopath_owed;
      nopath_add  <= nopath_drop && nopath_walk && (nopath_owed != OwedMax);
      nopath_take <= !nopath_drop && !nopath_walk && (nopath_owed != '0);
    end
  end

  always_ff @(posedge clk) begin
    if (rst || clear) begin
      cnt.err_inc   <= '0;
      cnt.set_valid <= 1'b0;
    end else begin
      cnt.err_inc <= '0;
      cnt.err_inc[ErrOverflow] <= overflow;
      cnt.err_inc[ErrNoPath] <= nopath_drop || nopath_walk || (nopath_owed != '0);
      cnt.err_inc[ErrPoisoned] <= discard;
      cnt.set_valid <= overflow_counted || discard_counted || (owed_any != '0);
    end
  end

  logic [2:0] set_pick;

  assign set_pick = overflow_counted ? overflow_set : discard_now ? discard_set : owed_pick;

  always_ff @(posedge clk) begin
    cnt.set_id   <= 11'(set_pick);
    cnt.set_kind <= overflow_counted ? SetDrops : SetPoisoned;
  end

endmodule
