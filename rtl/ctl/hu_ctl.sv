module hu_ctl
  import hu_pkg::*;
  import hu_own_pkg::*;
  import hu_build_pkg::*;
#(
    parameter build_e Build = BuildHost
) (
    input logic clk,
    input logic rst,
    input logic clear,

    hu_egr_if.egress egr,
    hu_enq_if.src    enq,
    hu_cfg_if.ctl    cfg,
    hu_notify_if.dst notify[NumPorts],

    input rtr_ctl_t       rtr,
    input logic     [7:0] adp_up,
    input logic           upstream_loss,

    hu_cnt_if.src cnt
);

  assign egr.room_ret = 1'b0;
  assign egr.ded_ok = '1;
  assign egr.shared_ok = 1'b1;
  assign egr.hold = 1'b0;
  assign egr.discard = 1'b0;

  assign enq.valid = 1'b0;
  assign enq.sop = 1'b0;
  assign enq.eop = 1'b0;
  assign enq.data = '0;
  assign enq.desc = '0;
  assign enq.poison = 1'b0;

  assign cfg.req_valid = 1'b0;
  assign cfg.req_write = 1'b0;
  assign cfg.req_last = 1'b0;
  assign cfg.req_space = CsRouter;
  assign cfg.req_adp = '0;
  assign cfg.req_addr = '0;
  assign cfg.req_wdata = '0;

  for (genvar p = 0; p < NumPorts; p++) begin : g_notify
    assign notify[p].ready = 1'b0;
  end

  assign cnt.err_inc = '0;
  assign cnt.set_valid = 1'b0;
  assign cnt.set_id = '0;
  assign cnt.set_kind = SetPackets;

endmodule
