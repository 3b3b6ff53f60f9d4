// Packet buffer of one adapter
module hu_buf #(
    parameter hu_build_pkg::build_e Build = hu_build_pkg::BuildHost,
    parameter int unsigned Adp = 1
) (
    input logic            clk,
    input logic            rst,
    input logic            clear,
          hu_enq_if.dst    enq,
          hu_enqev_if.src  enqev,
          hu_deq_if.buffer deq,
          hu_pkt_if.src    rd,
          hu_pathev_if.dst pathev,
          hu_cret_if.buffer cret,
          hu_cnt_if.src    cnt
);

  import hu_pkg::*;
  import hu_own_pkg::*;

  assign enq.ready = 1'b0;
  assign enqev.valid = 1'b0;
  assign enqev.out_adp = '0;
  assign enqev.out_hopid = '0;
  assign enqev.in_hopid = '0;
  assign deq.req_ready = 1'b0;
  assign deq.resp_valid = 1'b0;
  assign deq.resp_grant = 1'b0;
  assign deq.resp_len = '0;
  assign rd.valid = 1'b0;
  assign rd.sop = 1'b0;
  assign rd.eop = 1'b0;
  assign rd.data = '0;
  assign rd.desc = '0;
  assign rd.poison = 1'b0;
  assign cret.deq_valid = 1'b0;
  assign cret.deq_hopid = '0;
  assign cret.flush_valid = 1'b0;
  assign cret.flush_hopid = '0;
  assign cret.flush_busy = 1'b0;
  assign cret.drop_valid = 1'b0;
  assign cret.drop_hopid = '0;
  assign cret.occ_count = '0;
  assign cnt.err_inc = '0;
  assign cnt.set_valid = 1'b0;
  assign cnt.set_id = '0;
  assign cnt.set_kind = SetPackets;

endmodule
