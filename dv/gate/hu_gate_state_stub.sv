// The top-level testbenches read three signals of the top's state checker,
// which the RTL binds into the top. A netlist has no checker, so these stand
// in for it, unknown. Only the state and Sleep tests read them, and the
// gate-level runs are enumeration and the reset check alone.
module hu_gate_state_stub;
  logic disconnect_clear = 1'bx;
  logic stores_clear = 1'bx;
  logic sleep_idle = 1'bx;
endmodule
