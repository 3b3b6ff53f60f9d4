// Internal packet stream, descriptor beside the first beat
interface hu_pkt_if;
  import hu_pkg::*;

  logic      valid;
  logic      ready;
  logic      sop;
  logic      eop;
  beat_t     data;
  pkt_desc_t desc;
  logic      poison;

  modport src(
      output valid,
      input ready,
      output sop,
      output eop,
      output data,
      output desc,
      output poison
  );
  modport dst(
      input valid,
      output ready,
      input sop,
      input eop,
      input data,
      input desc,
      input poison
  );
endinterface
