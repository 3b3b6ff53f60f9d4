// Each wake source seen while the device router sleeps with it enabled
module hu_cov_wake
  import hu_own_pkg::*;
(
    input logic                clk,
    input logic                rst,
    input router_state_e       state,
    input logic                wake_on_plug,
    input logic                wake_on_usb3,
    input logic                wake_pin,
    input logic          [1:0] downstream_up,
    input logic                usb3_activity
);

  logic [1:0] downstream_up_q;

  always_ff @(posedge clk) begin
    if (rst) downstream_up_q <= '0;
    else downstream_up_q <= downstream_up;
  end

  c_wake_on_plug :
  cover property (@(posedge clk) disable iff (rst)
    state == RsSleep && wake_on_plug && (downstream_up & ~downstream_up_q) != '0);

  c_wake_on_usb3 :
  cover property (@(posedge clk) disable iff (rst)
    state == RsSleep && wake_on_usb3 && usb3_activity);

  c_wake_pin :
  cover property (@(posedge clk) disable iff (rst) state == RsSleep && wake_pin);

endmodule
