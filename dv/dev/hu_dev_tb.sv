// Top-level testbench of the device build; +test=NAME picks the test
module hu_dev_tb;
  import hu_ref_pkg::*;

  logic clk = 0;
  logic rst = 1;
  always #1 clk = ~clk;

  // Router pins
  logic p0_rx_valid, p0_rx_sop, p0_rx_eop;
  logic [255:0] p0_rx_data;
  logic [  2:0] p0_rx_sop_dw, p0_rx_eop_dw;
  logic p0_tx_valid, p0_tx_ready, p0_tx_sop, p0_tx_eop, p0_tx_poison;
  logic [255:0] p0_tx_data;
  logic [  2:0] p0_tx_sop_dw, p0_tx_eop_dw;
  logic p0_crec_in_valid, p0_crec_out_valid;
  logic [25:0] p0_crec_in, p0_crec_out;
  logic p0_link_up, p0_link_recovery, p0_lr_req, p0_lane_disable;
  logic p1_rx_valid, p1_rx_sop, p1_rx_eop;
  logic [255:0] p1_rx_data;
  logic [  2:0] p1_rx_sop_dw, p1_rx_eop_dw;
  logic p1_tx_valid, p1_tx_ready, p1_tx_sop, p1_tx_eop, p1_tx_poison;
  logic [255:0] p1_tx_data;
  logic [  2:0] p1_tx_sop_dw, p1_tx_eop_dw;
  logic p1_crec_in_valid, p1_crec_out_valid;
  logic [25:0] p1_crec_in, p1_crec_out;
  logic p1_link_up, p1_link_recovery, p1_lr_req, p1_lane_disable;
  logic p2_rx_valid, p2_rx_sop, p2_rx_eop;
  logic [255:0] p2_rx_data;
  logic [  2:0] p2_rx_sop_dw, p2_rx_eop_dw;
  logic p2_tx_valid, p2_tx_ready, p2_tx_sop, p2_tx_eop, p2_tx_poison;
  logic [255:0] p2_tx_data;
  logic [  2:0] p2_tx_sop_dw, p2_tx_eop_dw;
  logic p2_crec_in_valid, p2_crec_out_valid;
  logic [25:0] p2_crec_in, p2_crec_out;
  logic p2_link_up, p2_link_recovery, p2_lr_req, p2_lane_disable;
  logic u0_in_valid, u0_in_ready, u0_in_sop, u0_in_eop;
  logic [  3:0] u0_in_kind;
  logic [255:0] u0_in_data;
  logic [  5:0] u0_in_bytes;
  logic u0_out_valid, u0_out_ready, u0_out_sop, u0_out_eop;
  logic [3:0] u0_out_kind;
  logic [255:0] u0_out_data;
  logic [5:0] u0_out_bytes;
  logic u0_remote_term;
  logic wake = 0;
  logic sleep_ready;

  hu_device_router dut (
      .clk              (clk),
      .rst              (rst),
      .p0_rx_valid      (p0_rx_valid),
      .p0_rx_sop        (p0_rx_sop),
      .p0_rx_eop        (p0_rx_eop),
      .p0_rx_data       (p0_rx_data),
      .p0_rx_sop_dw     (p0_rx_sop_dw),
      .p0_rx_eop_dw     (p0_rx_eop_dw),
      .p0_tx_valid      (p0_tx_valid),
      .p0_tx_ready      (p0_tx_ready),
      .p0_tx_sop        (p0_tx_sop),
      .p0_tx_eop        (p0_tx_eop),
      .p0_tx_data       (p0_tx_data),
      .p0_tx_sop_dw     (p0_tx_sop_dw),
      .p0_tx_eop_dw     (p0_tx_eop_dw),
      .p0_tx_poison     (p0_tx_poison),
      .p0_crec_in_valid (p0_crec_in_valid),
      .p0_crec_in       (p0_crec_in),
      .p0_crec_out_valid(p0_crec_out_valid),
      .p0_crec_out      (p0_crec_out),
      .p0_link_up       (p0_link_up),
      .p0_link_recovery (p0_link_recovery),
      .p0_lr_req        (p0_lr_req),
      .p0_lane_disable  (p0_lane_disable),
      .p1_rx_valid      (p1_rx_valid),
      .p1_rx_sop        (p1_rx_sop),
      .p1_rx_eop        (p1_rx_eop),
      .p1_rx_data       (p1_rx_data),
      .p1_rx_sop_dw     (p1_rx_sop_dw),
      .p1_rx_eop_dw     (p1_rx_eop_dw),
      .p1_tx_valid      (p1_tx_valid),
      .p1_tx_ready      (p1_tx_ready),
      .p1_tx_sop        (p1_tx_sop),
      .p1_tx_eop        (p1_tx_eop),
      .p1_tx_data       (p1_tx_data),
      .p1_tx_sop_dw     (p1_tx_sop_dw),
      .p1_tx_eop_dw     (p1_tx_eop_dw),
      .p1_tx_poison     (p1_tx_poison),
      .p1_crec_in_valid (p1_crec_in_valid),
      .p1_crec_in       (p1_crec_in),
      .p1_crec_out_valid(p1_crec_out_valid),
      .p1_crec_out      (p1_crec_out),
      .p1_link_up       (p1_link_up),
      .p1_link_recovery (p1_link_recovery),
      .p1_lr_req        (p1_lr_req),
      .p1_lane_disable  (p1_lane_disable),
      .p2_rx_valid      (p2_rx_valid),
      .p2_rx_sop        (p2_rx_sop),
      .p2_rx_eop        (p2_rx_eop),
      .p2_rx_data       (p2_rx_data),
      .p2_rx_sop_dw     (p2_rx_sop_dw),
      .p2_rx_eop_dw     (p2_rx_eop_dw),
      .p2_tx_valid      (p2_tx_valid),
      .p2_tx_ready      (p2_tx_ready),
      .p2_tx_sop        (p2_tx_sop),
      .p2_tx_eop        (p2_tx_eop),
      .p2_tx_data       (p2_tx_data),
      .p2_tx_sop_dw     (p2_tx_sop_dw),
      .p2_tx_eop_dw     (p2_tx_eop_dw),
      .p2_tx_poison     (p2_tx_poison),
      .p2_crec_in_valid (p2_crec_in_valid),
      .p2_crec_in       (p2_crec_in),
      .p2_crec_out_valid(p2_crec_out_valid),
      .p2_crec_out      (p2_crec_out),
      .p2_link_up       (p2_link_up),
      .p2_link_recovery (p2_link_recovery),
      .p2_lr_req        (p2_lr_req),
      .p2_lane_disable  (p2_lane_disable),
      .u0_in_valid      (u0_in_valid),
      .u0_in_ready      (u0_in_ready),
      .u0_in_sop        (u0_in_sop),
      .u0_in_eop        (u0_in_eop),
      .u0_in_kind       (u0_in_kind),
      .u0_in_data       (u0_in_data),
      .u0_in_bytes      (u0_in_bytes),
      .u0_out_valid     (u0_out_valid),
      .u0_out_ready     (u0_out_ready),
      .u0_out_sop       (u0_out_sop),
      .u0_out_eop       (u0_out_eop),
      .u0_out_kind      (u0_out_kind),
      .u0_out_data      (u0_out_data),
      .u0_out_bytes     (u0_out_bytes),
      .u0_remote_term   (u0_remote_term),
      .wake             (wake),
      .sleep_ready      (sleep_ready)
  );

  hu_tb_lane #(
      .Name("port0")
  ) lane0 (
      .clk           (clk),
      .rst           (rst),
      .rx_valid      (p0_rx_valid),
      .rx_sop        (p0_rx_sop),
      .rx_eop        (p0_rx_eop),
      .rx_data       (p0_rx_data),
      .rx_sop_dw     (p0_rx_sop_dw),
      .rx_eop_dw     (p0_rx_eop_dw),
      .tx_valid      (p0_tx_valid),
      .tx_ready      (p0_tx_ready),
      .tx_sop        (p0_tx_sop),
      .tx_eop        (p0_tx_eop),
      .tx_data       (p0_tx_data),
      .tx_sop_dw     (p0_tx_sop_dw),
      .tx_eop_dw     (p0_tx_eop_dw),
      .tx_poison     (p0_tx_poison),
      .crec_in_valid (p0_crec_in_valid),
      .crec_in       (p0_crec_in),
      .crec_out_valid(p0_crec_out_valid),
      .crec_out      (p0_crec_out),
      .link_up       (p0_link_up),
      .link_recovery (p0_link_recovery),
      .lr_req        (p0_lr_req),
      .lane_disable  (p0_lane_disable)
  );

  hu_tb_lane #(
      .Name("port1")
  ) lane1 (
      .clk           (clk),
      .rst           (rst),
      .rx_valid      (p1_rx_valid),
      .rx_sop        (p1_rx_sop),
      .rx_eop        (p1_rx_eop),
      .rx_data       (p1_rx_data),
      .rx_sop_dw     (p1_rx_sop_dw),
      .rx_eop_dw     (p1_rx_eop_dw),
      .tx_valid      (p1_tx_valid),
      .tx_ready      (p1_tx_ready),
      .tx_sop        (p1_tx_sop),
      .tx_eop        (p1_tx_eop),
      .tx_data       (p1_tx_data),
      .tx_sop_dw     (p1_tx_sop_dw),
      .tx_eop_dw     (p1_tx_eop_dw),
      .tx_poison     (p1_tx_poison),
      .crec_in_valid (p1_crec_in_valid),
      .crec_in       (p1_crec_in),
      .crec_out_valid(p1_crec_out_valid),
      .crec_out      (p1_crec_out),
      .link_up       (p1_link_up),
      .link_recovery (p1_link_recovery),
      .lr_req        (p1_lr_req),
      .lane_disable  (p1_lane_disable)
  );

  hu_tb_lane #(
      .Name("port2")
  ) lane2 (
      .clk           (clk),
      .rst           (rst),
      .rx_valid      (p2_rx_valid),
      .rx_sop        (p2_rx_sop),
      .rx_eop        (p2_rx_eop),
      .rx_data       (p2_rx_data),
      .rx_sop_dw     (p2_rx_sop_dw),
      .rx_eop_dw     (p2_rx_eop_dw),
      .tx_valid      (p2_tx_valid),
      .tx_ready      (p2_tx_ready),
      .tx_sop        (p2_tx_sop),
      .tx_eop        (p2_tx_eop),
      .tx_data       (p2_tx_data),
      .tx_sop_dw     (p2_tx_sop_dw),
      .tx_eop_dw     (p2_tx_eop_dw),
      .tx_poison     (p2_tx_poison),
      .crec_in_valid (p2_crec_in_valid),
      .crec_in       (p2_crec_in),
      .crec_out_valid(p2_crec_out_valid),
      .crec_out      (p2_crec_out),
      .link_up       (p2_link_up),
      .link_recovery (p2_link_recovery),
      .lr_req        (p2_lr_req),
      .lane_disable  (p2_lane_disable)
  );

  hu_tb_u3 #(
      .Name("usb3 adapter 7")
  ) usb (
      .clk        (clk),
      .rst        (rst),
      .in_valid   (u0_in_valid),
      .in_ready   (u0_in_ready),
      .in_sop     (u0_in_sop),
      .in_eop     (u0_in_eop),
      .in_kind    (u0_in_kind),
      .in_data    (u0_in_data),
      .in_bytes   (u0_in_bytes),
      .out_valid  (u0_out_valid),
      .out_ready  (u0_out_ready),
      .out_sop    (u0_out_sop),
      .out_eop    (u0_out_eop),
      .out_kind   (u0_out_kind),
      .out_data   (u0_out_data),
      .out_bytes  (u0_out_bytes),
      .remote_term(u0_remote_term)
  );

  `include "hu_dev_env.svh"
  `include "hu_dev_adapter_tests.svh"

endmodule
