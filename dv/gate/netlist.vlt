`verilator_config
// Keep every unit of the netlist a module of its own. Verilator inlines each
// one into its parent at a cost that grows with the parent's size, and a
// whole-netlist build spent more than 45 minutes in that pass.
no_inline -module "*psb_*"
