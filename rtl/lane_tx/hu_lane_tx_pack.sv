// Packer of the lane egress. Chunks from the sequencer (header and head DW
// first, then the beat-aligned payload) are placed at the next free DW of
// the lane beat under one start and one end per beat, and finished beats
// wait in a small queue for the output register. A chunk whose beat arrives
// while the packer is idle goes straight through in its own cycle.
module hu_lane_tx_pack
  import hu_pkg::*;
  import hu_lane_tx_pkg::*;
(
    input logic clk,
    input logic rst,
    input logic clear,

    input  logic   chunk_take,
    input  logic   bypass,
    input  chunk_t chunk,
    input  beat_t  in_data,
    input  beat_t  ram_data,
    output logic   slot_free,

    output logic       out_valid,
    output lane_beat_t out_beat,
    input  logic       out_take,
    output logic       busy
);

  localparam int unsigned OutDepth = 4;
  localparam int unsigned CountBits = $clog2(OutDepth + 1);
  localparam int unsigned StageDws = BeatDws + ChunkDws;

  typedef logic [4:0] stagedws_t;  // DWs staged in the packer, 0 to 18

  logic f_valid;
  chunk_t f_chunk;
  logic f_can;
  logic f_consume;
  logic direct;
  logic s_next;
  logic ch_valid;
  logic ch_go;
  chunk_t ch;
  beat_t ch_raw;
  dw_t cv[ChunkDws];

  dw_t carry[CarryDws];
  chunkdws_t carry_dws;
  logic carry_sop;
  logic carry_closed;
  pkt_meta_t carry_meta;

  logic closed;
  len_t join_len;
  logic join_ok;
  logic own_beat;
  stagedws_t offset;
  stagedws_t staged;
  dw_t stage[StageDws];
  logic hold;
  logic f_emit;
  lane_beat_t f_out;
  beat_t in_data_q;
  logic [CountBits-1:0] out_fifo_count;
  logic out_fifo_valid;
  logic out_fifo_push;
  lane_beat_t out_fifo_data;
  // The output queue cannot overflow, because the packer emits only into
  // counted room
  /* verilator lint_off UNUSEDSIGNAL */
  logic out_fifo_in_ready;
  /* verilator lint_on UNUSEDSIGNAL */

  // The packer takes a chunk while the beat it builds has a free DW and the
  // output queue has room, both from registers, so the sequencer sees no
  // path from tx_ready.
  assign f_can = (out_fifo_count != CountBits'(OutDepth));
  assign f_consume = f_valid && f_can && (carry_dws <= 4'd7);
  assign slot_free = !f_valid || f_consume;
  assign direct = chunk_take && bypass && !f_valid && f_can && (carry_dws <= 4'd7);
  assign s_next = chunk_take && !direct;

  always_ff @(posedge clk) begin
    if (rst || clear) begin
      f_valid <= 1'b0;
      f_chunk <= '0;
    end else if (s_next) begin
      f_valid <= 1'b1;
      f_chunk <= chunk;
    end else if (f_consume) begin
      f_valid <= 1'b0;
    end
  end

  assign ch_valid = f_valid || direct;
  assign ch = f_valid ? f_chunk : chunk;
  assign ch_raw = f_valid ? (ch.ram ? ram_data : in_data_q) : in_data;
  assign ch_go = ch_valid && f_can && (carry_dws <= 4'd7);

  // Chunk as DWs: header, head DW, then the beat. The internal stream
  // keeps bytes past Length at zero, in the head DW and in the beats, so
  // the DWs past the chunk are zero without a mask here.
  always_comb begin
    for (int k = 0; k < ChunkDws; k++) begin
      int idx;
      idx   = ch.first ? k - 1 - int'(ch.head_valid) : k;
      cv[k] = '0;
      if (ch.first && k == 0) cv[k] = ch.hdr;
      else if (ch.head_valid && k == 1) cv[k] = ch.head;
      else if (idx >= 0 && idx < int'(BeatDws)) cv[k] = ch_raw[32*idx+:32];
    end
  end

  // A closed carry is the end of a packet waiting for the next one. The
  // next packet joins its beat unless the beat already holds a start or the
  // packet would end in it as well, and otherwise starts a beat of its own.
  // The packet ends past the beat when it has more than 7 - carry_dws
  // payload DWs, which we test on Length against a bound from the carry.
  assign join_len = (carry_dws >= 4'd7) ? '0 : len_t'({3'd7 - carry_dws[2:0], 2'b00});
  assign closed   = carry_closed && (carry_dws != '0);
  assign join_ok  = !carry_sop && (ch.len > join_len) && (ch.meta.epoch == carry_meta.epoch);
  assign own_beat = closed && !join_ok;
  assign offset   = own_beat ? stagedws_t'(BeatDws) : stagedws_t'(carry_dws);
  assign staged   = ch_go ? offset + stagedws_t'(ch.dws) : stagedws_t'(carry_dws);

  // The chunk is placed both behind the carry and at the next beat, and the
  // late join decision only picks one, so the Length of a chunk that
  // arrives this cycle does not steer the shift. A chunk is taken only with
  // at most 7 DWs in the carry, so the two never overlap.
  always_comb begin
    for (int j = 0; j < StageDws; j++) begin
      dw_t behind;
      dw_t apart;
      behind = '0;
      apart  = '0;
      if (j < CarryDws && stagedws_t'(j) < stagedws_t'(carry_dws)) begin
        behind = carry[j];
        apart  = carry[j];
      end else if (ch_go) begin
        if (stagedws_t'(j) < stagedws_t'(carry_dws) + stagedws_t'(ChunkDws))
          behind = cv[j-int'(carry_dws)];
        if (j >= int'(BeatDws)) apart = cv[j-int'(BeatDws)];
      end
      stage[j] = own_beat ? apart : behind;
    end
  end

  // A last chunk that leaves its beat part full waits a cycle for the next
  // packet if the sequencer has just taken its first chunk, so that packet
  // can join the beat. Only a chunk in the register can wait, because a
  // direct chunk and a new one are never taken together, so we size the
  // register's chunk alone and keep the late Length off this path.
  always_comb begin
    logic f_join;
    stagedws_t f_offset;
    f_join = !carry_sop && (f_chunk.len > join_len) && (f_chunk.meta.epoch == carry_meta.epoch);
    f_offset = (closed && !f_join) ? stagedws_t'(BeatDws) : stagedws_t'(carry_dws);
    hold = f_consume && (f_offset + stagedws_t'(f_chunk.dws) < stagedws_t'(BeatDws)) && s_next
        && !(carry_sop || f_chunk.first);
  end

  assign f_emit = f_can && ((carry_dws >= 4'd8) || (ch_go && !hold) || (!ch_valid && closed && !s_next));

  always_comb begin
    logic carry_end;
    logic chunk_end;
    f_out = '0;
    for (int j = 0; j < BeatDws; j++) f_out.data[32*j+:32] = stage[j];
    f_out.epoch = (carry_dws != '0) ? carry_meta.epoch : ch.meta.epoch;

    if (carry_sop && carry_dws != '0) begin
      f_out.sop = 1'b1;
      f_out.sop_dw = '0;
      f_out.start_hopid = carry_meta.hopid;
      f_out.start_fc = carry_meta.fc;
      f_out.start_total = carry_meta.total;
    end else if (ch_go && ch.first && offset < stagedws_t'(BeatDws)) begin
      f_out.sop = 1'b1;
      f_out.sop_dw = dwidx_t'(offset);
      f_out.start_hopid = ch.meta.hopid;
      f_out.start_fc = ch.meta.fc;
      f_out.start_total = ch.meta.total;
    end

    carry_end = closed && (carry_dws <= 4'd8);
    chunk_end = ch_go && ch.last && (staged <= stagedws_t'(BeatDws));
    if (carry_end) begin
      f_out.eop = 1'b1;
      f_out.eop_dw = dwidx_t'(carry_dws - 4'd1);
      f_out.poison = carry_meta.poison;
      f_out.end_hopid = carry_meta.hopid;
      f_out.end_fc = carry_meta.fc;
    end else if (chunk_end) begin
      f_out.eop = 1'b1;
      f_out.eop_dw = dwidx_t'(staged - stagedws_t'(1));
      f_out.poison = ch.meta.poison;
      f_out.end_hopid = ch.meta.hopid;
      f_out.end_fc = ch.meta.fc;
    end
  end

  always_ff @(posedge clk) begin
    if (rst || clear) begin
      carry_dws <= '0;
      carry_sop <= 1'b0;
      carry_closed <= 1'b0;
      carry_meta <= '0;
      for (int k = 0; k < CarryDws; k++) carry[k] <= '0;
    end else if (f_emit) begin
      for (int k = 0; k < CarryDws; k++) carry[k] <= stage[BeatDws+k];
      carry_dws <= (staged > stagedws_t'(BeatDws)) ? chunkdws_t'(staged - stagedws_t'(BeatDws)) : '0;
      if (ch_go) begin
        carry_sop <= ch.first && (offset == stagedws_t'(BeatDws));
        carry_closed <= ch.last && (staged > stagedws_t'(BeatDws));
        carry_meta <= ch.meta;
      end else begin
        carry_sop <= 1'b0;
        carry_closed <= carry_closed && (carry_dws > 4'd8);
      end
    end else if (hold) begin
      for (int k = 0; k < CarryDws; k++) carry[k] <= stage[k];
      carry_dws <= chunkdws_t'(staged);
      carry_closed <= 1'b1;
      carry_meta <= ch.meta;
    end
  end

  // A bypassed beat that waits in the chunk register keeps its data here
  always_ff @(posedge clk) begin
    if (chunk_take && bypass) in_data_q <= in_data;
  end

  // ---------------------------------------------------------------------
  // Output queue

  // The output register takes a finished beat straight from the packer
  // when the queue is empty
  assign out_fifo_push = f_emit && !(out_take && !out_fifo_valid);

  hu_fifo #(
      .Width($bits(lane_beat_t)),
      .Depth(OutDepth)
  ) u_out (
      .clk      (clk),
      .rst      (rst),
      .flush    (clear),
      .in_valid (out_fifo_push),
      .in_ready (out_fifo_in_ready),
      .in_data  (f_out),
      .out_valid(out_fifo_valid),
      .out_ready(out_take && out_fifo_valid),
      .out_data (out_fifo_data),
      .count    (out_fifo_count)
  );

  assign out_valid = out_fifo_valid || f_emit;
  assign out_beat = out_fifo_valid ? out_fifo_data : f_out;
  assign busy = f_valid || (carry_dws != '0) || (out_fifo_count != '0);

endmodule
