// One event per enqueued packet, packet buffer to crossbar
interface hu_enqev_if;
  import hu_pkg::*;

  logic   valid;
  adp_t   out_adp;
  hopid_t out_hopid;
  hopid_t in_hopid;
  hopid_t in_hopid_copy[hu_build_pkg::MaxXbarPorts][HopIdCopies];

  modport src(output valid, output out_adp, output out_hopid, output in_hopid, output in_hopid_copy);
  modport dst(input valid, input out_adp, input out_hopid, input in_hopid, input in_hopid_copy);
endinterface
