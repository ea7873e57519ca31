`verilator_config
// Package constants are shared by both builds and by the testbench, so a
// build that leaves some of them unused is expected.
lint_off -rule UNUSEDPARAM -file "*/psb_pkg.sv"
lint_off -rule UNUSEDPARAM -file "*/psb_gf_pkg.sv"
lint_off -rule UNUSEDPARAM -file "*/psb_crc_pkg.sv"
// The field functions take the field size and polynomial as ints so one
// function serves GF(2^6) and GF(2^14); only their low bits are used.
lint_off -rule UNUSEDSIGNAL -file "*/psb_gf_pkg.sv"
// The top's MAX_PAGES parameter is the build's own limit and deliberately
// shadows the package constant, which is the limit of the widest build.
lint_off -rule VARHIDDEN -file "*/psb_top.sv" -match "*MAX_PAGES*"
