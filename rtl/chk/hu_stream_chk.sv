// Handshake and framing rules of one valid/ready stream
module hu_stream_chk #(
    parameter int unsigned Width = 256,
    parameter bit HasReady = 1'b1
) (
    input logic             clk,
    input logic             rst,
    input logic             link_ok,
    input logic             valid,
    input logic             ready,
    input logic             sop,
    input logic             eop,
    input logic [Width-1:0] payload
);

  logic in_packet;

  always_ff @(posedge clk) begin
    if (rst || !link_ok) in_packet <= 1'b0;
    else if (valid && (ready || !HasReady)) in_packet <= !eop;
  end

  // No transfer in reset
  a_no_ready_in_reset :
  assert property (@(posedge clk) HasReady && rst |-> !(valid && ready));

  // Held until taken. A link that drops or enters Recovery may end a
  // packet early or withdraw a beat, so link_ok low lifts the rules.
  a_valid_held :
  assert property (@(posedge clk) disable iff (rst || !link_ok) HasReady && valid && !ready |=> valid);

  a_payload_stable :
  assert property (@(posedge clk) disable iff (rst || !link_ok) HasReady && valid && !ready |=> $stable(
      {sop, eop, payload}
  ));

  // Framing
  a_sop_first :
  assert property (@(posedge clk) disable iff (rst || !link_ok) valid && !in_packet |-> sop);

  a_no_sop_inside :
  assert property (@(posedge clk) disable iff (rst || !link_ok) valid && in_packet |-> !sop);

  // Lane receive beats of one packet are back to back
  a_rx_consecutive :
  assert property (@(posedge clk) disable iff (rst || !link_ok) !HasReady && in_packet |-> valid);

endmodule
