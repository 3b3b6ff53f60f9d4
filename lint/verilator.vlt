`verilator_config
// Package constants that one build uses and the other does not
lint_off -rule UNUSEDPARAM -file "rtl/pkg/*"

// The read engines count the beats they asked for, so rlast is not read
lint_off -rule UNUSEDSIGNAL -file "rtl/if/hu_axi_if.sv" -match "*rlast*"

// Registers are whole DWs at DW-aligned offsets, so strobes and address bits 1:0 are unused
lint_off -rule UNUSEDSIGNAL -file "rtl/if/hu_axil_if.sv" -match "*wstrb*"
lint_off -rule UNUSEDSIGNAL -file "rtl/if/hu_axil_if.sv" -match "*addr*"

// The buffer answers an occupancy read every cycle, so the request strobe is informative only
lint_off -rule UNUSEDSIGNAL -file "rtl/if/hu_cret_if.sv" -match "*occ_req*"

// The buffer serves a dequeue request by queue alone. The egress is carried for
// the crossbar ingress checker only.
lint_off -rule UNUSEDSIGNAL -file "rtl/if/hu_deq_if.sv" -match "*req_egress*"

// The formatter never reads the bypass bit of its slot, which picks the stored or
// the arriving beat one stage earlier (f_raw)
lint_off -rule UNUSEDSIGNAL -file "rtl/lane_tx/hu_lane_tx.sv" -match "*fmt_slot*"

// The requests reach each ingress already decoded by target, so its place no
// longer enters its logic. The parameter is kept in the instances, and since
// the seven places are now equal, synthesis makes them one module, laid out once.
lint_off -rule UNUSEDPARAM -file "rtl/xbar/hu_xbar_ingress.sv" -match "*Xp*"

// Only a lane store keeps grants, bounds and committed cells. The other stores
// tie them to zero for the buffer checker, which is all that reads them there.
lint_off -rule UNUSEDSIGNAL -file "rtl/buf/hu_buf.sv" -match "*not used: 'bound'*"
lint_off -rule UNUSEDSIGNAL -file "rtl/buf/hu_buf.sv" -match "*not used: 'bound_hold'*"
lint_off -rule UNUSEDSIGNAL -file "rtl/buf/hu_buf.sv" -match "*not used: 'grant'*"
lint_off -rule UNUSEDSIGNAL -file "rtl/buf/hu_buf.sv" -match "*not used: 'commit'*"
