// Free stand-in for the head merge in the join proofs of hu_pcie_rx
module hu_head_merge
  import hu_pkg::*;
(
    /* verilator lint_off UNUSEDSIGNAL */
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
    /* verilator lint_on UNUSEDSIGNAL */

    output logic      out_valid,
    input  logic      out_ready,
    output logic      out_sop,
    output logic      out_eop,
    output beat_t     out_data,
    output pkt_desc_t out_desc,
    output logic      out_poison,

    output logic busy_next
);

  // The wrapper drives the merged stream. A reference down into this
  // module would see a copy of an undriven wire, not the same free value.
  assign out_valid = hu_pcie_rx_join_prop.join_valid;
  assign out_sop = hu_pcie_rx_join_prop.join_sop;
  assign out_eop = hu_pcie_rx_join_prop.join_eop;
  assign out_data = hu_pcie_rx_join_prop.join_data;
  assign out_desc = hu_pcie_rx_join_prop.join_desc;
  assign out_poison = hu_pcie_rx_join_prop.join_poison;

  // The buffer in front gets nothing in these proofs
  assign in_ready = 1'b0;
  assign busy_next = 1'b0;

endmodule
