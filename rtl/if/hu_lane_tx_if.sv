// Lane transmit stream, router to logical layer
interface hu_lane_tx_if;
  import hu_pkg::*;

  logic   valid;
  logic   ready;
  logic   sop;
  logic   eop;
  beat_t  data;
  dwcnt_t dws;
  logic   poison;

  modport src(
      output valid,
      input ready,
      output sop,
      output eop,
      output data,
      output dws,
      output poison
  );
  modport dst(input valid, output ready, input sop, input eop, input data, input dws, input poison);
endinterface
