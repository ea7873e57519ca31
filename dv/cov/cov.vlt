`verilator_config
// Coverage points only in the RTL
coverage_off -file "dv/*"
