`verilator_config
// Keep every unit of the netlist a module of its own. Inlined into the top,
// the units make about 65% more C++ and take Verilator's inlining longer.
no_inline -module "*psb_*"
