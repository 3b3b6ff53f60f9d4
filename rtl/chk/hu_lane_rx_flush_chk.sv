// Flush promise of a lane buffer to its ingress credit unit
module hu_lane_rx_flush_chk (
    input logic           clk,
    input logic           rst,
    input logic           clear,
    input logic           path_event,
    input hu_pkg::hopid_t path_event_hopid,
    input logic           path_event_old_valid,
    input logic           flush_busy,
    input logic           flush_valid
);

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (rst || clear);

  // The credit unit trusts a low flush_busy once three cycles have passed
  // since its last path event, and may then send the SET of a path set up
  // again. We mirror that wait, and from then until the next event no
  // flushed cell may be reported.
  logic [1:0] settle_q;
  logic       settled_q;

  always_ff @(posedge clk) begin
    if (rst || clear) begin
      settle_q  <= '0;
      settled_q <= 1'b0;
    end else begin
      if (path_event) settle_q <= 2'd3;
      else if (settle_q != '0) settle_q <= settle_q - 2'd1;
      settled_q <= (settled_q || (settle_q == '0 && !flush_busy)) && !path_event;
    end
  end

  a_flush_busy_rise :
  assert property (!rst && !clear && path_event && path_event_hopid != '0 &&
                   path_event_old_valid |-> ##[0:3] flush_busy)
  else $error("lane ingress: flush_busy late after a path change event");

  a_flush_busy_held :
  assert property (flush_valid |-> flush_busy && !settled_q)
  else $error("lane ingress: flushed cell reported after flush_busy fell");

endmodule
