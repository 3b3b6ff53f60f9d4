// Handshake and framing rules of one stream, beat-framed or packed by DW
module hu_stream_chk #(
    parameter int unsigned Width = 256,
    parameter bit HasReady = 1'b1,
    parameter bit Packed = 1'b0,
    parameter bit CheckLength = 1'b0
) (
    input logic             clk,
    input logic             rst,
    input logic             link_ok,
    input logic             valid,
    input logic             ready,
    input logic             sop,
    input logic [      2:0] sop_dw,
    input logic             eop,
    input logic [      2:0] eop_dw,
    input logic [    255:0] data,
    input logic [Width-1:0] payload
);

  localparam int unsigned BeatDws = 8;

  logic take;
  logic one_beat;
  logic ends_open;
  logic in_packet;
  logic open_after;
  logic [BeatDws-1:0] idle_dws;
  logic [7:0] length_field;
  logic [6:0] packet_dws;
  logic [6:0] first_beat_dws;
  logic [6:0] dws_left;

  assign take = valid && (ready || !HasReady);

  // Beat-framed streams end the packet on every eop beat
  assign one_beat = Packed ? (sop && eop && eop_dw >= sop_dw) : (sop && eop);
  assign ends_open = eop && !one_beat;
  assign open_after = sop ? !one_beat : (in_packet && !eop);

  always_ff @(posedge clk) begin
    if (rst || !link_ok) in_packet <= 1'b0;
    else if (take) in_packet <= open_after;
  end

  // DWs of a beat that belong to no packet
  always_comb begin
    for (int d = 0; d < BeatDws; d++) begin
      logic owned;
      owned = 1'b0;
      if (in_packet && (!ends_open || d <= int'(eop_dw))) owned = 1'b1;
      if (sop && d >= int'(sop_dw) && (!one_beat || d <= int'(eop_dw))) owned = 1'b1;
      idle_dws[d] = !owned;
    end
  end

  // DW count from the header's Length: 1 + ceil(L/4), Length 00h is 256
  assign length_field = data[32*sop_dw+8+:8];
  assign packet_dws = (length_field == 8'h00) ? 7'd65 : 7'(1 + (int'(length_field) + 3) / 4);
  assign first_beat_dws = 7'(BeatDws - int'(sop_dw));

  always_ff @(posedge clk) begin
    if (rst) dws_left <= '0;
    else if (take && sop) dws_left <= packet_dws - first_beat_dws;
    else if (take && in_packet) dws_left <= dws_left - 7'(BeatDws);
  end

  // No transfer in reset
  a_no_ready_in_reset :
  assert property (@(posedge clk) HasReady && rst |-> !(valid && ready));

  // Held until taken. A link that drops or enters Recovery may end a
  // packet early or withdraw a beat, so link_ok low lifts the rules, and so
  // does a reset, which both sides take.
  a_valid_held :
  assert property (@(posedge clk) disable iff (rst || !link_ok)
      HasReady && !rst && valid && !ready |=> valid);

  a_payload_stable :
  assert property (@(posedge clk) disable iff (rst || !link_ok)
      HasReady && !rst && valid && !ready |=> $stable(
      {sop, eop, payload}
  ));

  a_dw_stable :
  assert property (@(posedge clk) disable iff (rst || !link_ok)
      Packed && HasReady && !rst && valid && !ready |=> $stable(
      {sop_dw, eop_dw, data}
  ));

  // A transmit beat needs a working link
  a_link_only :
  assert property (@(posedge clk) disable iff (rst) HasReady && valid |-> link_ok);

  // Framing. The flags carry one start and one end per beat, so a start
  // inside an open packet must come after the end of that packet.
  a_sop_first :
  assert property (@(posedge clk) disable iff (rst || !link_ok) valid && !in_packet |-> sop);

  a_eop_owned :
  assert property (@(posedge clk) disable iff (rst || !link_ok) valid && eop |-> in_packet || one_beat);

  a_no_sop_inside :
  assert property (@(posedge clk) disable iff (rst || !link_ok) valid && in_packet && sop |-> ends_open);

  a_sop_after_eop :
  assert property (@(posedge clk) disable iff (rst || !link_ok)
      Packed && valid && in_packet && sop && eop |-> eop_dw < sop_dw);

  // Idle DWs are sent as zero
  for (genvar d = 0; d < BeatDws; d++) begin : g_idle
    a_idle_zero :
    assert property (@(posedge clk) disable iff (rst || !link_ok)
        Packed && HasReady && valid && idle_dws[d] |-> data[32*d+:32] == '0);
  end

  // The end comes exactly where the header's Length puts it
  a_length_one_beat :
  assert property (@(posedge clk) disable iff (rst || !link_ok)
      CheckLength && take && one_beat |-> packet_dws == 7'(int'(eop_dw) - int'(sop_dw) + 1));

  a_length_first_beat :
  assert property (@(posedge clk) disable iff (rst || !link_ok)
      CheckLength && take && sop && !one_beat |-> packet_dws > first_beat_dws);

  a_length_end :
  assert property (@(posedge clk) disable iff (rst || !link_ok)
      CheckLength && take && in_packet && ends_open |-> dws_left == 7'(int'(eop_dw) + 1));

  a_length_middle :
  assert property (@(posedge clk) disable iff (rst || !link_ok)
      CheckLength && take && in_packet && !eop && !sop |-> dws_left > 7'(BeatDws));

  // Lane receive beats of one packet are back to back
  a_rx_consecutive :
  assert property (@(posedge clk) disable iff (rst || !link_ok) !HasReady && in_packet |-> valid);

endmodule
