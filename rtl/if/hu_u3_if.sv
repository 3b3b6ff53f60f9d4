// Internal USB3 link items
interface hu_u3_if;
  import hu_pkg::*;

  logic        valid;
  logic        ready;
  logic        sop;
  logic        eop;
  logic  [3:0] kind;
  beat_t       data;
  logic  [5:0] bytes;

  modport src(
      output valid,
      input ready,
      output sop,
      output eop,
      output kind,
      output data,
      output bytes
  );
  modport dst(input valid, output ready, input sop, input eop, input kind, input data, input bytes);
endinterface
