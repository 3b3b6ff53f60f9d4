// Packer of the lane egress. Chunks from the sequencer (header and head DW
// first, then the beat-aligned payload) are placed at the next free DW of
// the lane beat under one start and one end per beat, and finished beats
// wait in a small queue for the output register. A chunk that arrives from
// the crossbar while the packer is empty goes straight through in its own
// cycle, unless it starts a packet without a head DW.
module hu_lane_tx_pack
  import hu_pkg::*;
  import hu_lane_tx_pkg::*;
(
    input logic clk,
    input logic rst,
    input logic clear,

    input  logic   chunk_take,
    input  logic   direct_take,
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
  localparam int unsigned OutPtrBits = $clog2(OutDepth);
  localparam int unsigned StageDws = BeatDws + ChunkDws;

  typedef logic [4:0] stagedws_t;  // DWs staged in the packer, 0 to 18

  logic f_valid;
  // The size flags serve only a direct chunk
  /* verilator lint_off UNUSEDSIGNAL */
  chunk_t f_chunk;
  /* verilator lint_on UNUSEDSIGNAL */
  logic f_can;
  logic f_consume;
  logic idle;
  logic direct;
  logic s_next;
  beat_t f_raw;
  dw_t cv[ChunkDws];
  dw_t dv[ChunkDws];

  dw_t carry[CarryDws];
  chunkdws_t carry_dws;
  logic carry_sop;
  logic carry_closed;
  pkt_meta_t carry_meta;

  typedef struct {
    dw_t       data[CarryDws];
    chunkdws_t dws;
    logic      sop;
    logic      closed;
    pkt_meta_t meta;
  } carry_t;

  carry_t carry_now;
  carry_t if_alone;
  carry_t if_taken;
  logic carry_take;

  logic closed;
  len_t join_len;
  logic join_ok;
  logic own_beat;
  stagedws_t offset;
  stagedws_t staged;
  dw_t stage[StageDws];
  logic stay;
  logic emit_taken;
  logic emit_alone;
  logic r_emit;
  logic f_emit;
  lane_beat_t r_out;
  lane_beat_t d_out;
  lane_beat_t f_out;
  beat_t in_data_q;
  lane_beat_t out_mem[OutDepth];
  logic [OutPtrBits:0] out_wr;
  logic [OutPtrBits:0] out_rd;
  logic [CountBits-1:0] out_count;
  logic out_fifo_valid;
  logic out_push;
  logic out_pop;

  // The packer takes a chunk while carry and chunk fit the stage of two
  // beats and the output queue has room, both from registers, so the
  // sequencer sees no path from tx_ready. A carry of 8 DWs fills the beat,
  // and the chunk then begins the next one at DW 0. Behind a carry of 9
  // only a later chunk of the packet fits, since a start there would need a
  // start DW inside the carry. Taking chunks behind a full beat keeps
  // joined packets from stalling the packer.
  assign f_can = (out_count != CountBits'(OutDepth));
  assign f_consume = f_valid && f_can
      && ((carry_dws <= 4'd8) || (carry_dws == 4'd9 && !f_chunk.first));
  assign slot_free = !f_valid || f_consume;

  // A chunk of the crossbar goes straight through only into an empty
  // packer, where it starts the beat at DW 0 with no join and no shift.
  // direct_take leaves out a first chunk without a head DW, so the DWs of a
  // direct chunk have fixed places. Any other chunk waits a cycle in the
  // chunk register. This keeps the crossbar inputs off the packing
  // decisions and the wide selects.
  assign idle = !f_valid && (carry_dws == '0);
  assign direct = direct_take && idle && f_can;
  assign s_next = chunk_take && !direct;

  // The chunk register loads whenever it is free, so only its valid flag
  // waits for the late take
  always_ff @(posedge clk) begin
    if (rst || clear) f_valid <= 1'b0;
    else if (slot_free) f_valid <= s_next;
  end

  always_ff @(posedge clk) begin
    if (rst || clear) f_chunk <= '0;
    else if (slot_free) f_chunk <= chunk;
  end

  // A bypassed beat that waits in the chunk register keeps its data here
  always_ff @(posedge clk) begin
    if (slot_free) in_data_q <= in_data;
  end

  assign f_raw = f_chunk.ram ? ram_data : in_data_q;

  // Chunk as DWs: header, head DW, then the beat. The internal stream
  // keeps bytes past Length at zero, in the head DW and in the beats, so
  // the DWs past the chunk are zero without a mask here.
  function automatic dw_t chunk_dw(input logic first, input logic head_valid, input dw_t hdr,
                                   input dw_t head, input beat_t raw, input int k);
    int idx;
    idx = first ? k - 1 - int'(head_valid) : k;
    if (first && k == 0) return hdr;
    if (head_valid && k == 1) return head;
    if (idx >= 0 && idx < int'(BeatDws)) return raw[32*idx+:32];
    return '0;
  endfunction

  always_comb begin
    for (int k = 0; k < ChunkDws; k++) begin
      cv[k] = chunk_dw(f_chunk.first, f_chunk.head_valid, f_chunk.hdr, f_chunk.head, f_raw, k);
      dv[k] = chunk_dw(chunk.first, chunk.first, chunk.hdr, chunk.head, in_data, k);
    end
  end

  // ---------------------------------------------------------------------
  // Registered chunk

  // A closed carry is the end of a packet waiting for the next one. The
  // next packet joins its beat unless the beat already holds a start or the
  // packet would end in it as well, and otherwise starts a beat of its own.
  // The packet ends past the beat when it has more than 7 - carry_dws
  // payload DWs, which we test on Length against a bound from the carry.
  assign join_len = (carry_dws >= 4'd7) ? '0 : len_t'({3'd7 - carry_dws[2:0], 2'b00});
  assign closed = carry_closed && (carry_dws != '0);
  assign join_ok = !carry_sop && (f_chunk.len > join_len) && (f_chunk.meta.epoch == carry_meta.epoch);
  assign own_beat = closed && !join_ok;
  assign offset = own_beat ? stagedws_t'(BeatDws) : stagedws_t'(carry_dws);
  assign staged = f_consume ? offset + stagedws_t'(f_chunk.dws) : stagedws_t'(carry_dws);

  // The chunk is placed both behind the carry and at the next beat, and the
  // join decision only picks one, so the chunk's Length does not steer the
  // shift. A chunk at the next beat is placed only behind at most 8 DWs of
  // carry, so the two never overlap.
  always_comb begin
    for (int j = 0; j < StageDws; j++) begin
      dw_t behind;
      dw_t apart;
      behind = '0;
      apart  = '0;
      if (j < CarryDws && stagedws_t'(j) < stagedws_t'(carry_dws)) begin
        behind = carry[j];
        apart  = carry[j];
      end else if (f_consume) begin
        if (stagedws_t'(j) < stagedws_t'(carry_dws) + stagedws_t'(ChunkDws))
          behind = cv[j-int'(carry_dws)];
        if (j >= int'(BeatDws)) apart = cv[j-int'(BeatDws)];
      end
      stage[j] = own_beat ? apart : behind;
    end
  end

  // A last chunk that leaves its beat part full waits a cycle for the next
  // packet if the sequencer has just taken its first chunk, so that packet
  // can join the beat. A closed carry waits for it as well. The emit and
  // hold are worked out with and without a take, which picks one late. In
  // an idle packer both are low.
  assign stay = f_consume && (offset + stagedws_t'(f_chunk.dws) < stagedws_t'(BeatDws))
      && !(carry_sop || f_chunk.first);
  assign emit_taken = f_can && ((carry_dws >= 4'd8) || (f_consume && !stay));
  assign emit_alone = f_can && ((carry_dws >= 4'd8) || f_consume || (!f_valid && closed));
  assign r_emit = chunk_take ? emit_taken : emit_alone;

  always_comb begin
    logic carry_end;
    logic chunk_end;
    r_out = '0;
    for (int j = 0; j < BeatDws; j++) r_out.data[32*j+:32] = stage[j];
    r_out.epoch = (carry_dws != '0) ? carry_meta.epoch : f_chunk.meta.epoch;

    if (carry_sop && carry_dws != '0) begin
      r_out.sop = 1'b1;
      r_out.sop_dw = '0;
      r_out.start_hopid = carry_meta.hopid;
      r_out.start_fc = carry_meta.fc;
      r_out.start_total = carry_meta.total;
    end else if (f_consume && f_chunk.first && offset < stagedws_t'(BeatDws)) begin
      r_out.sop = 1'b1;
      r_out.sop_dw = dwidx_t'(offset);
      r_out.start_hopid = f_chunk.meta.hopid;
      r_out.start_fc = f_chunk.meta.fc;
      r_out.start_total = f_chunk.meta.total;
    end

    carry_end = closed && (carry_dws <= 4'd8);
    chunk_end = f_consume && f_chunk.last && (staged <= stagedws_t'(BeatDws));
    if (carry_end) begin
      r_out.eop = 1'b1;
      r_out.eop_dw = dwidx_t'(carry_dws - 4'd1);
      r_out.poison = carry_meta.poison;
      r_out.end_hopid = carry_meta.hopid;
      r_out.end_fc = carry_meta.fc;
    end else if (chunk_end) begin
      r_out.eop = 1'b1;
      r_out.eop_dw = dwidx_t'(staged - stagedws_t'(1));
      r_out.poison = f_chunk.meta.poison;
      r_out.end_hopid = f_chunk.meta.hopid;
      r_out.end_fc = f_chunk.meta.fc;
    end
  end

  // ---------------------------------------------------------------------
  // Direct chunk

  always_comb begin
    d_out = '0;
    for (int j = 0; j < BeatDws; j++) d_out.data[32*j+:32] = dv[j];
    d_out.epoch = chunk.meta.epoch;
    d_out.sop = chunk.first;
    d_out.start_hopid = chunk.meta.hopid;
    d_out.start_fc = chunk.meta.fc;
    d_out.start_total = chunk.meta.total;
    d_out.eop = chunk.last && chunk.fits;
    d_out.eop_dw = d_out.eop ? chunk.last_dw : '0;
    if (chunk.last) begin
      d_out.poison = chunk.meta.poison;
      d_out.end_hopid = chunk.meta.hopid;
      d_out.end_fc = chunk.meta.fc;
    end
  end

  // An idle packer has nothing of its own to emit, so the beat is picked by
  // idle, a register term, and the late direct flag only sets the emit
  assign f_emit = r_emit || direct;
  assign f_out  = idle ? d_out : r_out;

  // The carry's next state is worked out for a cycle with a take and for
  // one without, from registers, and the take picks one at the end
  always_comb begin
    carry_t emitted;
    carry_t held;
    carry_t loaded;

    carry_now.data = carry;
    carry_now.dws = carry_dws;
    carry_now.sop = carry_sop;
    carry_now.closed = carry_closed;
    carry_now.meta = carry_meta;

    emitted = carry_now;
    for (int k = 0; k < CarryDws; k++) emitted.data[k] = stage[BeatDws+k];
    emitted.dws = (staged > stagedws_t'(BeatDws)) ? chunkdws_t'(staged - stagedws_t'(BeatDws)) : '0;
    if (f_consume) begin
      emitted.sop = f_chunk.first && (offset == stagedws_t'(BeatDws));
      emitted.closed = f_chunk.last && (staged > stagedws_t'(BeatDws));
      emitted.meta = f_chunk.meta;
    end else begin
      emitted.sop = 1'b0;
      emitted.closed = carry_closed && (carry_dws > 4'd8);
    end

    held = carry_now;
    for (int k = 0; k < CarryDws; k++) held.data[k] = stage[k];
    held.dws = chunkdws_t'(staged);
    held.closed = 1'b1;
    held.meta = f_chunk.meta;

    // a direct chunk over a beat has 9 or 10 DWs
    loaded = carry_now;
    for (int k = 0; k < CarryDws; k++)
    loaded.data[k] = (k < ChunkDws - BeatDws) ? dv[BeatDws+k] : '0;
    loaded.dws = chunk.fits ? '0 : chunkdws_t'(chunk.dws[2:0]);
    loaded.sop = 1'b0;
    loaded.closed = chunk.last && !chunk.fits;
    loaded.meta = chunk.meta;

    if (idle) begin
      if_alone = carry_now;
      if_taken = loaded;
    end else begin
      if_alone = emit_alone ? emitted : carry_now;
      if_taken = emit_taken ? emitted : (stay ? held : carry_now);
    end
  end

  // In an idle packer only a direct chunk loads the carry
  assign carry_take = idle ? direct : chunk_take;

  always_ff @(posedge clk) begin
    if (rst || clear) begin
      carry_dws <= '0;
      carry_sop <= 1'b0;
      carry_closed <= 1'b0;
      carry_meta <= '0;
      for (int k = 0; k < CarryDws; k++) carry[k] <= '0;
    end else begin
      carry_dws <= carry_take ? if_taken.dws : if_alone.dws;
      carry_sop <= carry_take ? if_taken.sop : if_alone.sop;
      carry_closed <= carry_take ? if_taken.closed : if_alone.closed;
      carry_meta <= carry_take ? if_taken.meta : if_alone.meta;
      for (int k = 0; k < CarryDws; k++)
      carry[k] <= carry_take ? if_taken.data[k] : if_alone.data[k];
    end
  end

  // ---------------------------------------------------------------------
  // Output queue

  // The output register takes a finished beat straight from the packer
  // when the queue is empty. The packer emits only into counted room, so
  // the beat is written at the write pointer whenever there is room, and
  // only the pointer waits for the late emit and output take.
  assign out_push = f_emit && !(out_take && !out_fifo_valid);
  assign out_pop = out_take && out_fifo_valid;
  assign out_count = CountBits'(out_wr - out_rd);
  assign out_fifo_valid = (out_wr != out_rd);

  always_ff @(posedge clk) begin
    if (f_can) out_mem[out_wr[OutPtrBits-1:0]] <= f_out;
  end

  always_ff @(posedge clk) begin
    if (rst || clear) begin
      out_wr <= '0;
      out_rd <= '0;
    end else begin
      if (out_push) out_wr <= out_wr + 1'b1;
      if (out_pop) out_rd <= out_rd + 1'b1;
    end
  end

  assign out_valid = out_fifo_valid || f_emit;
  assign out_beat = out_fifo_valid ? out_mem[out_rd[OutPtrBits-1:0]] : f_out;
  assign busy = f_valid || (carry_dws != '0) || (out_count != '0);

endmodule
