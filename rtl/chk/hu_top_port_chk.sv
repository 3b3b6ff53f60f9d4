// Stream checkers on every lane, USB3 and PCIe port of a top
module hu_top_port_chk #(
    parameter int unsigned NumP = 2,
    parameter int unsigned NumU3 = 2,
    parameter int unsigned NumPe = 1,
    parameter logic [NumPe-1:0] PeUp = '0
) (
    input logic                 clk,
    input logic                 rst,
    input logic [     NumP-1:0] link_up,
    input logic [     NumP-1:0] link_recovery,
    input logic [     NumP-1:0] rx_valid,
    input logic [     NumP-1:0] rx_sop,
    input logic [   NumP*3-1:0] rx_sop_dw,
    input logic [     NumP-1:0] rx_eop,
    input logic [   NumP*3-1:0] rx_eop_dw,
    input logic [ NumP*256-1:0] rx_data,
    input logic [     NumP-1:0] tx_valid,
    input logic [     NumP-1:0] tx_ready,
    input logic [     NumP-1:0] tx_sop,
    input logic [   NumP*3-1:0] tx_sop_dw,
    input logic [     NumP-1:0] tx_eop,
    input logic [   NumP*3-1:0] tx_eop_dw,
    input logic [ NumP*256-1:0] tx_data,
    input logic [     NumP-1:0] tx_poison,
    input logic [    NumU3-1:0] u3_in_valid,
    input logic [    NumU3-1:0] u3_in_ready,
    input logic [    NumU3-1:0] u3_in_sop,
    input logic [    NumU3-1:0] u3_in_eop,
    input logic [    NumU3-1:0] u3_out_valid,
    input logic [    NumU3-1:0] u3_out_ready,
    input logic [    NumU3-1:0] u3_out_sop,
    input logic [    NumU3-1:0] u3_out_eop,
    input logic [NumU3*256-1:0] u3_out_data,
    input logic [    NumPe-1:0] pe_in_ready,
    input logic [    NumPe-1:0] pe_os_in_ready,
    input logic [    NumPe-1:0] pe_out_valid,
    input logic [    NumPe-1:0] pe_out_sop,
    input logic [    NumPe-1:0] pe_out_eop,
    input logic [    NumPe-1:0] pe_os_out_valid,
    input logic [    NumPe-1:0] pe_ei_out,
    input logic [    NumPe-1:0] pe_tunnel_up,
    input logic [    NumPe-1:0] pe_perst_n_out
);

  for (genvar p = 0; p < NumP; p++) begin : g_port
    hu_stream_chk #(
        .Width   (1),
        .HasReady(1'b0),
        .Packed  (1'b1)
    ) u_rx (
        .clk    (clk),
        .rst    (rst),
        .link_ok(link_up[p] && !link_recovery[p]),
        .valid  (rx_valid[p]),
        .ready  (1'b1),
        .sop    (rx_sop[p]),
        .sop_dw (rx_sop_dw[p*3+:3]),
        .eop    (rx_eop[p]),
        .eop_dw (rx_eop_dw[p*3+:3]),
        .data   (rx_data[p*256+:256]),
        .payload(1'b0)
    );

    hu_stream_chk #(
        .Width      (1),
        .Packed     (1'b1),
        .CheckLength(1'b1)
    ) u_tx (
        .clk    (clk),
        .rst    (rst),
        .link_ok(link_up[p] && !link_recovery[p]),
        .valid  (tx_valid[p]),
        .ready  (tx_ready[p]),
        .sop    (tx_sop[p]),
        .sop_dw (tx_sop_dw[p*3+:3]),
        .eop    (tx_eop[p]),
        .eop_dw (tx_eop_dw[p*3+:3]),
        .data   (tx_data[p*256+:256]),
        .payload(tx_poison[p])
    );

    // No transmit beat in reset, from the first cycle of it on
    a_tx_reset :
    assert property (@(posedge clk) rst |-> !tx_valid[p]);

    // Poison only with an end
    a_tx_poison_last :
    assert property (@(posedge clk) disable iff (rst) tx_valid[p] && tx_poison[p] |-> tx_eop[p]);
  end

  for (genvar u = 0; u < NumU3; u++) begin : g_u3
    // The router takes and presents nothing in reset
    a_u3_in_reset :
    assert property (@(posedge clk) rst |-> !u3_in_ready[u]);

    a_u3_out_reset :
    assert property (@(posedge clk) rst |-> !u3_out_valid[u]);

    hu_stream_chk #(
        .Width(1)
    ) u_in (
        .clk    (clk),
        .rst    (rst),
        .link_ok(1'b1),
        .valid  (u3_in_valid[u]),
        .ready  (u3_in_ready[u]),
        .sop    (u3_in_sop[u]),
        .sop_dw (3'd0),
        .eop    (u3_in_eop[u]),
        .eop_dw (3'd0),
        .data   ('0),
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
        .sop_dw (3'd0),
        .eop    (u3_out_eop[u]),
        .eop_dw (3'd0),
        .data   ('0),
        .payload(u3_out_data[u*256+:256])
    );
  end

  for (genvar n = 0; n < NumPe; n++) begin : g_pe
    logic open_q;

    always_ff @(posedge clk) begin
      if (rst) open_q <= 1'b0;
      else if (pe_out_valid[n]) open_q <= !pe_out_eop[n] && (open_q || pe_out_sop[n]);
    end

    // The router takes nothing in reset
    a_pe_in_reset :
    assert property (@(posedge clk) rst |-> !pe_in_ready[n] && !pe_os_in_ready[n]);

    // Outputs in reset, from the first cycle of it on
    a_pe_out_reset :
    assert property (@(posedge clk) rst |-> !pe_out_valid[n] && !pe_os_out_valid[n] &&
        pe_ei_out[n] && !pe_tunnel_up[n] && (pe_perst_n_out[n] == !PeUp[n]));

    // Packets to the port are framed, with gaps allowed inside
    a_pe_out_sop :
    assert property (@(posedge clk) disable iff (rst) pe_out_valid[n] |-> (pe_out_sop[n] == !open_q));
  end

endmodule
