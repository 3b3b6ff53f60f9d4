`verilator_config
// Package constants that one build uses and the other does not
lint_off -rule UNUSEDPARAM -file "rtl/pkg/*"
