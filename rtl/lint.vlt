// Lint waivers

`verilator_config

// Package constants are shared with the testbench and the reference model, so the RTL
// of one build leaves some of them unused.
lint_off -rule UNUSEDPARAM -file "*rtl/oph_pkg.sv"
