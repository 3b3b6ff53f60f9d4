`verilator_config
// Count only the RTL: testbenches, checkers and macro models carry no points
coverage_off -file "*dv/*"
coverage_off -file "*rtl/chk/*"
coverage_off -file "*rtl/common/macro_models/*"
