// Descriptor fetch of one ring. It walks the ring from CONS towards PROD,
// issues one single-beat read per descriptor while the ring has a free
// look-ahead slot, and keeps the address of every read in flight so the
// returning beat can be matched to its descriptor. Both rings use it. A read
// enters the in-flight queue a cycle after its request is taken, and is
// counted against the slots in between.
module hu_hia_fetch
  import hu_pkg::*;
  import hu_hia_pkg::*;
#(
    parameter int unsigned Slots = DescAhead,
    localparam int unsigned SlotBits = $clog2(Slots + 1)
) (
    input logic clk,
    input logic rst,

    // Ring registers and state
    input logic                     start,
    input logic                     active,
    input axi_addr_t                base,
    input ring_idx_t                size,
    input ring_idx_t                prod,
    input ring_idx_t                cons,
    input logic      [SlotBits+1:0] held,

    // Descriptor reads
    output logic      rdd_valid,
    input  logic      rdd_ready,
    output axi_addr_t rdd_addr,
    output beatcnt_t  rdd_beats,

    // Reads in flight, oldest first
    output logic      out_valid,
    input  logic      out_pop,
    output axi_addr_t out_addr
);

  ring_idx_t fetch_idx;
  logic [SlotBits-1:0] out_count;
  ring_idx_t last_idx;
  logic [31:0] fetch_lo;
  logic [31:0] start_lo;
  logic [SlotBits+1:0] slots;
  logic unused_ready;
  logic queue_valid;
  logic taken_q;
  axi_addr_t taken_addr_q;

  // Ring end and start address, settled while the ring is idle. BASE, SIZE
  // and CONS only change while the ring is stopped, and a start comes at
  // least one cycle after the last of those writes.
  always_ff @(posedge clk) begin
    if (rst) begin
      last_idx <= '0;
      start_lo <= '0;
    end else begin
      last_idx <= size - 1'b1;
      start_lo <= base[31:0] + {11'd0, cons, 5'd0};
    end
  end

  assign slots = (SlotBits + 2)'(out_count) + (SlotBits + 2)'(taken_q) + held;
  assign rdd_valid = active && (fetch_idx != prod) && (slots < (SlotBits + 2)'(Slots));
  assign rdd_addr = {base[63:32], fetch_lo};
  assign rdd_beats = beatcnt_t'(1);

  always_ff @(posedge clk) begin
    if (rst) begin
      fetch_idx <= '0;
      fetch_lo  <= '0;
    end else if (start) begin
      fetch_idx <= cons;
      fetch_lo  <= start_lo;
    end else if (rdd_valid && rdd_ready) begin
      fetch_idx <= (fetch_idx == last_idx) ? '0 : ring_idx_t'(increment(32'(fetch_idx)));
      fetch_lo  <= (fetch_idx == last_idx || &fetch_idx) ? base[31:0] : next_desc(fetch_lo);
    end
  end

  // The handshake is registered before the queue because the ready comes
  // through the read arbiter from the other ring's request, and that path
  // cannot also reach every entry's write enable in one cycle. The read
  // data comes two cycles after the handshake at the earliest, so the queue
  // entry is always there before its beat.
  always_ff @(posedge clk) begin
    if (rst) taken_q <= 1'b0;
    else taken_q <= rdd_valid && rdd_ready;
  end

  // The address is taken every cycle, so no enable hangs on the ready
  always_ff @(posedge clk) begin
    taken_addr_q <= rdd_addr;
  end

  hu_fifo #(
      .Width($bits(axi_addr_t)),
      .Depth(Slots)
  ) u_inflight (
      .clk      (clk),
      .rst      (rst),
      .flush    (1'b0),
      .in_valid (taken_q),
      .in_ready (unused_ready),
      .in_data  (taken_addr_q),
      .out_valid(queue_valid),
      .out_ready(out_pop),
      .out_data (out_addr),
      .count    (out_count)
  );

  assign out_valid = queue_valid || taken_q;

endmodule
