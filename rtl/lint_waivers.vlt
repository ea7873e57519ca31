`verilator_config
// Package constants are shared by both builds and by the testbench, so a
// build that leaves some of them unused is expected.
lint_off -rule UNUSEDPARAM -file "*/psb_pkg.sv"
lint_off -rule UNUSEDPARAM -file "*/psb_gf_pkg.sv"
