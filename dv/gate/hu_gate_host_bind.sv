bind hu_host_router hu_gate_state_stub u_state_chk ();
