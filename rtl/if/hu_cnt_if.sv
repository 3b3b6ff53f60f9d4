// Counter events of one adapter: error counter pulses and counter-set events
interface hu_cnt_if;
  import hu_own_pkg::*;

  logic     [NumErrCnt-1:0] err_inc;
  logic                     set_valid;
  logic     [         10:0] set_id;
  cnt_set_e                 set_kind;

  modport src(output err_inc, output set_valid, output set_id, output set_kind);
  modport dst(input err_inc, input set_valid, input set_id, input set_kind);
endinterface
