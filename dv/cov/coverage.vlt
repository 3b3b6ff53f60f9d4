`verilator_config
// Count only the RTL: testbenches, checkers and macro models carry no points
coverage_off -file "*dv/*"
coverage_off -file "*rtl/chk/*"
coverage_off -file "*rtl/common/macro_models/*"

// Undriven signals stop the build only in the RTL and the cover modules.
// Testbench class members, variables set by tasks and interface signals that
// a unit testbench leaves open read as undriven.
lint_off -rule UNDRIVEN -file "*dv/ref/*"
lint_off -rule UNDRIVEN -file "*dv/top/*"
lint_off -rule UNDRIVEN -file "*dv/dev/*"
lint_off -rule UNDRIVEN -file "*dv/unit/*"
lint_off -rule UNDRIVEN -file "*dv/gate/*"
lint_off -rule UNDRIVEN -file "*rtl/if/*"
