// Crossbar to egress unit, paced by returned room instead of a ready
interface hu_egr_if;
  import hu_pkg::*;

  logic                      valid;
  logic                      sop;
  logic                      eop;
  beat_t                     data;
  pkt_desc_t                 desc;
  logic                      poison;
  logic                      room_ret;

  logic      [NumHopIds-1:0] ded_ok;
  logic      [NumHopIds-1:0] ded_last;
  logic                      shared_ok;
  logic                      hold;
  logic                      discard;

  logic                      debit_valid;
  hopid_t                    debit_hopid;
  logic                      refund_valid;
  hopid_t                    refund_hopid;

  modport xbar(
      output valid,
      output sop,
      output eop,
      output data,
      output desc,
      output poison,
      input room_ret,
      input ded_ok,
      input ded_last,
      input shared_ok,
      input hold,
      input discard,
      output debit_valid,
      output debit_hopid,
      output refund_valid,
      output refund_hopid
  );
  modport egress(
      input valid,
      input sop,
      input eop,
      input data,
      input desc,
      input poison,
      output room_ret,
      output ded_ok,
      output ded_last,
      output shared_ok,
      output hold,
      output discard,
      input debit_valid,
      input debit_hopid,
      input refund_valid,
      input refund_hopid
  );
endinterface
