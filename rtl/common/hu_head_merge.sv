// Turns an internal packet stream of either form into the form without a head
// DW. A packet with its first payload DW in the descriptor has every beat
// shifted up one DW, with the head DW or the previous beat's top DW put in
// DW 0 from a carry register. When the last DW spills past the last input
// beat, one more beat follows and the input waits for that cycle.
module hu_head_merge
  import hu_pkg::*;
(
    input logic clk,
    input logic rst,
    input logic flush,

    input  logic      in_valid,
    output logic      in_ready,
    input  logic      in_sop,
    input  logic      in_eop,
    input  beat_t     in_data,
    input  pkt_desc_t in_desc,
    input  logic      in_poison,

    output logic      out_valid,
    input  logic      out_ready,
    output logic      out_sop,
    output logic      out_eop,
    output beat_t     out_data,
    output pkt_desc_t out_desc,
    output logic      out_poison,

    output logic busy_next
);

  localparam int unsigned DwBits = 32;

  logic load;
  logic take;
  logic shift;
  logic shift_q;
  logic spill;
  logic spill_q;
  logic spill_poison_q;
  logic spill_pkt_q;
  logic spill_now;
  dw_t carry_q;
  dw_t low_dw;
  pkt_desc_t desc_plain;

  assign load = !out_valid || out_ready;
  assign in_ready = !flush && load && !spill_q;
  assign take = in_valid && in_ready;

  // Form of the packet in flight
  assign shift = in_sop ? in_desc.head_valid : shift_q;

  always_ff @(posedge clk) begin
    if (rst || flush) shift_q <= 1'b0;
    else if (take && in_sop) shift_q <= in_desc.head_valid;
  end

  // An extra beat follows exactly when the packet has D = 8n + 1 payload DWs
  // with n at least 1: the head form then fills its last beat, and the
  // shifted last DW no longer fits.
  always_comb begin
    logic [6:0] dws;
    dws   = len_dws(in_desc.len);
    spill = in_desc.head_valid && (dws[2:0] == 3'd1) && (dws != 7'd1);
  end

  always_ff @(posedge clk) begin
    if (take) carry_q <= in_data[BeatBits-1-:DwBits];
  end

  assign low_dw = in_sop ? in_desc.head : carry_q;

  always_comb begin
    desc_plain = in_desc;
    desc_plain.head_valid = 1'b0;
    desc_plain.head = '0;
  end

  // Spill flag, kept from the packet's first beat
  assign spill_now = in_sop ? spill : spill_pkt_q;

  always_ff @(posedge clk) begin
    if (rst || flush) spill_pkt_q <= 1'b0;
    else if (take && in_sop) spill_pkt_q <= spill;
  end

  // A beat is held in the next cycle
  assign busy_next = !rst && !flush && (load ? (spill_q || take) : out_valid);

  // Output register
  always_ff @(posedge clk) begin
    if (rst || flush) begin
      out_valid <= 1'b0;
      spill_q   <= 1'b0;
    end else if (load) begin
      out_valid <= spill_q || in_valid;
      spill_q   <= take && in_eop && shift && spill_now;
    end
  end

  always_ff @(posedge clk) begin
    if (load) begin
      if (spill_q) begin
        out_sop    <= 1'b0;
        out_eop    <= 1'b1;
        out_data   <= beat_t'(carry_q);
        out_poison <= spill_poison_q;
      end else begin
        out_sop    <= in_sop;
        out_eop    <= in_eop && !(shift && spill_now);
        out_data   <= shift ? {in_data[BeatBits-DwBits-1:0], low_dw} : in_data;
        out_poison <= in_poison;
        if (in_sop) out_desc <= desc_plain;
      end
    end
    if (take && in_eop) spill_poison_q <= in_poison;
  end

endmodule
