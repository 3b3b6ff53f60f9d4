// USB3 protocol adapter
module hu_usb3
  import hu_pkg::*;
  import hu_own_pkg::*;
  import hu_build_pkg::*;
#(
    parameter build_e Build = BuildHost,
    parameter int unsigned Adp = 6
) (
    input logic clk,
    input logic rst,
    input logic clear,
    hu_u3_if.dst from_link,
    hu_u3_if.src to_link,
    hu_lookup_if.user lookup,
    hu_enq_if.src enq,
    hu_egr_if.egress egr,
    input adp_ctl_t ctl,
    input logic [NumAdp-1:0] adp_up,
    output logic remote_term,
    hu_cnt_if.src cnt
);

  assign from_link.ready = 1'b0;
  assign to_link.valid = 1'b0;
  assign to_link.sop = 1'b0;
  assign to_link.eop = 1'b0;
  assign to_link.kind = '0;
  assign to_link.data = '0;
  assign to_link.bytes = '0;
  assign lookup.req = 1'b0;
  assign lookup.hopid = Usb3OutHopId;
  assign enq.valid = 1'b0;
  assign enq.sop = 1'b0;
  assign enq.eop = 1'b0;
  assign enq.data = '0;
  assign enq.desc = '0;
  assign enq.poison = 1'b0;
  assign egr.room_ret = 1'b0;
  assign egr.ded_ok = '1;
  assign egr.shared_ok = 1'b1;
  assign egr.hold = 1'b0;
  assign egr.discard = 1'b0;
  assign remote_term = 1'b0;
  assign cnt.err_inc = '0;
  assign cnt.set_valid = 1'b0;
  assign cnt.set_id = '0;
  assign cnt.set_kind = SetPackets;

endmodule
