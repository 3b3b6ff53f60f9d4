// Counters space of one adapter: eight error counters and eight counter
// sets, 32-bit and saturating. A write of any value clears a counter, and an
// increment in the same cycle is kept on top of the clear. Each counter keeps
// a registered flag that its bits 31:2 are all ones, so saturation never
// waits for a 30-bit compare.
module hu_cfg_cnt
  import hu_pkg::*;
  import hu_own_pkg::*;
#(
    parameter bit Present = 1'b1
) (
    input logic clk,
    input logic rst,
    input logic upstream_loss,

    input logic     [NumErrCnt-1:0] err_inc  [3],
    input logic                     set_valid[3],
    input logic     [         10:0] set_id   [3],
    input cnt_set_e                 set_kind [3],

    input  logic        wr_valid,
    input  logic [ 5:0] wr_addr,
    input  logic [ 5:0] rd_addr,
    output logic [31:0] rd_data
);

  localparam int unsigned SetKinds = 3;
  localparam int unsigned Sources = 3;

  localparam int unsigned Bytes = 4;

  // Add a step of 0 to 3 with saturation. The step is decoded from other
  // units' registers and arrives late, so it only adds into bits 1:0 and
  // picks the incremented upper bits. We build that increment byte by byte,
  // each byte carrying in when the bits below it are all ones, because
  // synthesis flattened a 30-bit carry lookahead into one ripple chain.
  // top_ones is the registered flag for value[31:2] all ones.
  function automatic logic [31:0] sat_add(input logic [31:0] value, input logic [1:0] step,
                                          input logic top_ones);
    logic [      2:0] low;
    logic [     31:2] high;
    logic [Bytes-1:0] ones;
    logic             carry;
    ones[0] = &value[7:2];
    for (int b = 1; b < Bytes; b++) ones[b] = &value[8*b+:8];
    high      = value[31:2];
    high[7:2] = value[7:2] + 6'd1;
    carry     = ones[0];
    for (int b = 1; b < Bytes; b++) begin
      if (carry) high[8*b+:8] = value[8*b+:8] + 8'd1;
      carry = carry && ones[b];
    end
    low = 3'(value[1:0]) + 3'(step);
    if (!low[2]) return {value[31:2], low[1:0]};
    if (top_ones) return 32'hFFFF_FFFF;
    return {high, low[1:0]};
  endfunction

  // The flag after sat_add. A carry out of bits 1:0 sets it when bits 31:2
  // were one short of all ones, and the compare for that runs beside the add.
  function automatic logic next_top_ones(input logic [31:0] value, input logic [1:0] step,
                                         input logic top_ones);
    logic carry;
    carry = (3'(value[1:0]) + 3'(step)) > 3'd3;
    if (!carry || top_ones) return top_ones;
    return (&value[31:3]) && !value[2];
  endfunction

  if (Present) begin : g_counters
    logic [NumErrCnt-1:0] err_inc_q[Sources];
    logic set_valid_q[Sources];
    logic [10:0] set_id_q[Sources];
    cnt_set_e set_kind_q[Sources];
    logic [31:0] err_q[NumErrCnt];
    logic [31:0] set_q[CntSets][SetKinds];
    logic err_top_q[NumErrCnt];
    logic set_top_q[CntSets][SetKinds];
    logic [1:0] err_step[NumErrCnt];
    logic [1:0] set_step[CntSets][SetKinds];

    // The events are registered here, a cycle of count latency, because some
    // sources decode them combinationally from their own pointers and the
    // saturating add behind them leaves no room for that.
    always_ff @(posedge clk) begin
      if (rst || upstream_loss) begin
        for (int s = 0; s < Sources; s++) begin
          err_inc_q[s] <= '0;
          set_valid_q[s] <= 1'b0;
          set_id_q[s] <= '0;
          set_kind_q[s] <= SetPackets;
        end
      end else begin
        for (int s = 0; s < Sources; s++) begin
          err_inc_q[s] <= err_inc[s];
          set_valid_q[s] <= set_valid[s];
          set_id_q[s] <= set_id[s];
          set_kind_q[s] <= set_kind[s];
        end
      end
    end

    // Increments per counter, up to one from each source
    always_comb begin
      for (int e = 0; e < NumErrCnt; e++) begin
        err_step[e] = 2'd0;
        for (int s = 0; s < Sources; s++) err_step[e] = err_step[e] + 2'(err_inc_q[s][e]);
      end
      for (int n = 0; n < CntSets; n++) begin
        for (int k = 0; k < SetKinds; k++) begin
          set_step[n][k] = 2'd0;
          for (int s = 0; s < Sources; s++) begin
            if (set_valid_q[s] && (set_id_q[s] == 11'(n)) && (set_kind_q[s] == cnt_set_e'(k)))
              set_step[n][k] = set_step[n][k] + 2'd1;
          end
        end
      end
    end

    always_ff @(posedge clk) begin
      if (rst || upstream_loss) begin
        for (int e = 0; e < NumErrCnt; e++) begin
          err_q[e] <= '0;
          err_top_q[e] <= 1'b0;
        end
      end else begin
        for (int e = 0; e < NumErrCnt; e++) begin
          if (wr_valid && (wr_addr == 6'(e))) begin
            err_q[e] <= 32'(err_step[e]);
            err_top_q[e] <= 1'b0;
          end else begin
            err_q[e] <= sat_add(err_q[e], err_step[e], err_top_q[e]);
            err_top_q[e] <= next_top_ones(err_q[e], err_step[e], err_top_q[e]);
          end
        end
      end
    end

    always_ff @(posedge clk) begin
      if (rst || upstream_loss) begin
        for (int n = 0; n < CntSets; n++) begin
          for (int k = 0; k < SetKinds; k++) begin
            set_q[n][k] <= '0;
            set_top_q[n][k] <= 1'b0;
          end
        end
      end else begin
        for (int n = 0; n < CntSets; n++) begin
          for (int k = 0; k < SetKinds; k++) begin
            if (wr_valid && (wr_addr == 6'(int'(CntErrDws) + CntSetDws * n + k))) begin
              set_q[n][k] <= 32'(set_step[n][k]);
              set_top_q[n][k] <= 1'b0;
            end else begin
              set_q[n][k] <= sat_add(set_q[n][k], set_step[n][k], set_top_q[n][k]);
              set_top_q[n][k] <= next_top_ones(set_q[n][k], set_step[n][k], set_top_q[n][k]);
            end
          end
        end
      end
    end

    // Read mux: error counters, then four DWs per set with the last one zero
    always_ff @(posedge clk) begin
      rd_data <= '0;
      for (int e = 0; e < NumErrCnt; e++) begin
        if (rd_addr == 6'(e)) rd_data <= err_q[e];
      end
      for (int n = 0; n < CntSets; n++) begin
        for (int k = 0; k < SetKinds; k++) begin
          if (rd_addr == 6'(int'(CntErrDws) + CntSetDws * n + k)) rd_data <= set_q[n][k];
        end
      end
    end
  end else begin : g_absent
    logic unused_inputs;

    assign unused_inputs = ^{
        wr_valid, wr_addr, rd_addr, clk, rst, upstream_loss,
        err_inc[0], err_inc[1], err_inc[2], set_valid[0], set_valid[1], set_valid[2],
        set_id[0], set_id[1], set_id[2], set_kind[0], set_kind[1], set_kind[2]
    };
    assign rd_data = '0;
  end

endmodule
