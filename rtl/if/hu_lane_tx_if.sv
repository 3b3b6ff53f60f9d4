// Lane transmit stream, router to logical layer
interface hu_lane_tx_if;
  import hu_pkg::*;

  logic   valid;
  logic   ready;
  logic   sop;
  logic   eop;
  beat_t  data;
  dwidx_t sop_dw;
  dwidx_t eop_dw;
  logic   poison;

  modport src(
      output valid,
      input ready,
      output sop,
      output eop,
      output data,
      output sop_dw,
      output eop_dw,
      output poison
  );
  modport dst(
      input valid,
      output ready,
      input sop,
      input eop,
      input data,
      input sop_dw,
      input eop_dw,
      input poison
  );
endinterface
