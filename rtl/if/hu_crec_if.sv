// Credit grant records on the sideband, one per cycle
interface hu_crec_if;
  import hu_own_pkg::*;

  logic  valid;
  crec_t rec;

  modport src(output valid, output rec);
  modport dst(input valid, input rec);
endinterface
