module hu_cfg
  import hu_pkg::*;
  import hu_own_pkg::*;
  import hu_build_pkg::*;
#(
    parameter build_e Build = BuildHost
) (
    input logic clk,
    input logic rst,

    hu_cfg_if.cfg   req,
    hu_ptcfg_if.cfg pt [NumAdp],

    output rtr_ctl_t                  rtr,
    output adp_ctl_t                  adp_ctl    [  NumAdp],
    input  lane_state_e               lane_state [  NumAdp],
    input  logic         [NumAdp-1:0] remote_term,
           hu_cnt_if.dst              cnt        [3*NumAdp],

    input  logic upstream_loss,
    input  logic wake,
    output logic sleep_ready
);

  assign req.req_ready  = !rst;
  assign req.resp_valid = 1'b0;
  assign req.resp_err   = 1'b0;
  assign req.resp_rdata = '0;

  for (genvar a = 0; a < NumAdp; a++) begin : g_adp
    assign pt[a].wr_valid = 1'b0;
    assign pt[a].wr_hopid = '0;
    assign pt[a].wr_mask = '0;
    assign pt[a].wr_entry = '0;
    assign pt[a].rd_valid = 1'b0;
    assign pt[a].rd_hopid = '0;
    assign adp_ctl[a] = '0;
  end

  assign rtr = '0;
  assign sleep_ready = 1'b0;

endmodule
