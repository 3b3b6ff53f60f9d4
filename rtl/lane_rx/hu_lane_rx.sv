// Lane ingress
module hu_lane_rx #(
    parameter hu_build_pkg::build_e Build = hu_build_pkg::BuildHost,
    parameter int unsigned Adp = 1
) (
    input  logic             clk,
    input  logic             rst,
    input  logic             clear,
           hu_lane_rx_if.dst lane,
           hu_link_if.user   link,
           hu_lookup_if.user lookup,
           hu_pathev_if.dst  pathev,
           hu_enq_if.src     enq,
           hu_cret_if.rx     cret,
           hu_crec_if.src    crec,
    output logic             lr_req,
           hu_cnt_if.src     cnt
);

  assign lookup.req = 1'b0;
  assign lookup.hopid = '0;
  assign enq.valid = 1'b0;
  assign enq.sop = 1'b0;
  assign enq.eop = 1'b0;
  assign enq.data = '0;
  assign enq.desc = '0;
  assign enq.poison = 1'b0;
  assign cret.occ_req = 1'b0;
  assign cret.occ_hopid = '0;
  assign crec.valid = 1'b0;
  assign crec.rec = '0;
  assign lr_req = 1'b0;
  assign cnt.err_inc = '0;
  assign cnt.set_valid = 1'b0;
  assign cnt.set_id = '0;
  assign cnt.set_kind = hu_own_pkg::SetPackets;

endmodule
