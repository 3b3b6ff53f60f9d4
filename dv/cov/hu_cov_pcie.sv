// Tunneled packets each way, the receive error cases, nullify, PERST and
// electrical idle at a PCIe adapter
module hu_cov_pcie
  import hu_pkg::*;
  import hu_own_pkg::*;
(
    input logic clk,
    input logic rst,
    input logic clear,
    input logic up,
    input logic active,

    input logic        enq_take,
    input logic        enq_sop,
    input logic [ 3:0] enq_pdf,
    input logic [31:0] enq_dw,

    input logic       egr_start,
    input logic [3:0] egr_pdf,

    input logic            in_take,
    input logic            in_sop,
    input logic            in_eop,
    input logic            in_kind,
    input pcie_len_t       in_len,
    input logic      [4:0] in_last,
    input logic            in_nullify,

    input logic        rx_head,
    input logic        rx_take,
    input logic [ 3:0] rx_pdf,
    input len_t        rx_len,
    input logic        rx_poison,
    input logic [31:0] rx_dw,
    input logic        rx_pe,
    input logic        rx_link_up,
    input logic        rx_perst,
    input logic        rx_tunnel_up,

    input logic          open,
    input pcie_tag_t     open_tag,
    input pcie_seg_idx_t open_next,
    input pcie_len_t     open_len,

    input logic perst_n_out
);

  localparam bit Sent = 1'b0;
  localparam bit Received = 1'b1;

  pcie_prehdr_t pre;
  pcie_seg_dw_t seg;
  logic data_pdf;
  logic blocked;
  logic through;
  logic pre_ok;
  len_t first_len;
  len_t next_len;
  logic follows;
  logic tunnel_up_q;

  pcie_len_t in_bytes_q;
  pcie_len_t in_bytes;
  pcie_len_t in_end;
  logic in_tlp;
  logic in_kind_q;
  pcie_len_t in_len_q;

  logic tx_null_end;
  logic [4:0] tx_null_index;
  logic rx_acted;
  logic rx_edb_end;
  logic rx_null_open;
  logic ei_sent;
  logic ei_received;
  logic perst_sent;
  logic perst_received;

  // Receive decode

  assign pre = pcie_prehdr_t'(rx_dw);
  assign seg = pcie_seg_dw_t'(rx_dw);
  assign data_pdf = rx_pdf inside {PcieTlp, PcieNext, PcieEdb};
  assign blocked = !rx_link_up || (up && rx_perst);
  assign through = rx_pe && !(data_pdf && blocked);
  assign pre_ok = (pre.len != '0) && (pre.len <= pcie_len_t'(PcieMaxPktBytes))
      && !(pre.kind && pre.len > pcie_len_t'(PcieMaxDllpBytes));
  assign first_len = len_t'(4) + ((pre.len > pcie_len_t'(PcieSegBytes)) ?
      len_t'(PcieSegBytes) : len_t'(pre.len));
  assign follows = (seg.tag == open_tag) && (seg.index == open_next);

  always_comb begin
    pcie_len_t rest;
    rest = open_len - pcie_len_t'(PcieSegBytes) * pcie_len_t'(open_next);
    next_len = len_t'(4) + ((rest > pcie_len_t'(PcieSegBytes)) ? len_t'(PcieSegBytes) : len_t'(rest));
  end

  always_ff @(posedge clk) begin
    if (rst) tunnel_up_q <= 1'b0;
    else tunnel_up_q <= rx_tunnel_up;
  end

  // Bytes of the port packet being taken

  assign in_bytes = (in_sop ? '0 : in_bytes_q)
      + (in_eop ? pcie_len_t'(in_last) + pcie_len_t'(1) : pcie_len_t'(BeatBytes));
  assign in_end = ((in_sop ? in_len : in_len_q) < in_bytes) ? (in_sop ? in_len : in_len_q) : in_bytes;
  assign in_tlp = in_sop ? !in_kind : !in_kind_q;

  always_ff @(posedge clk) begin
    if (rst) begin
      in_bytes_q <= '0;
      in_kind_q  <= 1'b0;
      in_len_q   <= '0;
    end else if (in_take) begin
      in_bytes_q <= in_bytes;
      if (in_sop) begin
        in_kind_q <= in_kind;
        in_len_q  <= in_len;
      end
    end
  end

  // Packets each way

  covergroup cg_pcie_pdf with function sample (bit valid, bit dir, logic [3:0] pdf);
    cp_dir: coverpoint dir iff (valid) {bins sent = {Sent}; bins received = {Received};}
    cp_pdf: coverpoint pdf iff (valid) {
      bins ordered_set = {PcieOrdSet};
      bins electrical_idle = {PcieEi};
      bins tlp = {PcieTlp};
      bins tlp_next = {PcieNext};
      bins perst_active = {PciePerstOn};
      bins perst_inactive = {PciePerstOff};
      bins edb = {PcieEdb};
    }
    x_dir_pdf: cross cp_dir, cp_pdf iff (valid);
  endgroup

  // Segment index at which a nullified TLP ends: the 3h, a 4h of index 1 to
  // 15, or index 16, the last segment of a largest TLP
  covergroup cg_pcie_nullify with function sample (bit valid, bit dir, logic [4:0] index);
    cp_dir: coverpoint dir iff (valid) {bins sent = {Sent}; bins received = {Received};}
    cp_at: coverpoint index iff (valid) {
      bins first = {0}; bins middle = {[1 : 15]}; bins last = {16};
    }
    x_dir_at: cross cp_dir, cp_at iff (valid);
  endgroup

  covergroup cg_pcie_ei with function sample (bit valid, bit dir, bit idle);
    cp_dir: coverpoint dir iff (valid) {bins sent = {Sent}; bins received = {Received};}
    cp_level: coverpoint idle iff (valid) {bins exit = {0}; bins entry = {1};}
    x_dir_level: cross cp_dir, cp_level iff (valid);
  endgroup

  // PERST packets sent by a Downstream adapter and acted on by an Upstream one
  covergroup cg_pcie_perst with function sample (bit valid, bit dir, bit asserted);
    cp_dir: coverpoint dir iff (valid) {bins sent = {Sent}; bins received = {Received};}
    cp_state: coverpoint asserted iff (valid) {bins inactive = {0}; bins active = {1};}
    x_dir_state: cross cp_dir, cp_state iff (valid);
  endgroup

  cg_pcie_pdf cover_pdf = new();
  cg_pcie_nullify cover_nullify = new();
  cg_pcie_ei cover_ei = new();
  cg_pcie_perst cover_perst = new();

  assign tx_null_end = active && in_take && in_eop && in_tlp && in_nullify;
  assign tx_null_index = 5'((in_end - pcie_len_t'(1)) / pcie_len_t'(PcieSegBytes));
  assign rx_acted = rx_take && rx_head && through && !rx_poison;
  assign rx_edb_end = rx_acted && rx_pdf == PcieEdb && rx_len == len_t'(4) && open && follows;
  assign rx_null_open = rx_take && rx_head && through && rx_pdf == PcieTlp && !open && !pre.kind
      && pre_ok && (rx_poison || rx_len < first_len);
  assign ei_sent = enq_take && enq_sop && enq_pdf == PcieEi;
  assign ei_received = rx_acted && rx_pdf == PcieEi && rx_len == len_t'(4);
  assign perst_sent = enq_take && enq_sop && enq_pdf inside {PciePerstOn, PciePerstOff};
  assign perst_received = up && rx_acted && rx_pdf inside {PciePerstOn, PciePerstOff}
      && rx_len == len_t'(4);

  // Sample every cycle with a valid flag, because Verilator leaves garbage
  // counts in a covergroup whose sample call folds away in one instance
  always @(posedge clk) begin
    cover_pdf.sample(!rst && enq_take && enq_sop, Sent, enq_pdf);
    cover_pdf.sample(!rst && egr_start, Received, egr_pdf);
    cover_nullify.sample(!rst && tx_null_end, Sent, tx_null_index);
    cover_nullify.sample(!rst && rx_edb_end, Received, seg.index);
    cover_nullify.sample(!rst && rx_null_open, Received, 5'd0);
    cover_ei.sample(!rst && ei_sent, Sent, enq_dw[0]);
    cover_ei.sample(!rst && ei_received, Received, rx_dw[0]);
    cover_perst.sample(!rst && perst_sent, Sent, enq_pdf == PciePerstOn);
    cover_perst.sample(!rst && perst_received, Received, rx_pdf == PciePerstOn);
  end

  // Receive cases that end a TLP or drop a packet, read at the head of each
  // tunneled packet. A packet that waits is seen in more than one cycle.

  c_rx_next_without_open :
  cover property (@(posedge clk) disable iff (rst)
    rx_head && through && !rx_poison && rx_pdf inside {PcieNext, PcieEdb} && !open);

  c_rx_next_out_of_order :
  cover property (@(posedge clk) disable iff (rst)
    rx_head && through && !rx_poison && rx_pdf inside {PcieNext, PcieEdb} && open && !follows);

  c_rx_tlp_while_open :
  cover property (@(posedge clk) disable iff (rst)
    rx_head && through && !rx_poison && rx_pdf == PcieTlp && pre_ok && open);

  c_rx_pre_header_bad :
  cover property (@(posedge clk) disable iff (rst)
    rx_head && through && !rx_poison && rx_pdf == PcieTlp && !pre_ok);

  c_rx_segment_longer :
  cover property (@(posedge clk) disable iff (rst)
    rx_head && through && !rx_poison && !open && rx_pdf == PcieTlp && !pre.kind && pre_ok
        && rx_len > first_len
    or rx_head && through && !rx_poison && open && rx_pdf == PcieNext && follows
        && rx_len > next_len);

  c_rx_segment_shorter :
  cover property (@(posedge clk) disable iff (rst)
    rx_head && through && !rx_poison && !open && rx_pdf == PcieTlp && !pre.kind && pre_ok
        && rx_len < first_len
    or rx_head && through && !rx_poison && open && rx_pdf == PcieNext && follows
        && rx_len < next_len);

  c_rx_dllp_wrong_length :
  cover property (@(posedge clk) disable iff (rst)
    rx_head && through && !rx_poison && rx_pdf == PcieTlp && pre.kind && pre_ok
        && rx_len != first_len);

  c_rx_data_poisoned :
  cover property (@(posedge clk) disable iff (rst) rx_head && through && rx_poison && data_pdf);

  c_rx_control_wrong_length :
  cover property (@(posedge clk) disable iff (rst)
    rx_head && through && !rx_poison
        && (rx_pdf == PcieOrdSet && rx_len != len_t'(PcieOsBytes)
            || rx_pdf inside {PcieEi, PciePerstOn, PciePerstOff, PcieEdb} && rx_len != len_t'(4)));

  c_rx_control_poisoned :
  cover property (@(posedge clk) disable iff (rst) rx_head && through && rx_poison && !data_pdf);

  c_rx_pdf_outside :
  cover property (@(posedge clk) disable iff (rst)
    rx_head && through && !rx_poison && !(rx_pdf inside {[PcieOrdSet : PcieEdb]}));

  c_rx_perst_at_downstream :
  cover property (@(posedge clk) disable iff (rst)
    rx_head && rx_pe && !up && !rx_poison && rx_pdf inside {PciePerstOn, PciePerstOff});

  c_rx_tunnel_down_open :
  cover property (@(posedge clk) disable iff (rst) open && rx_pe && tunnel_up_q && !rx_tunnel_up);

  c_rx_pe_clear_open :
  cover property (@(posedge clk) disable iff (rst) open && !rx_pe);

  c_rx_link_down_open :
  cover property (@(posedge clk) disable iff (rst) open && !rx_link_up);

  c_rx_perst_open :
  cover property (@(posedge clk) disable iff (rst) open && up && rx_perst);

  c_rx_data_link_blocked :
  cover property (@(posedge clk) disable iff (rst) rx_head && rx_pe && data_pdf && blocked);

  c_rx_pe_clear :
  cover property (@(posedge clk) disable iff (rst) rx_head && !rx_pe);

  c_rx_loss_open :
  cover property (@(posedge clk) disable iff (rst) clear && open);

  // PERST# of an Upstream adapter driven by what it receives

  c_perst_out_asserted :
  cover property (@(posedge clk) disable iff (rst) up && $fell(perst_n_out));

  c_perst_out_released :
  cover property (@(posedge clk) disable iff (rst) up && $rose(perst_n_out));

endmodule
