// The device testbench reads three signals of the top's state checker,
// which the RTL binds into the top. A netlist has no checker, so these stand
// in for it, unknown. Only the state tests read them, and the gate-level
// run of the device build runs enumeration alone.
module hu_gate_state_stub;
  logic disconnect_clear = 1'bx;
  logic stores_clear = 1'bx;
  logic sleep_idle = 1'bx;
endmodule

bind hu_device_router hu_gate_state_stub u_state_chk ();
