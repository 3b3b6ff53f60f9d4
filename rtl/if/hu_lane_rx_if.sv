// Lane receive stream, logical layer to router. No ready: a packet's beats
// arrive on consecutive cycles.
interface hu_lane_rx_if;
  import hu_pkg::*;

  logic   valid;
  logic   sop;
  logic   eop;
  beat_t  data;
  dwcnt_t dws;

  modport src(output valid, output sop, output eop, output data, output dws);
  modport dst(input valid, input sop, input eop, input data, input dws);
endinterface
