// Device router: flat ports around the core and the protocol adapters
module hu_device_router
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

    // USB4 port 2
    input  logic         p2_rx_valid,
    input  logic         p2_rx_sop,
    input  logic         p2_rx_eop,
    input  logic [255:0] p2_rx_data,
    input  logic [  2:0] p2_rx_sop_dw,
    input  logic [  2:0] p2_rx_eop_dw,
    output logic         p2_tx_valid,
    input  logic         p2_tx_ready,
    output logic         p2_tx_sop,
    output logic         p2_tx_eop,
    output logic [255:0] p2_tx_data,
    output logic [  2:0] p2_tx_sop_dw,
    output logic [  2:0] p2_tx_eop_dw,
    output logic         p2_tx_poison,
    input  logic         p2_crec_in_valid,
    input  logic [ 25:0] p2_crec_in,
    output logic         p2_crec_out_valid,
    output logic [ 25:0] p2_crec_out,
    input  logic         p2_link_up,
    input  logic         p2_link_recovery,
    output logic         p2_lr_req,
    output logic         p2_lane_disable,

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

    // Sleep
    input  logic wake,
    output logic sleep_ready
);

  localparam build_e Build = BuildDevice;
  localparam int unsigned NumP = num_ports(Build);
  localparam int unsigned NumX = num_proto(Build);
  localparam int unsigned NumU3 = 1;

  hu_lane_rx_if lane_rx[NumP] ();
  hu_lane_tx_if lane_tx[NumP] ();
  hu_crec_if crec_in[NumP] ();
  hu_crec_if crec_out[NumP] ();
  hu_enq_if proto_enq[NumX] ();
  hu_egr_if proto_egr[NumX] ();
  hu_lookup_if proto_lookup[NumX] ();
  hu_cnt_if proto_cnt[NumX] ();
  hu_u3_if u3_in[NumU3] ();
  hu_u3_if u3_out[NumU3] ();

  logic [NumP-1:0] link_up;
  logic [NumP-1:0] link_recovery;
  logic [NumP-1:0] lr_req;
  logic [NumP-1:0] lane_disable;
  adp_ctl_t proto_ctl[NumX];
  logic [NumX-1:0] proto_remote_term;
  logic [NumX-1:0] proto_empty;
  logic [7:0] adp_up;
  logic clear;

  // Store status, read only by the bound checker of the top
  /* verilator lint_off UNUSEDSIGNAL */
  logic sleep_idle;
  logic stores_clear;
  logic credits_clear;
  /* verilator lint_on UNUSEDSIGNAL */

  // Port 0
  assign lane_rx[0].valid = p0_rx_valid;
  assign lane_rx[0].sop = p0_rx_sop;
  assign lane_rx[0].eop = p0_rx_eop;
  assign lane_rx[0].data = p0_rx_data;
  assign lane_rx[0].sop_dw = p0_rx_sop_dw;
  assign lane_rx[0].eop_dw = p0_rx_eop_dw;
  assign p0_tx_valid = lane_tx[0].valid;
  assign lane_tx[0].ready = p0_tx_ready;
  assign p0_tx_sop = lane_tx[0].sop;
  assign p0_tx_eop = lane_tx[0].eop;
  assign p0_tx_data = lane_tx[0].data;
  assign p0_tx_sop_dw = lane_tx[0].sop_dw;
  assign p0_tx_eop_dw = lane_tx[0].eop_dw;
  assign p0_tx_poison = lane_tx[0].poison;
  assign crec_in[0].valid = p0_crec_in_valid;
  assign crec_in[0].rec = p0_crec_in;
  assign p0_crec_out_valid = crec_out[0].valid;
  assign p0_crec_out = crec_out[0].rec;
  assign link_up[0] = p0_link_up;
  assign link_recovery[0] = p0_link_recovery;
  assign p0_lr_req = lr_req[0];
  assign p0_lane_disable = lane_disable[0];

  // Port 1
  assign lane_rx[1].valid = p1_rx_valid;
  assign lane_rx[1].sop = p1_rx_sop;
  assign lane_rx[1].eop = p1_rx_eop;
  assign lane_rx[1].data = p1_rx_data;
  assign lane_rx[1].sop_dw = p1_rx_sop_dw;
  assign lane_rx[1].eop_dw = p1_rx_eop_dw;
  assign p1_tx_valid = lane_tx[1].valid;
  assign lane_tx[1].ready = p1_tx_ready;
  assign p1_tx_sop = lane_tx[1].sop;
  assign p1_tx_eop = lane_tx[1].eop;
  assign p1_tx_data = lane_tx[1].data;
  assign p1_tx_sop_dw = lane_tx[1].sop_dw;
  assign p1_tx_eop_dw = lane_tx[1].eop_dw;
  assign p1_tx_poison = lane_tx[1].poison;
  assign crec_in[1].valid = p1_crec_in_valid;
  assign crec_in[1].rec = p1_crec_in;
  assign p1_crec_out_valid = crec_out[1].valid;
  assign p1_crec_out = crec_out[1].rec;
  assign link_up[1] = p1_link_up;
  assign link_recovery[1] = p1_link_recovery;
  assign p1_lr_req = lr_req[1];
  assign p1_lane_disable = lane_disable[1];

  // Port 2
  assign lane_rx[2].valid = p2_rx_valid;
  assign lane_rx[2].sop = p2_rx_sop;
  assign lane_rx[2].eop = p2_rx_eop;
  assign lane_rx[2].data = p2_rx_data;
  assign lane_rx[2].sop_dw = p2_rx_sop_dw;
  assign lane_rx[2].eop_dw = p2_rx_eop_dw;
  assign p2_tx_valid = lane_tx[2].valid;
  assign lane_tx[2].ready = p2_tx_ready;
  assign p2_tx_sop = lane_tx[2].sop;
  assign p2_tx_eop = lane_tx[2].eop;
  assign p2_tx_data = lane_tx[2].data;
  assign p2_tx_sop_dw = lane_tx[2].sop_dw;
  assign p2_tx_eop_dw = lane_tx[2].eop_dw;
  assign p2_tx_poison = lane_tx[2].poison;
  assign crec_in[2].valid = p2_crec_in_valid;
  assign crec_in[2].rec = p2_crec_in;
  assign p2_crec_out_valid = crec_out[2].valid;
  assign p2_crec_out = crec_out[2].rec;
  assign link_up[2] = p2_link_up;
  assign link_recovery[2] = p2_link_recovery;
  assign p2_lr_req = lr_req[2];
  assign p2_lane_disable = lane_disable[2];

  // USB3 adapter 0 (adapter 7)
  assign u3_in[0].valid = u0_in_valid;
  // The USB3 port's ready is held low here while rst is high, so the adapter
  // keeps the reset off its own outputs.
  assign u0_in_ready = u3_in[0].ready && !rst;
  assign u3_in[0].sop = u0_in_sop;
  assign u3_in[0].eop = u0_in_eop;
  assign u3_in[0].kind = u0_in_kind;
  assign u3_in[0].data = u0_in_data;
  assign u3_in[0].bytes = u0_in_bytes;
  assign u0_out_valid = u3_out[0].valid;
  assign u3_out[0].ready = u0_out_ready;
  assign u0_out_sop = u3_out[0].sop;
  assign u0_out_eop = u3_out[0].eop;
  assign u0_out_kind = u3_out[0].kind;
  assign u0_out_data = u3_out[0].data;
  assign u0_out_bytes = u3_out[0].bytes;
  assign u0_remote_term = proto_remote_term[0];

  hu_usb3 #(
      .Build(Build),
      .Adp  (7)
  ) u_usb3_0 (
      .clk        (clk),
      .rst        (rst),
      .clear      (clear),
      .from_link  (u3_in[0]),
      .to_link    (u3_out[0]),
      .lookup     (proto_lookup[0]),
      .enq        (proto_enq[0]),
      .egr        (proto_egr[0]),
      .ctl        (proto_ctl[0]),
      .adp_up     (adp_up),
      .remote_term(proto_remote_term[0]),
      .cnt        (proto_cnt[0]),
      .empty      (proto_empty[0])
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
      .adp_up           (adp_up),
      .clear            (clear),
      .wake             (wake),
      .usb3_activity    (u0_in_valid),
      .sleep_ready      (sleep_ready),
      .sleep_idle       (sleep_idle),
      .stores_clear     (stores_clear),
      .credits_clear    (credits_clear)
  );

endmodule
