// Host router: flat ports around the core and the protocol adapters
module hu_host_router
  import hu_pkg::*;
  import hu_own_pkg::*;
  import hu_build_pkg::*;
(
    input logic clk,
    input logic rst,

    // USB4 port 0
    input  logic         p0_rx_valid,
    input  logic         p0_rx_sop,
    input  logic         p0_rx_eop,
    input  logic [255:0] p0_rx_data,
    input  logic [  2:0] p0_rx_sop_dw,
    input  logic [  2:0] p0_rx_eop_dw,
    output logic         p0_tx_valid,
    input  logic         p0_tx_ready,
    output logic         p0_tx_sop,
    output logic         p0_tx_eop,
    output logic [255:0] p0_tx_data,
    output logic [  2:0] p0_tx_sop_dw,
    output logic [  2:0] p0_tx_eop_dw,
    output logic         p0_tx_poison,
    input  logic         p0_crec_in_valid,
    input  logic [ 25:0] p0_crec_in,
    output logic         p0_crec_out_valid,
    output logic [ 25:0] p0_crec_out,
    input  logic         p0_link_up,
    input  logic         p0_link_recovery,
    output logic         p0_lr_req,
    output logic         p0_lane_disable,

    // USB4 port 1
    input  logic         p1_rx_valid,
    input  logic         p1_rx_sop,
    input  logic         p1_rx_eop,
    input  logic [255:0] p1_rx_data,
    input  logic [  2:0] p1_rx_sop_dw,
    input  logic [  2:0] p1_rx_eop_dw,
    output logic         p1_tx_valid,
    input  logic         p1_tx_ready,
    output logic         p1_tx_sop,
    output logic         p1_tx_eop,
    output logic [255:0] p1_tx_data,
    output logic [  2:0] p1_tx_sop_dw,
    output logic [  2:0] p1_tx_eop_dw,
    output logic         p1_tx_poison,
    input  logic         p1_crec_in_valid,
    input  logic [ 25:0] p1_crec_in,
    output logic         p1_crec_out_valid,
    output logic [ 25:0] p1_crec_out,
    input  logic         p1_link_up,
    input  logic         p1_link_recovery,
    output logic         p1_lr_req,
    output logic         p1_lane_disable,

    // USB3 adapter 0
    input  logic         u0_in_valid,
    output logic         u0_in_ready,
    input  logic         u0_in_sop,
    input  logic         u0_in_eop,
    input  logic [  3:0] u0_in_kind,
    input  logic [255:0] u0_in_data,
    input  logic [  5:0] u0_in_bytes,
    output logic         u0_out_valid,
    input  logic         u0_out_ready,
    output logic         u0_out_sop,
    output logic         u0_out_eop,
    output logic [  3:0] u0_out_kind,
    output logic [255:0] u0_out_data,
    output logic [  5:0] u0_out_bytes,
    output logic         u0_remote_term,

    // USB3 adapter 1
    input  logic         u1_in_valid,
    output logic         u1_in_ready,
    input  logic         u1_in_sop,
    input  logic         u1_in_eop,
    input  logic [  3:0] u1_in_kind,
    input  logic [255:0] u1_in_data,
    input  logic [  5:0] u1_in_bytes,
    output logic         u1_out_valid,
    input  logic         u1_out_ready,
    output logic         u1_out_sop,
    output logic         u1_out_eop,
    output logic [  3:0] u1_out_kind,
    output logic [255:0] u1_out_data,
    output logic [  5:0] u1_out_bytes,
    output logic         u1_remote_term,

    // AXI4 master, descriptor rings
    output logic         m_axi_arvalid,
    input  logic         m_axi_arready,
    output logic [  3:0] m_axi_arid,
    output logic [ 63:0] m_axi_araddr,
    output logic [  7:0] m_axi_arlen,
    output logic [  2:0] m_axi_arsize,
    output logic [  1:0] m_axi_arburst,
    input  logic         m_axi_rvalid,
    output logic         m_axi_rready,
    input  logic [  3:0] m_axi_rid,
    input  logic [255:0] m_axi_rdata,
    input  logic [  1:0] m_axi_rresp,
    input  logic         m_axi_rlast,
    output logic         m_axi_awvalid,
    input  logic         m_axi_awready,
    output logic [  3:0] m_axi_awid,
    output logic [ 63:0] m_axi_awaddr,
    output logic [  7:0] m_axi_awlen,
    output logic [  2:0] m_axi_awsize,
    output logic [  1:0] m_axi_awburst,
    output logic         m_axi_wvalid,
    input  logic         m_axi_wready,
    output logic [255:0] m_axi_wdata,
    output logic [ 31:0] m_axi_wstrb,
    output logic         m_axi_wlast,
    input  logic         m_axi_bvalid,
    output logic         m_axi_bready,
    input  logic [  3:0] m_axi_bid,
    input  logic [  1:0] m_axi_bresp,

    // AXI4-Lite registers
    input  logic        s_axil_awvalid,
    output logic        s_axil_awready,
    input  logic [11:0] s_axil_awaddr,
    input  logic        s_axil_wvalid,
    output logic        s_axil_wready,
    input  logic [31:0] s_axil_wdata,
    input  logic [ 3:0] s_axil_wstrb,
    output logic        s_axil_bvalid,
    input  logic        s_axil_bready,
    output logic [ 1:0] s_axil_bresp,
    input  logic        s_axil_arvalid,
    output logic        s_axil_arready,
    input  logic [11:0] s_axil_araddr,
    output logic        s_axil_rvalid,
    input  logic        s_axil_rready,
    output logic [31:0] s_axil_rdata,
    output logic [ 1:0] s_axil_rresp,
    output logic        irq,

    // PCIe adapter 0
    input  logic         pe0_in_valid,
    output logic         pe0_in_ready,
    input  logic         pe0_in_sop,
    input  logic         pe0_in_eop,
    input  logic         pe0_in_kind,
    input  logic [ 12:0] pe0_in_len,
    input  logic [255:0] pe0_in_data,
    input  logic [  4:0] pe0_in_last,
    input  logic         pe0_in_nullify,
    output logic         pe0_out_valid,
    output logic         pe0_out_sop,
    output logic         pe0_out_eop,
    output logic         pe0_out_kind,
    output logic [ 12:0] pe0_out_len,
    output logic [255:0] pe0_out_data,
    output logic [  4:0] pe0_out_last,
    output logic         pe0_out_nullify,
    input  logic         pe0_os_in_valid,
    output logic         pe0_os_in_ready,
    input  logic [127:0] pe0_os_in_data,
    output logic         pe0_os_out_valid,
    output logic [127:0] pe0_os_out_data,
    input  logic         pe0_ei_in,
    output logic         pe0_ei_out,
    input  logic [  4:0] pe0_ltssm,
    input  logic         pe0_link_up,
    output logic         pe0_tunnel_up,
    input  logic         pe0_perst_n_in,
    output logic         pe0_perst_n_out,

    // Sleep
    input  logic wake,
    output logic sleep_ready
);

  localparam build_e Build = BuildHost;
  localparam int unsigned NumP = num_ports(Build);
  localparam int unsigned NumX = num_proto(Build);
  localparam int unsigned NumPe = num_pcie(Build);
  localparam int unsigned NumU3 = 2;

  hu_lane_rx_if lane_rx[NumP] ();
  hu_lane_tx_if lane_tx[NumP] ();
  hu_crec_if crec_in[NumP] ();
  hu_crec_if crec_out[NumP] ();
  hu_enq_if proto_enq[NumX] ();
  hu_egr_if proto_egr[NumX] ();
  hu_lookup_if proto_lookup[NumX] ();
  hu_cnt_if proto_cnt[NumX] ();
  hu_pcie_if pe[NumPe] ();
  hu_u3_if u3_in[NumU3] ();
  hu_u3_if u3_out[NumU3] ();

  logic [NumP-1:0] link_up;
  logic [NumP-1:0] link_recovery;
  logic [NumP-1:0] lr_req;
  logic [NumP-1:0] lane_disable;
  adp_ctl_t proto_ctl[NumX];
  logic [NumX-1:0] proto_remote_term;
  logic [NumX-1:0] proto_empty;
  pcie_ctl_t pcie_ctl[NumPe];
  pcie_sts_t pcie_sts[NumPe];
  logic [NumAdp-1:0] adp_up;
  logic clear;
  logic hia_irq;
  logic asleep;

  // Store status, read only by the bound checker of the top
  /* verilator lint_off UNUSEDSIGNAL */
  logic sleep_idle;
  logic stores_clear;
  logic [NumP-1:0] credits_clear;
  /* verilator lint_on UNUSEDSIGNAL */

  // Every ready and valid of the USB3, PCIe, lane and AXI ports, lr_req,
  // irq and sleep_ready are held low here while rst is high, so the units
  // keep the reset off their own outputs. A unit's registered valid still
  // shows the state from before the reset in its first cycle.

  // Port 0
  assign lane_rx[0].valid = p0_rx_valid;
  assign lane_rx[0].sop = p0_rx_sop;
  assign lane_rx[0].eop = p0_rx_eop;
  assign lane_rx[0].data = p0_rx_data;
  assign lane_rx[0].sop_dw = p0_rx_sop_dw;
  assign lane_rx[0].eop_dw = p0_rx_eop_dw;
  assign p0_tx_valid = lane_tx[0].valid && !rst;
  assign lane_tx[0].ready = p0_tx_ready;
  assign p0_tx_sop = lane_tx[0].sop;
  assign p0_tx_eop = lane_tx[0].eop;
  assign p0_tx_data = lane_tx[0].data;
  assign p0_tx_sop_dw = lane_tx[0].sop_dw;
  assign p0_tx_eop_dw = lane_tx[0].eop_dw;
  assign p0_tx_poison = lane_tx[0].poison;
  assign crec_in[0].valid = p0_crec_in_valid;
  assign crec_in[0].rec = p0_crec_in;
  assign p0_crec_out_valid = crec_out[0].valid && !rst;
  assign p0_crec_out = crec_out[0].rec;
  assign link_up[0] = p0_link_up;
  assign link_recovery[0] = p0_link_recovery;
  assign p0_lr_req = lr_req[0] && !rst;
  assign p0_lane_disable = lane_disable[0];

  // Port 1
  assign lane_rx[1].valid = p1_rx_valid;
  assign lane_rx[1].sop = p1_rx_sop;
  assign lane_rx[1].eop = p1_rx_eop;
  assign lane_rx[1].data = p1_rx_data;
  assign lane_rx[1].sop_dw = p1_rx_sop_dw;
  assign lane_rx[1].eop_dw = p1_rx_eop_dw;
  assign p1_tx_valid = lane_tx[1].valid && !rst;
  assign lane_tx[1].ready = p1_tx_ready;
  assign p1_tx_sop = lane_tx[1].sop;
  assign p1_tx_eop = lane_tx[1].eop;
  assign p1_tx_data = lane_tx[1].data;
  assign p1_tx_sop_dw = lane_tx[1].sop_dw;
  assign p1_tx_eop_dw = lane_tx[1].eop_dw;
  assign p1_tx_poison = lane_tx[1].poison;
  assign crec_in[1].valid = p1_crec_in_valid;
  assign crec_in[1].rec = p1_crec_in;
  assign p1_crec_out_valid = crec_out[1].valid && !rst;
  assign p1_crec_out = crec_out[1].rec;
  assign link_up[1] = p1_link_up;
  assign link_recovery[1] = p1_link_recovery;
  assign p1_lr_req = lr_req[1] && !rst;
  assign p1_lane_disable = lane_disable[1];

  // USB3 adapter 0 (adapter 6)
  assign u3_in[0].valid = u0_in_valid;
  assign u0_in_ready = u3_in[0].ready && !rst;
  assign u3_in[0].sop = u0_in_sop;
  assign u3_in[0].eop = u0_in_eop;
  assign u3_in[0].kind = u0_in_kind;
  assign u3_in[0].data = u0_in_data;
  assign u3_in[0].bytes = u0_in_bytes;
  assign u0_out_valid = u3_out[0].valid && !rst;
  assign u3_out[0].ready = u0_out_ready;
  assign u0_out_sop = u3_out[0].sop;
  assign u0_out_eop = u3_out[0].eop;
  assign u0_out_kind = u3_out[0].kind;
  assign u0_out_data = u3_out[0].data;
  assign u0_out_bytes = u3_out[0].bytes;
  assign u0_remote_term = proto_remote_term[1];

  hu_usb3 #(
      .Build(Build),
      .Adp  (6)
  ) u_usb3_0 (
      .clk        (clk),
      .rst        (rst),
      .clear      (clear),
      .from_link  (u3_in[0]),
      .to_link    (u3_out[0]),
      .lookup     (proto_lookup[1]),
      .enq        (proto_enq[1]),
      .egr        (proto_egr[1]),
      .ctl        (proto_ctl[1]),
      .adp_up     (adp_up),
      .remote_term(proto_remote_term[1]),
      .cnt        (proto_cnt[1]),
      .empty      (proto_empty[1])
  );

  // USB3 adapter 1 (adapter 7)
  assign u3_in[1].valid = u1_in_valid;
  assign u1_in_ready = u3_in[1].ready && !rst;
  assign u3_in[1].sop = u1_in_sop;
  assign u3_in[1].eop = u1_in_eop;
  assign u3_in[1].kind = u1_in_kind;
  assign u3_in[1].data = u1_in_data;
  assign u3_in[1].bytes = u1_in_bytes;
  assign u1_out_valid = u3_out[1].valid && !rst;
  assign u3_out[1].ready = u1_out_ready;
  assign u1_out_sop = u3_out[1].sop;
  assign u1_out_eop = u3_out[1].eop;
  assign u1_out_kind = u3_out[1].kind;
  assign u1_out_data = u3_out[1].data;
  assign u1_out_bytes = u3_out[1].bytes;
  assign u1_remote_term = proto_remote_term[2];

  hu_usb3 #(
      .Build(Build),
      .Adp  (7)
  ) u_usb3_1 (
      .clk        (clk),
      .rst        (rst),
      .clear      (clear),
      .from_link  (u3_in[1]),
      .to_link    (u3_out[1]),
      .lookup     (proto_lookup[2]),
      .enq        (proto_enq[2]),
      .egr        (proto_egr[2]),
      .ctl        (proto_ctl[2]),
      .adp_up     (adp_up),
      .remote_term(proto_remote_term[2]),
      .cnt        (proto_cnt[2]),
      .empty      (proto_empty[2])
  );

  // Host interface adapter (adapter 5)
  hu_axi_if axi ();
  hu_axil_if axil ();

  assign m_axi_arvalid = axi.arvalid && !rst;
  assign axi.arready = m_axi_arready;
  assign m_axi_arid = axi.arid;
  assign m_axi_araddr = axi.araddr;
  assign m_axi_arlen = axi.arlen;
  assign m_axi_arsize = axi.arsize;
  assign m_axi_arburst = axi.arburst;
  assign axi.rvalid = m_axi_rvalid;
  assign m_axi_rready = axi.rready && !rst;
  assign axi.rid = m_axi_rid;
  assign axi.rdata = m_axi_rdata;
  assign axi.rresp = m_axi_rresp;
  assign axi.rlast = m_axi_rlast;
  assign m_axi_awvalid = axi.awvalid && !rst;
  assign axi.awready = m_axi_awready;
  assign m_axi_awid = axi.awid;
  assign m_axi_awaddr = axi.awaddr;
  assign m_axi_awlen = axi.awlen;
  assign m_axi_awsize = axi.awsize;
  assign m_axi_awburst = axi.awburst;
  assign m_axi_wvalid = axi.wvalid && !rst;
  assign axi.wready = m_axi_wready;
  assign m_axi_wdata = axi.wdata;
  assign m_axi_wstrb = axi.wstrb;
  assign m_axi_wlast = axi.wlast;
  assign axi.bvalid = m_axi_bvalid;
  assign m_axi_bready = axi.bready && !rst;
  assign axi.bid = m_axi_bid;
  assign axi.bresp = m_axi_bresp;

  assign axil.awvalid = s_axil_awvalid;
  assign s_axil_awready = axil.awready && !rst;
  assign axil.awaddr = s_axil_awaddr;
  assign axil.wvalid = s_axil_wvalid;
  assign s_axil_wready = axil.wready && !rst;
  assign axil.wdata = s_axil_wdata;
  assign axil.wstrb = s_axil_wstrb;
  assign s_axil_bvalid = axil.bvalid && !rst;
  assign axil.bready = s_axil_bready;
  assign s_axil_bresp = axil.bresp;
  assign axil.arvalid = s_axil_arvalid;
  assign s_axil_arready = axil.arready && !rst;
  assign axil.araddr = s_axil_araddr;
  assign s_axil_rvalid = axil.rvalid && !rst;
  assign axil.rready = s_axil_rready;
  assign s_axil_rdata = axil.rdata;
  assign s_axil_rresp = axil.rresp;

  hu_hia #(
      .Build(Build),
      .Adp  (5)
  ) u_hia (
      .clk   (clk),
      .rst   (rst),
      .clear (clear),
      .axi   (axi),
      .axil  (axil),
      .irq   (hia_irq),
      .asleep(asleep),
      .idle  (proto_empty[0]),
      .lookup(proto_lookup[0]),
      .enq   (proto_enq[0]),
      .egr   (proto_egr[0]),
      .cnt   (proto_cnt[0])
  );

  assign irq = hia_irq && !rst;
  assign proto_remote_term[0] = 1'b0;

  // PCIe adapter 0 (adapter 8, Downstream)
  assign pe[0].in_valid = pe0_in_valid;
  assign pe0_in_ready = pe[0].in_ready && !rst;
  assign pe[0].in_sop = pe0_in_sop;
  assign pe[0].in_eop = pe0_in_eop;
  assign pe[0].in_kind = pe0_in_kind;
  assign pe[0].in_len = pe0_in_len;
  assign pe[0].in_data = pe0_in_data;
  assign pe[0].in_last = pe0_in_last;
  assign pe[0].in_nullify = pe0_in_nullify;
  assign pe0_out_valid = pe[0].out_valid && !rst;
  assign pe0_out_sop = pe[0].out_sop;
  assign pe0_out_eop = pe[0].out_eop;
  assign pe0_out_kind = pe[0].out_kind;
  assign pe0_out_len = pe[0].out_len;
  assign pe0_out_data = pe[0].out_data;
  assign pe0_out_last = pe[0].out_last;
  assign pe0_out_nullify = pe[0].out_nullify;
  assign pe[0].os_in_valid = pe0_os_in_valid;
  assign pe0_os_in_ready = pe[0].os_in_ready && !rst;
  assign pe[0].os_in_data = pe0_os_in_data;
  assign pe0_os_out_valid = pe[0].os_out_valid && !rst;
  assign pe0_os_out_data = pe[0].os_out_data;
  assign pe[0].ei_in = pe0_ei_in;
  assign pe0_ei_out = pe[0].ei_out || rst;
  assign pe[0].ltssm = pe0_ltssm;
  assign pe[0].link_up = pe0_link_up;
  assign pe0_tunnel_up = pe[0].tunnel_up && !rst;
  assign pe[0].perst_n_in = pe0_perst_n_in;
  assign pe0_perst_n_out = pe[0].perst_n_out;
  assign proto_remote_term[proto_index(Build, 8)] = 1'b0;

  hu_pcie #(
      .Build(Build),
      .Adp  (8)
  ) u_pcie_0 (
      .clk   (clk),
      .rst   (rst),
      .clear (clear),
      .port  (pe[0]),
      .lookup(proto_lookup[proto_index(Build, 8)]),
      .enq   (proto_enq[proto_index(Build, 8)]),
      .egr   (proto_egr[proto_index(Build, 8)]),
      .ctl   (pcie_ctl[0]),
      .sts   (pcie_sts[0]),
      .adp_up(adp_up),
      .sleep (asleep),
      .empty (proto_empty[proto_index(Build, 8)]),
      .cnt   (proto_cnt[proto_index(Build, 8)])
  );

  hu_core #(
      .Build(Build)
  ) u_core (
      .clk              (clk),
      .rst              (rst),
      .lane_rx          (lane_rx),
      .lane_tx          (lane_tx),
      .crec_in          (crec_in),
      .crec_out         (crec_out),
      .link_up          (link_up),
      .link_recovery    (link_recovery),
      .lr_req           (lr_req),
      .lane_disable     (lane_disable),
      .proto_enq        (proto_enq),
      .proto_egr        (proto_egr),
      .proto_lookup     (proto_lookup),
      .proto_cnt        (proto_cnt),
      .proto_ctl        (proto_ctl),
      .proto_remote_term(proto_remote_term),
      .proto_empty      (proto_empty),
      .pcie_ctl         (pcie_ctl),
      .pcie_sts         (pcie_sts),
      .adp_up           (adp_up),
      .clear            (clear),
      .wake             (wake),
      .usb3_activity    (u0_in_valid || u1_in_valid),
      .sleep_ready      (asleep),
      .sleep_idle       (sleep_idle),
      .stores_clear     (stores_clear),
      .credits_clear    (credits_clear)
  );

  assign sleep_ready = asleep && !rst;

endmodule
