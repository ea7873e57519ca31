# Slow-corner timing of the synthesized netlist, run inside the flow's environment

source $::env(PLATFORM_TCL)
foreach lib $::env(WC_LIB_FILES) {
  read_liberty $lib
}
read_db $::env(RESULTS_DIR)/1_synth.odb
read_sdc $::env(SDC_FILE)

# The reset net has no buffer tree before placement and reaches every control
# flop, so its paths are timed after placement only.
set_false_path -from [get_ports i_rst_n]

# size
report_design_area
report_cell_usage

# worst paths overall, between registers, from the inputs and to the outputs
report_worst_slack -max
report_tns
report_checks -path_delay max -format summary -digits 1
report_checks -path_delay max -from [all_registers -clock_pins] -to [all_registers -data_pins] \
  -format summary -digits 1
report_checks -path_delay max -from [all_inputs] -format summary -digits 1
report_checks -path_delay max -to [all_outputs] -format summary -digits 1
set pwr_good [get_ports -quiet i_pwr_good*]
if {[llength $pwr_good] > 0} {
  report_checks -path_delay max -from $pwr_good -format summary -digits 1
}

# Worst path through each of the resume page reads, the resume walk, fq's
# read table, the repeat-dump chains and the tag stream. Small units are
# flattened into their parent, so the patterns follow the netlist's names and
# not the RTL hierarchy. A single unit (PNR_UNIT) has none of these names, so
# a pattern that matches no cell is passed over.
foreach unit {u_top/u_resume/u_fetch/* u_top/u_resume/u_scan/u_walk/* u_top/u_fq/u_read/* \
    u_top/u_ckpt.u_chain/* u_top/u_seq/u_chain.* u_top/u_rdma/tag_* u_top/u_rdma/u_tag_fifo.*} {
  set cells [get_cells -quiet -hierarchical $unit]
  if {[llength $cells] == 0} continue
  puts "through $unit"
  report_checks -path_delay max -through $cells -format summary -digits 1
}

# detail for fixing
set reports $::env(REPORTS_DIR)
report_checks -path_delay max -group_path_count 40 -endpoint_path_count 1 -fields {fanout} \
  -digits 1 > $reports/synth_sta_paths.txt
report_checks -path_delay max -from [all_registers -clock_pins] -to [all_registers -data_pins] \
  -group_path_count 40 -endpoint_path_count 1 -fields {fanout} -digits 1 > $reports/synth_sta_reg2reg.txt
report_checks -path_delay max -group_path_count 20000 -endpoint_path_count 1 -slack_max 0 \
  -format end -digits 1 > $reports/synth_sta_failing.txt
