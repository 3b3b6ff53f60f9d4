// Error counters and counter-set events of the packet buffer. An overflow
// drop and a poisoned discard can fall in one cycle; the discard then waits
// in a per-set count and goes out in the next cycle without a drop. A no-path
// drop and a walker free in one cycle are counted the same way, the second
// one waiting in a backlog for a cycle with neither.
module hu_buf_cnt (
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

    hu_cnt_if.src cnt
);

  import hu_own_pkg::*;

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

  always_ff @(posedge clk) begin
    if (rst || clear) begin
      for (int n = 0; n < CntSets; n++) owed[n] <= '0;
    end else begin
      for (int n = 0; n < CntSets; n++) begin
        logic add;
        logic take;
        add = discard_counted && overflow_counted && (discard_set == 3'(n)) && (owed[n] != OwedMax);
        take = !overflow_counted && !discard_counted && (owed_any != '0) && (owed_pick == 3'(n));
        owed[n] <= owed[n] + 8'(add) - 8'(take);
      end
    end
  end

  // The backlog saturates at 255. It grows only in a cycle with both a
  // no-path drop and a walker free, so it takes 255 more such cycles than
  // quiet ones before a count is lost.
  always_ff @(posedge clk) begin
    if (rst || clear) begin
      nopath_owed <= '0;
    end else if (nopath_drop && nopath_walk) begin
      if (nopath_owed != OwedMax) nopath_owed <= nopath_owed + 8'd1;
    end else if (!nopath_drop && !nopath_walk && (nopath_owed != '0)) begin
      nopath_owed <= nopath_owed - 8'd1;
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
