// Response builder of the control unit. The response is written one DW per
// cycle into a small store (own route, DW3 echo, read data, then the CRC),
// with the CRC stepped over each DW as it is written. It then leaves as
// whole beats, the bytes past its length zeroed.
module hu_ctl_resp
  import hu_pkg::*;
  import hu_own_pkg::*;
#(
    parameter logic [31:0][2*32-1:0] StepRows = '0
) (
    input logic clk,

    input logic start,
    input logic prep,
    input logic [1:0] prep_idx,
    input route_t topo_id,
    input logic [31:0] dw3,
    input logic read_phase,
    input logic read_valid,
    input logic [31:0] read_data,
    input logic finish,
    input logic take,

    output beat_t data,
    output logic  sop,
    output logic  eop,
    output len_t  len
);

  localparam int unsigned DwBits = 32;
  localparam int unsigned RespDws = MaxIntBeats * BeatDws;

  logic [31:0] resp_mem[RespDws];
  logic [6:0] wptr_q;
  logic [31:0] resp_crc_q;
  logic append;
  logic [31:0] append_dw;
  beatcnt_t emit_idx_q;
  beatcnt_t emit_beats;

  // DW to append

  always_comb begin
    append = 1'b0;
    append_dw = '0;
    if (prep) begin
      append = 1'b1;
      unique case (prep_idx)
        2'd0: append_dw = {8'h00, topo_id[55:32]};
        2'd1: append_dw = topo_id[31:0];
        default: append_dw = dw3;
      endcase
    end else if (read_phase) begin
      append = read_valid;
      append_dw = read_data;
    end else if (finish) begin
      append = 1'b1;
      append_dw = resp_crc_q ^ Crc32XorOut;
    end
  end

  // Store and running CRC

  always_ff @(posedge clk) begin
    if (start) begin
      wptr_q <= '0;
      resp_crc_q <= Crc32Init;
    end else if (append) begin
      wptr_q <= wptr_q + 1'b1;
      for (int i = 0; i < 32; i++) resp_crc_q[i] <= ^(StepRows[i] &{resp_crc_q, append_dw});
    end
  end

  always_ff @(posedge clk) begin
    if (append) resp_mem[wptr_q[5:0]] <= append_dw;
  end

  // Beats out

  assign emit_beats = beatcnt_t'((wptr_q + 7'd7) >> 3);

  always_comb begin
    for (int j = 0; j < BeatDws; j++) begin
      if ((7'(emit_idx_q) * 7'(BeatDws) + 7'(j)) < wptr_q)
        data[DwBits*j+:DwBits] = resp_mem[6'(emit_idx_q)*6'(BeatDws)+6'(j)];
      else data[DwBits*j+:DwBits] = '0;
    end
  end

  always_ff @(posedge clk) begin
    if (finish) emit_idx_q <= '0;
    else if (take) emit_idx_q <= emit_idx_q + 1'b1;
  end

  assign sop = (emit_idx_q == '0);
  assign eop = (emit_idx_q == emit_beats - 1'b1);
  assign len = len_t'({wptr_q, 2'b00});

endmodule
