// Assertions of the PCIe adapter
module hu_pcie_chk
  import hu_pkg::*;
  import hu_own_pkg::*;
#(
    parameter int unsigned InBeats = 16,
    parameter bit Up = 1'b0,
    parameter int unsigned MaxPktBytes = PcieMaxPktBytes
) (
    input logic clk,
    input logic rst,
    input logic clear,
    input logic pe,
    input logic active,
    input logic path_valid,

    input logic      enq_valid,
    input logic      enq_ready,
    input logic      enq_sop,
    input logic      enq_eop,
    input beat_t     enq_data,
    input pkt_desc_t enq_desc,

    input logic egr_valid,
    input logic room_ret,

    input logic            out_valid,
    input logic            out_sop,
    input logic            out_eop,
    input logic            out_kind,
    input pcie_len_t       out_len,
    input logic      [4:0] out_last,
    input logic            out_nullify,

    input logic ei_out,
    input logic perst_n_out,
    input logic tunnel_up,

    input logic empty,
    input logic idle
);

  int occupancy;
  logic enq_open;
  logic out_open;
  int out_bytes;
  pcie_len_t out_len_q;
  logic out_kind_q;
  logic [2:0] recent_clear;
  logic [1:0] pe_past;
  logic pe_late;

  always_ff @(posedge clk) begin
    if (rst || clear) occupancy <= 0;
    else occupancy <= occupancy + int'(egr_valid) - int'(room_ret);
  end

  always_ff @(posedge clk) begin
    if (rst || clear) enq_open <= 1'b0;
    else if (enq_valid && enq_ready) enq_open <= !enq_eop;
  end

  // The port side has no ready, so a beat is delivered whenever it is valid
  always_ff @(posedge clk) begin
    if (rst) begin
      out_open  <= 1'b0;
      out_bytes <= 0;
    end else if (out_valid) begin
      out_open  <= !out_eop;
      out_bytes <= out_eop ? 0 : (out_sop ? 0 : out_bytes) + int'(BeatBytes);
    end
  end

  always_ff @(posedge clk) begin
    if (rst) recent_clear <= '0;
    else recent_clear <= {recent_clear[1:0], clear};
  end

  // PE reaches the receive side through a register
  always_ff @(posedge clk) begin
    if (rst) pe_past <= '0;
    else pe_past <= {pe_past[0], pe};
  end

  assign pe_late = pe_past[1];

  always_ff @(posedge clk) begin
    if (out_valid && out_sop) begin
      out_len_q  <= out_len;
      out_kind_q <= out_kind;
    end
  end

  // path gate
  a_active_pe :
  assert property (@(posedge clk) disable iff (rst) active |-> $past(pe && path_valid));
  a_tunnel_up_pe :
  assert property (@(posedge clk) disable iff (rst) tunnel_up |-> $past(pe && path_valid));

  // The crossbar shares the reset and sends nothing while it lasts
  a_no_egr_in_reset :
  assert property (@(posedge clk) rst && $past(rst) |-> !egr_valid);

  // tunneled packets into the store
  a_enq_stable :
  assert property (@(posedge clk) disable iff (rst || clear)
      !rst && enq_valid && !enq_ready && !clear |=> enq_valid && $stable(
      enq_data
  ) && $stable(
      enq_sop
  ) && $stable(
      enq_eop
  ) && $stable(
      enq_desc
  ));
  a_enq_framing :
  assert property (@(posedge clk) disable iff (rst || clear) enq_valid |-> (enq_sop == !enq_open));
  a_enq_len :
  assert property (@(posedge clk) disable iff (rst)
      enq_valid && enq_sop |-> ((enq_desc.pdf inside {PcieTlp, PcieNext})
      ? (enq_desc.len > len_t'(4) && enq_desc.len <= len_t'(MaxPayloadBytes))
      : (enq_desc.len == len_t'((enq_desc.pdf == PcieOrdSet) ? PcieOsBytes : 4))));
  a_enq_pdf :
  assert property (@(posedge clk) disable iff (rst)
      enq_valid && enq_sop |-> enq_desc.pdf inside {[PcieOrdSet : PcieEdb]});
  a_enq_one_beat :
  assert property (@(posedge clk) disable iff (rst)
      enq_valid && enq_sop && !(enq_desc.pdf inside {PcieTlp, PcieNext}) |-> enq_eop);
  a_enq_hopid :
  assert property (@(posedge clk) disable iff (rst) enq_valid |-> enq_desc.in_hopid == 7'd8);
  a_enq_inactive :
  assert property (@(posedge clk) disable iff (rst || clear) enq_valid && enq_sop && !$past(
      enq_valid
  ) |-> $past(
      active
  ));

  // counted output buffer
  a_room_bound :
  assert property (@(posedge clk) disable iff (rst || clear) occupancy <= InBeats);
  a_room_backed :
  assert property (@(posedge clk) disable iff (rst || clear) room_ret |-> occupancy > 0 || egr_valid);

  // packets to the port
  a_out_framing :
  assert property (@(posedge clk) disable iff (rst) out_valid |-> (out_sop == !out_open));
  a_out_nullify_eop :
  assert property (@(posedge clk) disable iff (rst) out_valid && out_nullify |-> out_eop);
  a_out_len :
  assert property (@(posedge clk) disable iff (rst)
      out_valid && out_sop |-> out_len >= 1 && out_len <= pcie_len_t'(MaxPktBytes)
      && (!out_kind || out_len <= pcie_len_t'(PcieMaxDllpBytes)));
  a_out_bytes :
  assert property (@(posedge clk) disable iff (rst)
      out_valid && out_eop && !out_nullify |->
      (out_sop ? 0 : out_bytes) + int'(out_last) + 1 == (out_sop ? int'(out_len) : int'(out_len_q)));
  a_out_short :
  assert property (@(posedge clk) disable iff (rst)
      out_valid && !out_eop |-> (out_sop ? 0 : out_bytes) + int'(BeatBytes)
      < (out_sop ? int'(out_len) : int'(out_len_q)));

  // A DLLP leaves whole, unless a clear cuts it on its way out, which
  // reaches the port three cycles later
  a_dllp_whole :
  assert property (@(posedge clk) disable iff (rst)
      out_valid && out_nullify && (recent_clear == '0) |-> !(out_sop ? out_kind : out_kind_q));

  // sideband
  a_ei_out_pe :
  assert property (@(posedge clk) disable iff (rst) !pe_late |-> ei_out);
  a_perst_pe :
  assert property (@(posedge clk) disable iff (rst) !pe_late |-> perst_n_out == !Up);
  a_perst_down :
  assert property (@(posedge clk) disable iff (rst) Up || perst_n_out);

  // empty flag: never high with a packet held in either half
  a_empty_safe :
  assert property (@(posedge clk) disable iff (rst) empty |-> idle);

endmodule
