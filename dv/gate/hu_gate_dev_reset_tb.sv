// Device netlist from unknown state: every control output must be known once
// the reset has been held
module hu_gate_dev_reset_tb;

  localparam int unsigned ResetCycles = 16;
  localparam int unsigned CheckCycles = 64;

  logic clk = 0;
  logic rst = 1;
  always #1 clk = ~clk;

  // Inputs, held idle
  logic p0_rx_valid = '0;
  logic p0_rx_sop = '0;
  logic p0_rx_eop = '0;
  logic [255:0] p0_rx_data = '0;
  logic [2:0] p0_rx_sop_dw = '0;
  logic [2:0] p0_rx_eop_dw = '0;
  logic p0_tx_ready = '0;
  logic p0_crec_in_valid = '0;
  logic [25:0] p0_crec_in = '0;
  logic p0_link_up = '0;
  logic p0_link_recovery = '0;
  logic p1_rx_valid = '0;
  logic p1_rx_sop = '0;
  logic p1_rx_eop = '0;
  logic [255:0] p1_rx_data = '0;
  logic [2:0] p1_rx_sop_dw = '0;
  logic [2:0] p1_rx_eop_dw = '0;
  logic p1_tx_ready = '0;
  logic p1_crec_in_valid = '0;
  logic [25:0] p1_crec_in = '0;
  logic p1_link_up = '0;
  logic p1_link_recovery = '0;
  logic p2_rx_valid = '0;
  logic p2_rx_sop = '0;
  logic p2_rx_eop = '0;
  logic [255:0] p2_rx_data = '0;
  logic [2:0] p2_rx_sop_dw = '0;
  logic [2:0] p2_rx_eop_dw = '0;
  logic p2_tx_ready = '0;
  logic p2_crec_in_valid = '0;
  logic [25:0] p2_crec_in = '0;
  logic p2_link_up = '0;
  logic p2_link_recovery = '0;
  logic u0_in_valid = '0;
  logic u0_in_sop = '0;
  logic u0_in_eop = '0;
  logic [3:0] u0_in_kind = '0;
  logic [255:0] u0_in_data = '0;
  logic [5:0] u0_in_bytes = '0;
  logic u0_out_ready = '0;
  logic pe0_in_valid = '0;
  logic pe0_in_sop = '0;
  logic pe0_in_eop = '0;
  logic pe0_in_kind = '0;
  logic [12:0] pe0_in_len = '0;
  logic [255:0] pe0_in_data = '0;
  logic [4:0] pe0_in_last = '0;
  logic pe0_in_nullify = '0;
  logic pe0_os_in_valid = '0;
  logic [127:0] pe0_os_in_data = '0;
  logic pe0_ei_in = '1;
  logic [4:0] pe0_ltssm = '0;
  logic pe0_link_up = '0;
  logic pe0_perst_n_in = '1;
  logic pe1_in_valid = '0;
  logic pe1_in_sop = '0;
  logic pe1_in_eop = '0;
  logic pe1_in_kind = '0;
  logic [12:0] pe1_in_len = '0;
  logic [255:0] pe1_in_data = '0;
  logic [4:0] pe1_in_last = '0;
  logic pe1_in_nullify = '0;
  logic pe1_os_in_valid = '0;
  logic [127:0] pe1_os_in_data = '0;
  logic pe1_ei_in = '1;
  logic [4:0] pe1_ltssm = '0;
  logic pe1_link_up = '0;
  logic pe1_perst_n_in = '1;
  logic wake = '0;

  // Outputs
  logic p0_tx_valid;
  logic p0_tx_sop;
  logic p0_tx_eop;
  logic [255:0] p0_tx_data;
  logic [2:0] p0_tx_sop_dw;
  logic [2:0] p0_tx_eop_dw;
  logic p0_tx_poison;
  logic p0_crec_out_valid;
  logic [25:0] p0_crec_out;
  logic p0_lr_req;
  logic p0_lane_disable;
  logic p1_tx_valid;
  logic p1_tx_sop;
  logic p1_tx_eop;
  logic [255:0] p1_tx_data;
  logic [2:0] p1_tx_sop_dw;
  logic [2:0] p1_tx_eop_dw;
  logic p1_tx_poison;
  logic p1_crec_out_valid;
  logic [25:0] p1_crec_out;
  logic p1_lr_req;
  logic p1_lane_disable;
  logic p2_tx_valid;
  logic p2_tx_sop;
  logic p2_tx_eop;
  logic [255:0] p2_tx_data;
  logic [2:0] p2_tx_sop_dw;
  logic [2:0] p2_tx_eop_dw;
  logic p2_tx_poison;
  logic p2_crec_out_valid;
  logic [25:0] p2_crec_out;
  logic p2_lr_req;
  logic p2_lane_disable;
  logic u0_in_ready;
  logic u0_out_valid;
  logic u0_out_sop;
  logic u0_out_eop;
  logic [3:0] u0_out_kind;
  logic [255:0] u0_out_data;
  logic [5:0] u0_out_bytes;
  logic u0_remote_term;
  logic pe0_in_ready;
  logic pe0_out_valid;
  logic pe0_out_sop;
  logic pe0_out_eop;
  logic pe0_out_kind;
  logic [12:0] pe0_out_len;
  logic [255:0] pe0_out_data;
  logic [4:0] pe0_out_last;
  logic pe0_out_nullify;
  logic pe0_os_in_ready;
  logic pe0_os_out_valid;
  logic [127:0] pe0_os_out_data;
  logic pe0_ei_out;
  logic pe0_tunnel_up;
  logic pe0_perst_n_out;
  logic pe1_in_ready;
  logic pe1_out_valid;
  logic pe1_out_sop;
  logic pe1_out_eop;
  logic pe1_out_kind;
  logic [12:0] pe1_out_len;
  logic [255:0] pe1_out_data;
  logic [4:0] pe1_out_last;
  logic pe1_out_nullify;
  logic pe1_os_in_ready;
  logic pe1_os_out_valid;
  logic [127:0] pe1_os_out_data;
  logic pe1_ei_out;
  logic pe1_tunnel_up;
  logic pe1_perst_n_out;
  logic sleep_ready;

  hu_device_router dut (.*);

  int errors = 0;

  task automatic check_known(input string name, input logic value, input int cycle);
    if ($isunknown(value)) begin
      $error("%s is unknown at cycle %0d after reset", name, cycle);
      errors++;
    end
  endtask

  task automatic check_controls(input int cycle);
    check_known("p0_tx_valid", p0_tx_valid, cycle);
    check_known("p0_tx_sop", p0_tx_sop, cycle);
    check_known("p0_tx_eop", p0_tx_eop, cycle);
    check_known("p0_tx_poison", p0_tx_poison, cycle);
    check_known("p0_crec_out_valid", p0_crec_out_valid, cycle);
    check_known("p0_lr_req", p0_lr_req, cycle);
    check_known("p0_lane_disable", p0_lane_disable, cycle);
    check_known("p1_tx_valid", p1_tx_valid, cycle);
    check_known("p1_tx_sop", p1_tx_sop, cycle);
    check_known("p1_tx_eop", p1_tx_eop, cycle);
    check_known("p1_tx_poison", p1_tx_poison, cycle);
    check_known("p1_crec_out_valid", p1_crec_out_valid, cycle);
    check_known("p1_lr_req", p1_lr_req, cycle);
    check_known("p1_lane_disable", p1_lane_disable, cycle);
    check_known("p2_tx_valid", p2_tx_valid, cycle);
    check_known("p2_tx_sop", p2_tx_sop, cycle);
    check_known("p2_tx_eop", p2_tx_eop, cycle);
    check_known("p2_tx_poison", p2_tx_poison, cycle);
    check_known("p2_crec_out_valid", p2_crec_out_valid, cycle);
    check_known("p2_lr_req", p2_lr_req, cycle);
    check_known("p2_lane_disable", p2_lane_disable, cycle);
    check_known("u0_in_ready", u0_in_ready, cycle);
    check_known("u0_out_valid", u0_out_valid, cycle);
    check_known("u0_out_sop", u0_out_sop, cycle);
    check_known("u0_out_eop", u0_out_eop, cycle);
    check_known("u0_remote_term", u0_remote_term, cycle);
    check_known("pe0_in_ready", pe0_in_ready, cycle);
    check_known("pe0_out_valid", pe0_out_valid, cycle);
    check_known("pe0_out_sop", pe0_out_sop, cycle);
    check_known("pe0_out_eop", pe0_out_eop, cycle);
    check_known("pe0_out_nullify", pe0_out_nullify, cycle);
    check_known("pe0_os_in_ready", pe0_os_in_ready, cycle);
    check_known("pe0_os_out_valid", pe0_os_out_valid, cycle);
    check_known("pe0_ei_out", pe0_ei_out, cycle);
    check_known("pe0_tunnel_up", pe0_tunnel_up, cycle);
    check_known("pe0_perst_n_out", pe0_perst_n_out, cycle);
    check_known("pe1_in_ready", pe1_in_ready, cycle);
    check_known("pe1_out_valid", pe1_out_valid, cycle);
    check_known("pe1_out_sop", pe1_out_sop, cycle);
    check_known("pe1_out_eop", pe1_out_eop, cycle);
    check_known("pe1_out_nullify", pe1_out_nullify, cycle);
    check_known("pe1_os_in_ready", pe1_os_in_ready, cycle);
    check_known("pe1_os_out_valid", pe1_os_out_valid, cycle);
    check_known("pe1_ei_out", pe1_ei_out, cycle);
    check_known("pe1_tunnel_up", pe1_tunnel_up, cycle);
    check_known("pe1_perst_n_out", pe1_perst_n_out, cycle);
    check_known("sleep_ready", sleep_ready, cycle);
  endtask

  initial begin
    repeat (ResetCycles) @(posedge clk);
    @(negedge clk);
    check_controls(0);
    rst = 0;
    for (int cycle = 1; cycle <= CheckCycles; cycle++) begin
      @(negedge clk);
      check_controls(cycle);
    end
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d unknown control outputs", errors);
    $finish;
  end

endmodule
