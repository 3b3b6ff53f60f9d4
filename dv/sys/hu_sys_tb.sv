// Two-router testbench: the host build's port 0 cabled to the device build's upstream port
module hu_sys_tb;
  import hu_ref_pkg::*;

  logic clk = 0;
  logic rst = 1;
  always #1 clk = ~clk;

  // Host router pins
  logic h_p0_rx_valid, h_p0_rx_sop, h_p0_rx_eop, h_p0_tx_valid;
  logic h_p0_tx_ready, h_p0_tx_sop, h_p0_tx_eop, h_p0_tx_poison;
  logic h_p0_crec_in_valid, h_p0_crec_out_valid, h_p0_link_up, h_p0_link_recovery;
  logic h_p0_lr_req, h_p0_lane_disable, h_p1_rx_valid, h_p1_rx_sop;
  logic h_p1_rx_eop, h_p1_tx_valid, h_p1_tx_ready, h_p1_tx_sop;
  logic h_p1_tx_eop, h_p1_tx_poison, h_p1_crec_in_valid, h_p1_crec_out_valid;
  logic h_p1_link_up, h_p1_link_recovery, h_p1_lr_req, h_p1_lane_disable;
  logic h_u0_in_valid, h_u0_in_ready, h_u0_in_sop, h_u0_in_eop;
  logic h_u0_out_valid, h_u0_out_ready, h_u0_out_sop, h_u0_out_eop;
  logic h_u0_remote_term, h_u1_in_valid, h_u1_in_ready, h_u1_in_sop;
  logic h_u1_in_eop, h_u1_out_valid, h_u1_out_ready, h_u1_out_sop;
  logic h_u1_out_eop, h_u1_remote_term, h_m_axi_arvalid, h_m_axi_arready;
  logic h_m_axi_rvalid, h_m_axi_rready, h_m_axi_rlast, h_m_axi_awvalid;
  logic h_m_axi_awready, h_m_axi_wvalid, h_m_axi_wready, h_m_axi_wlast;
  logic h_m_axi_bvalid, h_m_axi_bready, h_s_axil_awvalid, h_s_axil_awready;
  logic h_s_axil_wvalid, h_s_axil_wready, h_s_axil_bvalid, h_s_axil_bready;
  logic h_s_axil_arvalid, h_s_axil_arready, h_s_axil_rvalid, h_s_axil_rready;
  logic h_irq, h_pe0_in_valid, h_pe0_in_ready, h_pe0_in_sop;
  logic h_pe0_in_eop, h_pe0_in_kind, h_pe0_in_nullify, h_pe0_out_valid;
  logic h_pe0_out_sop, h_pe0_out_eop, h_pe0_out_kind, h_pe0_out_nullify;
  logic h_pe0_os_in_valid, h_pe0_os_in_ready, h_pe0_os_out_valid, h_pe0_ei_in;
  logic h_pe0_ei_out, h_pe0_link_up, h_pe0_tunnel_up, h_pe0_perst_n_in;
  logic h_pe0_perst_n_out, h_wake, h_sleep_ready;
  logic [255:0] h_p0_rx_data, h_p0_tx_data, h_p1_rx_data, h_p1_tx_data;
  logic [255:0] h_u0_in_data, h_u0_out_data, h_u1_in_data, h_u1_out_data;
  logic [255:0] h_m_axi_rdata, h_m_axi_wdata, h_pe0_in_data, h_pe0_out_data;
  logic [2:0] h_p0_rx_sop_dw, h_p0_rx_eop_dw, h_p0_tx_sop_dw, h_p0_tx_eop_dw;
  logic [2:0] h_p1_rx_sop_dw, h_p1_rx_eop_dw, h_p1_tx_sop_dw, h_p1_tx_eop_dw;
  logic [2:0] h_m_axi_arsize, h_m_axi_awsize;
  logic [25:0] h_p0_crec_in, h_p0_crec_out, h_p1_crec_in, h_p1_crec_out;
  logic [3:0] h_u0_in_kind, h_u0_out_kind, h_u1_in_kind, h_u1_out_kind;
  logic [3:0] h_m_axi_arid, h_m_axi_rid, h_m_axi_awid, h_m_axi_bid;
  logic [3:0] h_s_axil_wstrb;
  logic [5:0] h_u0_in_bytes, h_u0_out_bytes, h_u1_in_bytes, h_u1_out_bytes;
  logic [63:0] h_m_axi_araddr, h_m_axi_awaddr;
  logic [7:0] h_m_axi_arlen, h_m_axi_awlen;
  logic [1:0] h_m_axi_arburst, h_m_axi_rresp, h_m_axi_awburst, h_m_axi_bresp;
  logic [1:0] h_s_axil_bresp, h_s_axil_rresp;
  logic [31:0] h_m_axi_wstrb, h_s_axil_wdata, h_s_axil_rdata;
  logic [11:0] h_s_axil_awaddr, h_s_axil_araddr;
  logic [12:0] h_pe0_in_len, h_pe0_out_len;
  logic [4:0] h_pe0_in_last, h_pe0_out_last, h_pe0_ltssm;
  logic [127:0] h_pe0_os_in_data, h_pe0_os_out_data;

  // Device router pins
  logic d_p0_rx_valid, d_p0_rx_sop, d_p0_rx_eop, d_p0_tx_valid;
  logic d_p0_tx_ready, d_p0_tx_sop, d_p0_tx_eop, d_p0_tx_poison;
  logic d_p0_crec_in_valid, d_p0_crec_out_valid, d_p0_link_up, d_p0_link_recovery;
  logic d_p0_lr_req, d_p0_lane_disable, d_p1_rx_valid, d_p1_rx_sop;
  logic d_p1_rx_eop, d_p1_tx_valid, d_p1_tx_ready, d_p1_tx_sop;
  logic d_p1_tx_eop, d_p1_tx_poison, d_p1_crec_in_valid, d_p1_crec_out_valid;
  logic d_p1_link_up, d_p1_link_recovery, d_p1_lr_req, d_p1_lane_disable;
  logic d_p2_rx_valid, d_p2_rx_sop, d_p2_rx_eop, d_p2_tx_valid;
  logic d_p2_tx_ready, d_p2_tx_sop, d_p2_tx_eop, d_p2_tx_poison;
  logic d_p2_crec_in_valid, d_p2_crec_out_valid, d_p2_link_up, d_p2_link_recovery;
  logic d_p2_lr_req, d_p2_lane_disable, d_u0_in_valid, d_u0_in_ready;
  logic d_u0_in_sop, d_u0_in_eop, d_u0_out_valid, d_u0_out_ready;
  logic d_u0_out_sop, d_u0_out_eop, d_u0_remote_term, d_pe0_in_valid;
  logic d_pe0_in_ready, d_pe0_in_sop, d_pe0_in_eop, d_pe0_in_kind;
  logic d_pe0_in_nullify, d_pe0_out_valid, d_pe0_out_sop, d_pe0_out_eop;
  logic d_pe0_out_kind, d_pe0_out_nullify, d_pe0_os_in_valid, d_pe0_os_in_ready;
  logic d_pe0_os_out_valid, d_pe0_ei_in, d_pe0_ei_out, d_pe0_link_up;
  logic d_pe0_tunnel_up, d_pe0_perst_n_in, d_pe0_perst_n_out, d_pe1_in_valid;
  logic d_pe1_in_ready, d_pe1_in_sop, d_pe1_in_eop, d_pe1_in_kind;
  logic d_pe1_in_nullify, d_pe1_out_valid, d_pe1_out_sop, d_pe1_out_eop;
  logic d_pe1_out_kind, d_pe1_out_nullify, d_pe1_os_in_valid, d_pe1_os_in_ready;
  logic d_pe1_os_out_valid, d_pe1_ei_in, d_pe1_ei_out, d_pe1_link_up;
  logic d_pe1_tunnel_up, d_pe1_perst_n_in, d_pe1_perst_n_out, d_wake;
  logic d_sleep_ready;
  logic [255:0] d_p0_rx_data, d_p0_tx_data, d_p1_rx_data, d_p1_tx_data;
  logic [255:0] d_p2_rx_data, d_p2_tx_data, d_u0_in_data, d_u0_out_data;
  logic [255:0] d_pe0_in_data, d_pe0_out_data, d_pe1_in_data, d_pe1_out_data;
  logic [2:0] d_p0_rx_sop_dw, d_p0_rx_eop_dw, d_p0_tx_sop_dw, d_p0_tx_eop_dw;
  logic [2:0] d_p1_rx_sop_dw, d_p1_rx_eop_dw, d_p1_tx_sop_dw, d_p1_tx_eop_dw;
  logic [2:0] d_p2_rx_sop_dw, d_p2_rx_eop_dw, d_p2_tx_sop_dw, d_p2_tx_eop_dw;
  logic [25:0] d_p0_crec_in, d_p0_crec_out, d_p1_crec_in, d_p1_crec_out;
  logic [25:0] d_p2_crec_in, d_p2_crec_out;
  logic [3:0] d_u0_in_kind, d_u0_out_kind;
  logic [5:0] d_u0_in_bytes, d_u0_out_bytes;
  logic [12:0] d_pe0_in_len, d_pe0_out_len, d_pe1_in_len, d_pe1_out_len;
  logic [4:0] d_pe0_in_last, d_pe0_out_last, d_pe0_ltssm, d_pe1_in_last;
  logic [4:0] d_pe1_out_last, d_pe1_ltssm;
  logic [127:0] d_pe0_os_in_data, d_pe0_os_out_data, d_pe1_os_in_data, d_pe1_os_out_data;

  hu_host_router host_router (
      .clk              (clk),
      .rst              (rst),
      .p0_rx_valid      (h_p0_rx_valid),
      .p0_rx_sop        (h_p0_rx_sop),
      .p0_rx_eop        (h_p0_rx_eop),
      .p0_rx_data       (h_p0_rx_data),
      .p0_rx_sop_dw     (h_p0_rx_sop_dw),
      .p0_rx_eop_dw     (h_p0_rx_eop_dw),
      .p0_tx_valid      (h_p0_tx_valid),
      .p0_tx_ready      (h_p0_tx_ready),
      .p0_tx_sop        (h_p0_tx_sop),
      .p0_tx_eop        (h_p0_tx_eop),
      .p0_tx_data       (h_p0_tx_data),
      .p0_tx_sop_dw     (h_p0_tx_sop_dw),
      .p0_tx_eop_dw     (h_p0_tx_eop_dw),
      .p0_tx_poison     (h_p0_tx_poison),
      .p0_crec_in_valid (h_p0_crec_in_valid),
      .p0_crec_in       (h_p0_crec_in),
      .p0_crec_out_valid(h_p0_crec_out_valid),
      .p0_crec_out      (h_p0_crec_out),
      .p0_link_up       (h_p0_link_up),
      .p0_link_recovery (h_p0_link_recovery),
      .p0_lr_req        (h_p0_lr_req),
      .p0_lane_disable  (h_p0_lane_disable),
      .p1_rx_valid      (h_p1_rx_valid),
      .p1_rx_sop        (h_p1_rx_sop),
      .p1_rx_eop        (h_p1_rx_eop),
      .p1_rx_data       (h_p1_rx_data),
      .p1_rx_sop_dw     (h_p1_rx_sop_dw),
      .p1_rx_eop_dw     (h_p1_rx_eop_dw),
      .p1_tx_valid      (h_p1_tx_valid),
      .p1_tx_ready      (h_p1_tx_ready),
      .p1_tx_sop        (h_p1_tx_sop),
      .p1_tx_eop        (h_p1_tx_eop),
      .p1_tx_data       (h_p1_tx_data),
      .p1_tx_sop_dw     (h_p1_tx_sop_dw),
      .p1_tx_eop_dw     (h_p1_tx_eop_dw),
      .p1_tx_poison     (h_p1_tx_poison),
      .p1_crec_in_valid (h_p1_crec_in_valid),
      .p1_crec_in       (h_p1_crec_in),
      .p1_crec_out_valid(h_p1_crec_out_valid),
      .p1_crec_out      (h_p1_crec_out),
      .p1_link_up       (h_p1_link_up),
      .p1_link_recovery (h_p1_link_recovery),
      .p1_lr_req        (h_p1_lr_req),
      .p1_lane_disable  (h_p1_lane_disable),
      .u0_in_valid      (h_u0_in_valid),
      .u0_in_ready      (h_u0_in_ready),
      .u0_in_sop        (h_u0_in_sop),
      .u0_in_eop        (h_u0_in_eop),
      .u0_in_kind       (h_u0_in_kind),
      .u0_in_data       (h_u0_in_data),
      .u0_in_bytes      (h_u0_in_bytes),
      .u0_out_valid     (h_u0_out_valid),
      .u0_out_ready     (h_u0_out_ready),
      .u0_out_sop       (h_u0_out_sop),
      .u0_out_eop       (h_u0_out_eop),
      .u0_out_kind      (h_u0_out_kind),
      .u0_out_data      (h_u0_out_data),
      .u0_out_bytes     (h_u0_out_bytes),
      .u0_remote_term   (h_u0_remote_term),
      .u1_in_valid      (h_u1_in_valid),
      .u1_in_ready      (h_u1_in_ready),
      .u1_in_sop        (h_u1_in_sop),
      .u1_in_eop        (h_u1_in_eop),
      .u1_in_kind       (h_u1_in_kind),
      .u1_in_data       (h_u1_in_data),
      .u1_in_bytes      (h_u1_in_bytes),
      .u1_out_valid     (h_u1_out_valid),
      .u1_out_ready     (h_u1_out_ready),
      .u1_out_sop       (h_u1_out_sop),
      .u1_out_eop       (h_u1_out_eop),
      .u1_out_kind      (h_u1_out_kind),
      .u1_out_data      (h_u1_out_data),
      .u1_out_bytes     (h_u1_out_bytes),
      .u1_remote_term   (h_u1_remote_term),
      .m_axi_arvalid    (h_m_axi_arvalid),
      .m_axi_arready    (h_m_axi_arready),
      .m_axi_arid       (h_m_axi_arid),
      .m_axi_araddr     (h_m_axi_araddr),
      .m_axi_arlen      (h_m_axi_arlen),
      .m_axi_arsize     (h_m_axi_arsize),
      .m_axi_arburst    (h_m_axi_arburst),
      .m_axi_rvalid     (h_m_axi_rvalid),
      .m_axi_rready     (h_m_axi_rready),
      .m_axi_rid        (h_m_axi_rid),
      .m_axi_rdata      (h_m_axi_rdata),
      .m_axi_rresp      (h_m_axi_rresp),
      .m_axi_rlast      (h_m_axi_rlast),
      .m_axi_awvalid    (h_m_axi_awvalid),
      .m_axi_awready    (h_m_axi_awready),
      .m_axi_awid       (h_m_axi_awid),
      .m_axi_awaddr     (h_m_axi_awaddr),
      .m_axi_awlen      (h_m_axi_awlen),
      .m_axi_awsize     (h_m_axi_awsize),
      .m_axi_awburst    (h_m_axi_awburst),
      .m_axi_wvalid     (h_m_axi_wvalid),
      .m_axi_wready     (h_m_axi_wready),
      .m_axi_wdata      (h_m_axi_wdata),
      .m_axi_wstrb      (h_m_axi_wstrb),
      .m_axi_wlast      (h_m_axi_wlast),
      .m_axi_bvalid     (h_m_axi_bvalid),
      .m_axi_bready     (h_m_axi_bready),
      .m_axi_bid        (h_m_axi_bid),
      .m_axi_bresp      (h_m_axi_bresp),
      .s_axil_awvalid   (h_s_axil_awvalid),
      .s_axil_awready   (h_s_axil_awready),
      .s_axil_awaddr    (h_s_axil_awaddr),
      .s_axil_wvalid    (h_s_axil_wvalid),
      .s_axil_wready    (h_s_axil_wready),
      .s_axil_wdata     (h_s_axil_wdata),
      .s_axil_wstrb     (h_s_axil_wstrb),
      .s_axil_bvalid    (h_s_axil_bvalid),
      .s_axil_bready    (h_s_axil_bready),
      .s_axil_bresp     (h_s_axil_bresp),
      .s_axil_arvalid   (h_s_axil_arvalid),
      .s_axil_arready   (h_s_axil_arready),
      .s_axil_araddr    (h_s_axil_araddr),
      .s_axil_rvalid    (h_s_axil_rvalid),
      .s_axil_rready    (h_s_axil_rready),
      .s_axil_rdata     (h_s_axil_rdata),
      .s_axil_rresp     (h_s_axil_rresp),
      .irq              (h_irq),
      .pe0_in_valid     (h_pe0_in_valid),
      .pe0_in_ready     (h_pe0_in_ready),
      .pe0_in_sop       (h_pe0_in_sop),
      .pe0_in_eop       (h_pe0_in_eop),
      .pe0_in_kind      (h_pe0_in_kind),
      .pe0_in_len       (h_pe0_in_len),
      .pe0_in_data      (h_pe0_in_data),
      .pe0_in_last      (h_pe0_in_last),
      .pe0_in_nullify   (h_pe0_in_nullify),
      .pe0_out_valid    (h_pe0_out_valid),
      .pe0_out_sop      (h_pe0_out_sop),
      .pe0_out_eop      (h_pe0_out_eop),
      .pe0_out_kind     (h_pe0_out_kind),
      .pe0_out_len      (h_pe0_out_len),
      .pe0_out_data     (h_pe0_out_data),
      .pe0_out_last     (h_pe0_out_last),
      .pe0_out_nullify  (h_pe0_out_nullify),
      .pe0_os_in_valid  (h_pe0_os_in_valid),
      .pe0_os_in_ready  (h_pe0_os_in_ready),
      .pe0_os_in_data   (h_pe0_os_in_data),
      .pe0_os_out_valid (h_pe0_os_out_valid),
      .pe0_os_out_data  (h_pe0_os_out_data),
      .pe0_ei_in        (h_pe0_ei_in),
      .pe0_ei_out       (h_pe0_ei_out),
      .pe0_ltssm        (h_pe0_ltssm),
      .pe0_link_up      (h_pe0_link_up),
      .pe0_tunnel_up    (h_pe0_tunnel_up),
      .pe0_perst_n_in   (h_pe0_perst_n_in),
      .pe0_perst_n_out  (h_pe0_perst_n_out),
      .wake             (h_wake),
      .sleep_ready      (h_sleep_ready)
  );

  hu_device_router device_router (
      .clk              (clk),
      .rst              (rst),
      .p0_rx_valid      (d_p0_rx_valid),
      .p0_rx_sop        (d_p0_rx_sop),
      .p0_rx_eop        (d_p0_rx_eop),
      .p0_rx_data       (d_p0_rx_data),
      .p0_rx_sop_dw     (d_p0_rx_sop_dw),
      .p0_rx_eop_dw     (d_p0_rx_eop_dw),
      .p0_tx_valid      (d_p0_tx_valid),
      .p0_tx_ready      (d_p0_tx_ready),
      .p0_tx_sop        (d_p0_tx_sop),
      .p0_tx_eop        (d_p0_tx_eop),
      .p0_tx_data       (d_p0_tx_data),
      .p0_tx_sop_dw     (d_p0_tx_sop_dw),
      .p0_tx_eop_dw     (d_p0_tx_eop_dw),
      .p0_tx_poison     (d_p0_tx_poison),
      .p0_crec_in_valid (d_p0_crec_in_valid),
      .p0_crec_in       (d_p0_crec_in),
      .p0_crec_out_valid(d_p0_crec_out_valid),
      .p0_crec_out      (d_p0_crec_out),
      .p0_link_up       (d_p0_link_up),
      .p0_link_recovery (d_p0_link_recovery),
      .p0_lr_req        (d_p0_lr_req),
      .p0_lane_disable  (d_p0_lane_disable),
      .p1_rx_valid      (d_p1_rx_valid),
      .p1_rx_sop        (d_p1_rx_sop),
      .p1_rx_eop        (d_p1_rx_eop),
      .p1_rx_data       (d_p1_rx_data),
      .p1_rx_sop_dw     (d_p1_rx_sop_dw),
      .p1_rx_eop_dw     (d_p1_rx_eop_dw),
      .p1_tx_valid      (d_p1_tx_valid),
      .p1_tx_ready      (d_p1_tx_ready),
      .p1_tx_sop        (d_p1_tx_sop),
      .p1_tx_eop        (d_p1_tx_eop),
      .p1_tx_data       (d_p1_tx_data),
      .p1_tx_sop_dw     (d_p1_tx_sop_dw),
      .p1_tx_eop_dw     (d_p1_tx_eop_dw),
      .p1_tx_poison     (d_p1_tx_poison),
      .p1_crec_in_valid (d_p1_crec_in_valid),
      .p1_crec_in       (d_p1_crec_in),
      .p1_crec_out_valid(d_p1_crec_out_valid),
      .p1_crec_out      (d_p1_crec_out),
      .p1_link_up       (d_p1_link_up),
      .p1_link_recovery (d_p1_link_recovery),
      .p1_lr_req        (d_p1_lr_req),
      .p1_lane_disable  (d_p1_lane_disable),
      .p2_rx_valid      (d_p2_rx_valid),
      .p2_rx_sop        (d_p2_rx_sop),
      .p2_rx_eop        (d_p2_rx_eop),
      .p2_rx_data       (d_p2_rx_data),
      .p2_rx_sop_dw     (d_p2_rx_sop_dw),
      .p2_rx_eop_dw     (d_p2_rx_eop_dw),
      .p2_tx_valid      (d_p2_tx_valid),
      .p2_tx_ready      (d_p2_tx_ready),
      .p2_tx_sop        (d_p2_tx_sop),
      .p2_tx_eop        (d_p2_tx_eop),
      .p2_tx_data       (d_p2_tx_data),
      .p2_tx_sop_dw     (d_p2_tx_sop_dw),
      .p2_tx_eop_dw     (d_p2_tx_eop_dw),
      .p2_tx_poison     (d_p2_tx_poison),
      .p2_crec_in_valid (d_p2_crec_in_valid),
      .p2_crec_in       (d_p2_crec_in),
      .p2_crec_out_valid(d_p2_crec_out_valid),
      .p2_crec_out      (d_p2_crec_out),
      .p2_link_up       (d_p2_link_up),
      .p2_link_recovery (d_p2_link_recovery),
      .p2_lr_req        (d_p2_lr_req),
      .p2_lane_disable  (d_p2_lane_disable),
      .u0_in_valid      (d_u0_in_valid),
      .u0_in_ready      (d_u0_in_ready),
      .u0_in_sop        (d_u0_in_sop),
      .u0_in_eop        (d_u0_in_eop),
      .u0_in_kind       (d_u0_in_kind),
      .u0_in_data       (d_u0_in_data),
      .u0_in_bytes      (d_u0_in_bytes),
      .u0_out_valid     (d_u0_out_valid),
      .u0_out_ready     (d_u0_out_ready),
      .u0_out_sop       (d_u0_out_sop),
      .u0_out_eop       (d_u0_out_eop),
      .u0_out_kind      (d_u0_out_kind),
      .u0_out_data      (d_u0_out_data),
      .u0_out_bytes     (d_u0_out_bytes),
      .u0_remote_term   (d_u0_remote_term),
      .pe0_in_valid     (d_pe0_in_valid),
      .pe0_in_ready     (d_pe0_in_ready),
      .pe0_in_sop       (d_pe0_in_sop),
      .pe0_in_eop       (d_pe0_in_eop),
      .pe0_in_kind      (d_pe0_in_kind),
      .pe0_in_len       (d_pe0_in_len),
      .pe0_in_data      (d_pe0_in_data),
      .pe0_in_last      (d_pe0_in_last),
      .pe0_in_nullify   (d_pe0_in_nullify),
      .pe0_out_valid    (d_pe0_out_valid),
      .pe0_out_sop      (d_pe0_out_sop),
      .pe0_out_eop      (d_pe0_out_eop),
      .pe0_out_kind     (d_pe0_out_kind),
      .pe0_out_len      (d_pe0_out_len),
      .pe0_out_data     (d_pe0_out_data),
      .pe0_out_last     (d_pe0_out_last),
      .pe0_out_nullify  (d_pe0_out_nullify),
      .pe0_os_in_valid  (d_pe0_os_in_valid),
      .pe0_os_in_ready  (d_pe0_os_in_ready),
      .pe0_os_in_data   (d_pe0_os_in_data),
      .pe0_os_out_valid (d_pe0_os_out_valid),
      .pe0_os_out_data  (d_pe0_os_out_data),
      .pe0_ei_in        (d_pe0_ei_in),
      .pe0_ei_out       (d_pe0_ei_out),
      .pe0_ltssm        (d_pe0_ltssm),
      .pe0_link_up      (d_pe0_link_up),
      .pe0_tunnel_up    (d_pe0_tunnel_up),
      .pe0_perst_n_in   (d_pe0_perst_n_in),
      .pe0_perst_n_out  (d_pe0_perst_n_out),
      .pe1_in_valid     (d_pe1_in_valid),
      .pe1_in_ready     (d_pe1_in_ready),
      .pe1_in_sop       (d_pe1_in_sop),
      .pe1_in_eop       (d_pe1_in_eop),
      .pe1_in_kind      (d_pe1_in_kind),
      .pe1_in_len       (d_pe1_in_len),
      .pe1_in_data      (d_pe1_in_data),
      .pe1_in_last      (d_pe1_in_last),
      .pe1_in_nullify   (d_pe1_in_nullify),
      .pe1_out_valid    (d_pe1_out_valid),
      .pe1_out_sop      (d_pe1_out_sop),
      .pe1_out_eop      (d_pe1_out_eop),
      .pe1_out_kind     (d_pe1_out_kind),
      .pe1_out_len      (d_pe1_out_len),
      .pe1_out_data     (d_pe1_out_data),
      .pe1_out_last     (d_pe1_out_last),
      .pe1_out_nullify  (d_pe1_out_nullify),
      .pe1_os_in_valid  (d_pe1_os_in_valid),
      .pe1_os_in_ready  (d_pe1_os_in_ready),
      .pe1_os_in_data   (d_pe1_os_in_data),
      .pe1_os_out_valid (d_pe1_os_out_valid),
      .pe1_os_out_data  (d_pe1_os_out_data),
      .pe1_ei_in        (d_pe1_ei_in),
      .pe1_ei_out       (d_pe1_ei_out),
      .pe1_ltssm        (d_pe1_ltssm),
      .pe1_link_up      (d_pe1_link_up),
      .pe1_tunnel_up    (d_pe1_tunnel_up),
      .pe1_perst_n_in   (d_pe1_perst_n_in),
      .pe1_perst_n_out  (d_pe1_perst_n_out),
      .wake             (d_wake),
      .sleep_ready      (d_sleep_ready)
  );

  // Ports with no partner. A test may raise link_up on them to plug one
  // in, which is all a Hot Plug Event needs.
  logic h_p1_plugged = 0;
  logic d_p1_plugged = 0;
  logic d_p2_plugged = 0;
  assign h_wake = 0;
  assign d_wake = 0;
  always_comb begin
    {h_p1_rx_valid, h_p1_rx_sop, h_p1_rx_eop, h_p1_rx_sop_dw, h_p1_rx_eop_dw} = '0;
    {h_p1_rx_data, h_p1_tx_ready, h_p1_crec_in_valid, h_p1_crec_in} = '0;
    {h_p1_link_up, h_p1_link_recovery} = {h_p1_plugged, 1'b0};
    {d_p1_rx_valid, d_p1_rx_sop, d_p1_rx_eop, d_p1_rx_sop_dw, d_p1_rx_eop_dw} = '0;
    {d_p1_rx_data, d_p1_tx_ready, d_p1_crec_in_valid, d_p1_crec_in} = '0;
    {d_p1_link_up, d_p1_link_recovery} = {d_p1_plugged, 1'b0};
    {d_p2_rx_valid, d_p2_rx_sop, d_p2_rx_eop, d_p2_rx_sop_dw, d_p2_rx_eop_dw} = '0;
    {d_p2_rx_data, d_p2_tx_ready, d_p2_crec_in_valid, d_p2_crec_in} = '0;
    {d_p2_link_up, d_p2_link_recovery} = {d_p2_plugged, 1'b0};
  end

  hu_sys_link cable (
      .clk             (clk),
      .rst             (rst),
      .a_rx_valid      (h_p0_rx_valid),
      .a_rx_sop        (h_p0_rx_sop),
      .a_rx_sop_dw     (h_p0_rx_sop_dw),
      .a_rx_eop        (h_p0_rx_eop),
      .a_rx_eop_dw     (h_p0_rx_eop_dw),
      .a_rx_data       (h_p0_rx_data),
      .a_tx_valid      (h_p0_tx_valid),
      .a_tx_ready      (h_p0_tx_ready),
      .a_tx_sop        (h_p0_tx_sop),
      .a_tx_sop_dw     (h_p0_tx_sop_dw),
      .a_tx_eop        (h_p0_tx_eop),
      .a_tx_eop_dw     (h_p0_tx_eop_dw),
      .a_tx_data       (h_p0_tx_data),
      .a_tx_poison     (h_p0_tx_poison),
      .a_crec_in_valid (h_p0_crec_in_valid),
      .a_crec_in       (h_p0_crec_in),
      .a_crec_out_valid(h_p0_crec_out_valid),
      .a_crec_out      (h_p0_crec_out),
      .a_link_up       (h_p0_link_up),
      .a_link_recovery (h_p0_link_recovery),
      .a_lr_req        (h_p0_lr_req),
      .b_rx_valid      (d_p0_rx_valid),
      .b_rx_sop        (d_p0_rx_sop),
      .b_rx_sop_dw     (d_p0_rx_sop_dw),
      .b_rx_eop        (d_p0_rx_eop),
      .b_rx_eop_dw     (d_p0_rx_eop_dw),
      .b_rx_data       (d_p0_rx_data),
      .b_tx_valid      (d_p0_tx_valid),
      .b_tx_ready      (d_p0_tx_ready),
      .b_tx_sop        (d_p0_tx_sop),
      .b_tx_sop_dw     (d_p0_tx_sop_dw),
      .b_tx_eop        (d_p0_tx_eop),
      .b_tx_eop_dw     (d_p0_tx_eop_dw),
      .b_tx_data       (d_p0_tx_data),
      .b_tx_poison     (d_p0_tx_poison),
      .b_crec_in_valid (d_p0_crec_in_valid),
      .b_crec_in       (d_p0_crec_in),
      .b_crec_out_valid(d_p0_crec_out_valid),
      .b_crec_out      (d_p0_crec_out),
      .b_link_up       (d_p0_link_up),
      .b_link_recovery (d_p0_link_recovery),
      .b_lr_req        (d_p0_lr_req)
  );

  hu_tb_u3 #(
      .Name("host usb3 adapter 6")
  ) host_usb (
      .clk        (clk),
      .rst        (rst),
      .in_valid   (h_u0_in_valid),
      .in_ready   (h_u0_in_ready),
      .in_sop     (h_u0_in_sop),
      .in_eop     (h_u0_in_eop),
      .in_kind    (h_u0_in_kind),
      .in_data    (h_u0_in_data),
      .in_bytes   (h_u0_in_bytes),
      .out_valid  (h_u0_out_valid),
      .out_ready  (h_u0_out_ready),
      .out_sop    (h_u0_out_sop),
      .out_eop    (h_u0_out_eop),
      .out_kind   (h_u0_out_kind),
      .out_data   (h_u0_out_data),
      .out_bytes  (h_u0_out_bytes),
      .remote_term(h_u0_remote_term)
  );

  hu_tb_u3 #(
      .Name("host usb3 adapter 7")
  ) host_usb_idle (
      .clk        (clk),
      .rst        (rst),
      .in_valid   (h_u1_in_valid),
      .in_ready   (h_u1_in_ready),
      .in_sop     (h_u1_in_sop),
      .in_eop     (h_u1_in_eop),
      .in_kind    (h_u1_in_kind),
      .in_data    (h_u1_in_data),
      .in_bytes   (h_u1_in_bytes),
      .out_valid  (h_u1_out_valid),
      .out_ready  (h_u1_out_ready),
      .out_sop    (h_u1_out_sop),
      .out_eop    (h_u1_out_eop),
      .out_kind   (h_u1_out_kind),
      .out_data   (h_u1_out_data),
      .out_bytes  (h_u1_out_bytes),
      .remote_term(h_u1_remote_term)
  );

  hu_tb_u3 #(
      .Name("device usb3 adapter 7")
  ) device_usb (
      .clk        (clk),
      .rst        (rst),
      .in_valid   (d_u0_in_valid),
      .in_ready   (d_u0_in_ready),
      .in_sop     (d_u0_in_sop),
      .in_eop     (d_u0_in_eop),
      .in_kind    (d_u0_in_kind),
      .in_data    (d_u0_in_data),
      .in_bytes   (d_u0_in_bytes),
      .out_valid  (d_u0_out_valid),
      .out_ready  (d_u0_out_ready),
      .out_sop    (d_u0_out_sop),
      .out_eop    (d_u0_out_eop),
      .out_kind   (d_u0_out_kind),
      .out_data   (d_u0_out_data),
      .out_bytes  (d_u0_out_bytes),
      .remote_term(d_u0_remote_term)
  );

  hu_sys_pcie #(
      .Name("host pcie adapter 8")
  ) host_pcie (
      .clk         (clk),
      .rst         (rst),
      .in_valid    (h_pe0_in_valid),
      .in_ready    (h_pe0_in_ready),
      .in_sop      (h_pe0_in_sop),
      .in_eop      (h_pe0_in_eop),
      .in_kind     (h_pe0_in_kind),
      .in_len      (h_pe0_in_len),
      .in_data     (h_pe0_in_data),
      .in_last     (h_pe0_in_last),
      .in_nullify  (h_pe0_in_nullify),
      .out_valid   (h_pe0_out_valid),
      .out_sop     (h_pe0_out_sop),
      .out_eop     (h_pe0_out_eop),
      .out_kind    (h_pe0_out_kind),
      .out_len     (h_pe0_out_len),
      .out_data    (h_pe0_out_data),
      .out_last    (h_pe0_out_last),
      .out_nullify (h_pe0_out_nullify),
      .os_in_valid (h_pe0_os_in_valid),
      .os_in_ready (h_pe0_os_in_ready),
      .os_in_data  (h_pe0_os_in_data),
      .os_out_valid(h_pe0_os_out_valid),
      .os_out_data (h_pe0_os_out_data),
      .ei_in       (h_pe0_ei_in),
      .ei_out      (h_pe0_ei_out),
      .ltssm       (h_pe0_ltssm),
      .link_up     (h_pe0_link_up),
      .tunnel_up   (h_pe0_tunnel_up),
      .perst_n_in  (h_pe0_perst_n_in),
      .perst_n_out (h_pe0_perst_n_out)
  );

  hu_sys_pcie #(
      .Name("device pcie adapter 8")
  ) device_pcie_up (
      .clk         (clk),
      .rst         (rst),
      .in_valid    (d_pe0_in_valid),
      .in_ready    (d_pe0_in_ready),
      .in_sop      (d_pe0_in_sop),
      .in_eop      (d_pe0_in_eop),
      .in_kind     (d_pe0_in_kind),
      .in_len      (d_pe0_in_len),
      .in_data     (d_pe0_in_data),
      .in_last     (d_pe0_in_last),
      .in_nullify  (d_pe0_in_nullify),
      .out_valid   (d_pe0_out_valid),
      .out_sop     (d_pe0_out_sop),
      .out_eop     (d_pe0_out_eop),
      .out_kind    (d_pe0_out_kind),
      .out_len     (d_pe0_out_len),
      .out_data    (d_pe0_out_data),
      .out_last    (d_pe0_out_last),
      .out_nullify (d_pe0_out_nullify),
      .os_in_valid (d_pe0_os_in_valid),
      .os_in_ready (d_pe0_os_in_ready),
      .os_in_data  (d_pe0_os_in_data),
      .os_out_valid(d_pe0_os_out_valid),
      .os_out_data (d_pe0_os_out_data),
      .ei_in       (d_pe0_ei_in),
      .ei_out      (d_pe0_ei_out),
      .ltssm       (d_pe0_ltssm),
      .link_up     (d_pe0_link_up),
      .tunnel_up   (d_pe0_tunnel_up),
      .perst_n_in  (d_pe0_perst_n_in),
      .perst_n_out (d_pe0_perst_n_out)
  );

  hu_sys_pcie #(
      .Name("device pcie adapter 9")
  ) device_pcie_down (
      .clk         (clk),
      .rst         (rst),
      .in_valid    (d_pe1_in_valid),
      .in_ready    (d_pe1_in_ready),
      .in_sop      (d_pe1_in_sop),
      .in_eop      (d_pe1_in_eop),
      .in_kind     (d_pe1_in_kind),
      .in_len      (d_pe1_in_len),
      .in_data     (d_pe1_in_data),
      .in_last     (d_pe1_in_last),
      .in_nullify  (d_pe1_in_nullify),
      .out_valid   (d_pe1_out_valid),
      .out_sop     (d_pe1_out_sop),
      .out_eop     (d_pe1_out_eop),
      .out_kind    (d_pe1_out_kind),
      .out_len     (d_pe1_out_len),
      .out_data    (d_pe1_out_data),
      .out_last    (d_pe1_out_last),
      .out_nullify (d_pe1_out_nullify),
      .os_in_valid (d_pe1_os_in_valid),
      .os_in_ready (d_pe1_os_in_ready),
      .os_in_data  (d_pe1_os_in_data),
      .os_out_valid(d_pe1_os_out_valid),
      .os_out_data (d_pe1_os_out_data),
      .ei_in       (d_pe1_ei_in),
      .ei_out      (d_pe1_ei_out),
      .ltssm       (d_pe1_ltssm),
      .link_up     (d_pe1_link_up),
      .tunnel_up   (d_pe1_tunnel_up),
      .perst_n_in  (d_pe1_perst_n_in),
      .perst_n_out (d_pe1_perst_n_out)
  );

  hu_tb_cm cm (
      .clk           (clk),
      .rst           (rst),
      .m_axi_arvalid (h_m_axi_arvalid),
      .m_axi_arready (h_m_axi_arready),
      .m_axi_arid    (h_m_axi_arid),
      .m_axi_araddr  (h_m_axi_araddr),
      .m_axi_arlen   (h_m_axi_arlen),
      .m_axi_arsize  (h_m_axi_arsize),
      .m_axi_arburst (h_m_axi_arburst),
      .m_axi_rvalid  (h_m_axi_rvalid),
      .m_axi_rready  (h_m_axi_rready),
      .m_axi_rid     (h_m_axi_rid),
      .m_axi_rdata   (h_m_axi_rdata),
      .m_axi_rresp   (h_m_axi_rresp),
      .m_axi_rlast   (h_m_axi_rlast),
      .m_axi_awvalid (h_m_axi_awvalid),
      .m_axi_awready (h_m_axi_awready),
      .m_axi_awid    (h_m_axi_awid),
      .m_axi_awaddr  (h_m_axi_awaddr),
      .m_axi_awlen   (h_m_axi_awlen),
      .m_axi_awsize  (h_m_axi_awsize),
      .m_axi_awburst (h_m_axi_awburst),
      .m_axi_wvalid  (h_m_axi_wvalid),
      .m_axi_wready  (h_m_axi_wready),
      .m_axi_wdata   (h_m_axi_wdata),
      .m_axi_wstrb   (h_m_axi_wstrb),
      .m_axi_wlast   (h_m_axi_wlast),
      .m_axi_bvalid  (h_m_axi_bvalid),
      .m_axi_bready  (h_m_axi_bready),
      .m_axi_bid     (h_m_axi_bid),
      .m_axi_bresp   (h_m_axi_bresp),
      .s_axil_awvalid(h_s_axil_awvalid),
      .s_axil_awready(h_s_axil_awready),
      .s_axil_awaddr (h_s_axil_awaddr),
      .s_axil_wvalid (h_s_axil_wvalid),
      .s_axil_wready (h_s_axil_wready),
      .s_axil_wdata  (h_s_axil_wdata),
      .s_axil_wstrb  (h_s_axil_wstrb),
      .s_axil_bvalid (h_s_axil_bvalid),
      .s_axil_bready (h_s_axil_bready),
      .s_axil_bresp  (h_s_axil_bresp),
      .s_axil_arvalid(h_s_axil_arvalid),
      .s_axil_arready(h_s_axil_arready),
      .s_axil_araddr (h_s_axil_araddr),
      .s_axil_rvalid (h_s_axil_rvalid),
      .s_axil_rready (h_s_axil_rready),
      .s_axil_rdata  (h_s_axil_rdata),
      .s_axil_rresp  (h_s_axil_rresp),
      .irq           (h_irq)
  );

  `include "hu_sys_env.svh"

endmodule
