// Control packet handling: each type local and forwarded, errors and the
// capability-crossing read
module hu_cov_ctl
  import hu_pkg::*;
  import hu_own_pkg::*;
(
    input logic clk,
    input logic rst,

    input logic           decide,
    input logic     [3:0] pdf,
    input logic           ok,
    input logic           malformed,
    input logic           local_,
    input logic           forward,
    input logic           error,
    input logic           replay,
    input logic     [7:0] err_code,
    input req_dw3_t       dw3,
    input logic           addr_bad
);

  localparam cfg_addr_t RouterTmuEnd = RouterCapVsec;

  covergroup cg_ctl_packet with function sample (bit valid, logic [3:0] pdf, bit forwarded);
    cp_pdf: coverpoint pdf iff (valid) {bins pdf[] = {[4'h1 : 4'h8]};}
    cp_route: coverpoint forwarded iff (valid) {bins local_ = {0}; bins forwarded = {1};}
    x_pdf_route: cross cp_pdf, cp_route iff (valid);
  endgroup

  covergroup cg_ctl_error with function sample (bit valid, logic [7:0] code);
    cp_code: coverpoint code iff (valid) {
      bins conn = {EvErrConn};
      bins addr = {EvErrAddr};
      bins adp = {EvErrAdp};
      bins len = {EvErrLen};
    }
  endgroup

  cg_ctl_packet cover_packet = new();
  cg_ctl_error  cover_error = new();

  always @(posedge clk) begin
    cover_packet.sample(!rst && decide && ok && !malformed && (local_ || forward), pdf, forward);
    cover_error.sample(!rst && decide && error, err_code);
  end

  c_bad_crc :
  cover property (@(posedge clk) disable iff (rst) decide && !ok);

  c_bad_length :
  cover property (@(posedge clk) disable iff (rst) decide && ok && malformed);

  c_duplicate_write :
  cover property (@(posedge clk) disable iff (rst) decide && replay);

  // A 60-DW read of router or adapter space runs past the end of their last
  // capability, as both spaces are shorter than 60 DWs
  c_read60_past_capability :
  cover property (@(posedge clk) disable iff (rst)
    decide && local_ && pdf == CtlRead && dw3.size == 6'd60 &&
    (dw3.cs inside {CsRouter, CsAdapter}));

  c_read_across_capability :
  cover property (@(posedge clk) disable iff (rst)
    decide && local_ && pdf == CtlRead && !addr_bad && dw3.cs == CsRouter &&
    dw3.addr < RouterTmuEnd && 14'(dw3.addr) + 14'(dw3.size) > 14'(RouterTmuEnd));

endmodule
