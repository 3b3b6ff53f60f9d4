// Stream checkers on every lane and USB3 port of a top
module hu_top_port_chk #(
    parameter int unsigned NumP  = 2,
    parameter int unsigned NumU3 = 2
) (
    input logic                 clk,
    input logic                 rst,
    input logic [     NumP-1:0] link_up,
    input logic [     NumP-1:0] link_recovery,
    input logic [     NumP-1:0] rx_valid,
    input logic [     NumP-1:0] rx_sop,
    input logic [     NumP-1:0] rx_eop,
    input logic [     NumP-1:0] tx_valid,
    input logic [     NumP-1:0] tx_ready,
    input logic [     NumP-1:0] tx_sop,
    input logic [     NumP-1:0] tx_eop,
    input logic [ NumP*256-1:0] tx_data,
    input logic [   NumP*4-1:0] tx_dws,
    input logic [     NumP-1:0] tx_poison,
    input logic [    NumU3-1:0] u3_in_valid,
    input logic [    NumU3-1:0] u3_in_ready,
    input logic [    NumU3-1:0] u3_in_sop,
    input logic [    NumU3-1:0] u3_in_eop,
    input logic [    NumU3-1:0] u3_out_valid,
    input logic [    NumU3-1:0] u3_out_ready,
    input logic [    NumU3-1:0] u3_out_sop,
    input logic [    NumU3-1:0] u3_out_eop,
    input logic [NumU3*256-1:0] u3_out_data
);

  for (genvar p = 0; p < NumP; p++) begin : g_port
    hu_stream_chk #(
        .Width   (1),
        .HasReady(1'b0)
    ) u_rx (
        .clk    (clk),
        .rst    (rst),
        .link_ok(link_up[p] && !link_recovery[p]),
        .valid  (rx_valid[p]),
        .ready  (1'b1),
        .sop    (rx_sop[p]),
        .eop    (rx_eop[p]),
        .payload(1'b0)
    );

    hu_stream_chk #(
        .Width(261)
    ) u_tx (
        .clk    (clk),
        .rst    (rst),
        .link_ok(link_up[p] && !link_recovery[p]),
        .valid  (tx_valid[p]),
        .ready  (tx_ready[p]),
        .sop    (tx_sop[p]),
        .eop    (tx_eop[p]),
        .payload({tx_poison[p], tx_dws[p*4+:4], tx_data[p*256+:256]})
    );

    // Poison only on the last beat, DW count 1 to 8
    a_tx_poison_last :
    assert property (@(posedge clk) disable iff (rst) tx_valid[p] && tx_poison[p] |-> tx_eop[p]);

    a_tx_dws_range :
    assert property (@(posedge clk) disable iff (rst)
        tx_valid[p] && tx_eop[p] |-> tx_dws[p*4+:4] inside {[4'd1 : 4'd8]});
  end

  for (genvar u = 0; u < NumU3; u++) begin : g_u3
    // The router takes nothing in reset
    a_u3_in_reset :
    assert property (@(posedge clk) rst |-> !u3_in_ready[u]);

    hu_stream_chk #(
        .Width(1)
    ) u_in (
        .clk    (clk),
        .rst    (rst),
        .link_ok(1'b1),
        .valid  (u3_in_valid[u]),
        .ready  (u3_in_ready[u]),
        .sop    (u3_in_sop[u]),
        .eop    (u3_in_eop[u]),
        .payload(1'b0)
    );

    hu_stream_chk #(
        .Width(256)
    ) u_out (
        .clk    (clk),
        .rst    (rst),
        .link_ok(1'b1),
        .valid  (u3_out_valid[u]),
        .ready  (u3_out_ready[u]),
        .sop    (u3_out_sop[u]),
        .eop    (u3_out_eop[u]),
        .payload(u3_out_data[u*256+:256])
    );
  end

endmodule
