// Control unit to configuration unit, one DW per cycle
interface hu_cfg_if;
  import hu_pkg::*;
  import hu_own_pkg::*;

  logic              req_valid;
  logic              req_ready;
  logic              req_write;
  logic              req_last;
  cfg_space_e        req_space;
  adp_field_t        req_adp;
  cfg_addr_t         req_addr;
  logic       [31:0] req_wdata;

  logic              resp_valid;
  logic              resp_err;
  logic       [31:0] resp_rdata;

  modport ctl(
      output req_valid,
      input req_ready,
      output req_write,
      output req_last,
      output req_space,
      output req_adp,
      output req_addr,
      output req_wdata,
      input resp_valid,
      input resp_err,
      input resp_rdata
  );
  modport cfg(
      input req_valid,
      output req_ready,
      input req_write,
      input req_last,
      input req_space,
      input req_adp,
      input req_addr,
      input req_wdata,
      output resp_valid,
      output resp_err,
      output resp_rdata
  );
endinterface
