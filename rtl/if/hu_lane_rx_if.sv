// Lane receive stream, logical layer to router, with no ready
interface hu_lane_rx_if;
  import hu_pkg::*;

  logic   valid;
  logic   sop;
  logic   eop;
  beat_t  data;
  dwidx_t sop_dw;
  dwidx_t eop_dw;

  modport src(output valid, output sop, output eop, output data, output sop_dw, output eop_dw);
  modport dst(input valid, input sop, input eop, input data, input sop_dw, input eop_dw);
endinterface
