bind hu_device_router hu_gate_state_stub u_state_chk ();
