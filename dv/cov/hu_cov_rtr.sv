// Router state transitions
module hu_cov_rtr
  import hu_own_pkg::*;
(
    input logic          clk,
    input logic          rst,
    input logic          upstream_loss,
    input router_state_e state
);

  c_unplugged_to_plugged :
  cover property (@(posedge clk) disable iff (rst) state == RsUnplugged ##1 state == RsPlugged);

  c_plugged_to_enumerated :
  cover property (@(posedge clk) disable iff (rst) state == RsPlugged ##1 state == RsEnumerated);

  c_enumerated_to_plugged :
  cover property (@(posedge clk) disable iff (rst)
    state == RsEnumerated && !upstream_loss ##1 state == RsPlugged);

  c_enumerated_to_sleep :
  cover property (@(posedge clk) disable iff (rst) state == RsEnumerated ##1 state == RsSleep);

  c_sleep_to_plugged :
  cover property (@(posedge clk) disable iff (rst) state == RsSleep ##1 state == RsPlugged);

  // Upstream loss returns every state to the one after reset
  c_loss_in_enumerated :
  cover property (@(posedge clk) disable iff (rst) state == RsEnumerated && upstream_loss);

  c_loss_in_plugged :
  cover property (@(posedge clk) disable iff (rst) state == RsPlugged && upstream_loss);

  c_loss_in_sleep :
  cover property (@(posedge clk) disable iff (rst) state == RsSleep && upstream_loss);

endmodule
