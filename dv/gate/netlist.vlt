`verilator_config
// Keep every unit of the netlist a module of its own, so that Verilator
// inlines only the cells into them.
no_inline -module "*psb_*"
