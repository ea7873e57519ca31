# Pasubio-PLP timing constraints, ASAP7 (times in ps, loads in fF)

# core clock, 320 MHz
set clk_period 3125
create_clock -name core_clock -period $clk_period [get_ports i_clk]

# Every input is driven by an ordinary buffer in the neighbouring block, and
# every output drives about four cell inputs there.
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y [all_inputs -no_clocks]
set_load 4 [all_outputs]

# The whole build has the ports of psb_top_large, grouped by the block on the
# other side. A single unit laid out on its own (`make pnr`) has ports that
# go to other units, and those are grouped below.
if {[current_design] eq "psb_top_large"} {
  set reset_in [get_ports i_rst_n]
  set pmic_in [get_ports {i_vs_valid i_vs_data*}]
  set pm_in [get_ports i_shed_ack*]
  set axi_in [get_ports i_axi_*]
  set flash_in [get_ports {i_fc_* i_fw_* i_fr_*}]
  set host_in [get_ports {i_adm_* i_cmp_* i_ack_* i_abn_* i_fl_* i_quiesce_*}]
  set apb_in [get_ports {i_psel i_penable i_pwrite i_paddr* i_pwdata* i_pstrb* i_pprot*}]
  set async_in [get_ports i_pwr_good*]

  set side_out [get_ports {o_cap_load o_shed_req* o_irq}]
  set axi_out [get_ports o_axi_*]
  set flash_out [get_ports {o_fc_* o_fw_* o_fr_*}]
  set host_out [get_ports {o_adm_* o_cmp_* o_ack_* o_abn_* o_fl_* o_quiesce_*}]
  set apb_out [get_ports {o_prdata* o_pready o_pslverr}]

  # The reset comes from the SoC's reset synchronizer, a flop of the core clock,
  # and crosses the SoC's reset tree before it reaches us. That tree takes up to
  # 30% of the cycle and never less than one fast flop delay.
  set_input_delay -max [expr {0.30 * $clk_period}] -clock core_clock $reset_in
  set_input_delay -min 30 -clock core_clock $reset_in

  # The PMIC sample stream, the power manager's acknowledgments, the flash
  # channel controllers and the host front end sit next to us and launch from a
  # flop with at most a little logic behind it. They get 40% of the cycle. The
  # earliest change is a fast flop's clock-to-output, about 30 ps.
  set_input_delay -max [expr {0.40 * $clk_period}] -clock core_clock \
      [concat $pmic_in $pm_in $flash_in $host_in]
  set_input_delay -min 30 -clock core_clock [concat $pmic_in $pm_in $flash_in $host_in]

  # The DRAM read channel arrives through the interconnect's register slice,
  # which is farther away, so it gets half the cycle.
  set_input_delay -max [expr {0.50 * $clk_period}] -clock core_clock $axi_in
  set_input_delay -min 30 -clock core_clock $axi_in

  # The APB bridge registers its outputs but decodes the select for us first,
  # which takes up to half the cycle.
  set_input_delay -max [expr {0.50 * $clk_period}] -clock core_clock $apb_in
  set_input_delay -min 30 -clock core_clock $apb_in

  # The power-good comparators switch with no relation to i_clk. Each line
  # goes straight into the first flop of a two-flop synchronizer (psb_pwrmon's
  # psb_sync) and reaches no other flop. The qualification latency has one
  # cycle to spare counted from that flop, and the route from the pin may
  # use it, so the route is held to one period with the clock tree left out.
  # Hold has no meaning for an asynchronous line.
  set_input_delay -max 0 -clock core_clock $async_in
  set_input_delay -min 0 -clock core_clock $async_in
  set_max_delay $clk_period -ignore_clock_latency -from $async_in -to [all_registers -data_pins]
  set_false_path -hold -from $async_in

  # Outputs go to flops in the neighbouring blocks. Their input logic and setup
  # take up to 40% of the cycle. The receiving flop needs our output to hold for
  # 30 ps past the edge (its hold time and the skew between the blocks), which
  # is a minimum output delay of -30.
  set_output_delay -max [expr {0.40 * $clk_period}] -clock core_clock \
      [concat $side_out $flash_out $host_out]
  set_output_delay -min -30 -clock core_clock [concat $side_out $flash_out $host_out]

  # The AXI read address goes through the interconnect's register slice and the
  # APB read data back through the bridge's response mux, so both get half the
  # cycle.
  set_output_delay -max [expr {0.50 * $clk_period}] -clock core_clock [concat $axi_out $apb_out]
  set_output_delay -min -30 -clock core_clock [concat $axi_out $apb_out]
} else {
  set reset_in [get_ports i_rst_n]
  set async_in [get_ports -quiet i_pwr_good*]
  set unit_in {}
  foreach port [all_inputs -no_clocks] {
    set name [get_name $port]
    if {$name ne "i_rst_n" && ![string match {i_pwr_good*} $name]} {
      lappend unit_in $port
    }
  }

  # At the top, the flop on the other side of a unit port sits behind the
  # same balanced clock tree as our own flops, so the ports are timed against
  # a virtual clock that arrives one clock tree late. Its early and late
  # source latencies are the earliest insertion delay at the fast corner and
  # the latest at the slow corner, so that neither corner is timed against a
  # clock earlier or later than it can see. They come from PNR_LATENCY,
  # which is the 60 and 123 ps of psb_bchdec_syn until a first run of the
  # block has measured its own tree and syn/blocks.mk gives those figures.
  lassign $::env(PNR_LATENCY) unit_early unit_late capture_late
  create_clock -name unit_clock -period $clk_period
  # Network latency on a virtual clock is dropped once the flow propagates
  # the clocks after CTS, so this is given as source latency.
  set_clock_latency -source -early $unit_early [get_clocks unit_clock]
  set_clock_latency -source -late $unit_late [get_clocks unit_clock]

  # The outputs are captured on a copy of the unit clock whose late latency
  # can be the latest insertion delay at the fast corner (a third figure in
  # PNR_LATENCY). Output hold matters at the fast corner, and a deep tree's
  # slow corner figure there would ask every flop-driven output to hold
  # about 100 ps longer than any flop at the top captures it, which costs a
  # chain of hold buffers on every output bit. syn/pnr_report.tcl still
  # times each corner at its own figures, so slow corner hold is checked.
  if {$capture_late eq ""} {
    set capture_late $unit_late
  }
  create_clock -name unit_capture_clock -period $clk_period
  set_clock_latency -source -early $unit_early [get_clocks unit_capture_clock]
  set_clock_latency -source -late $capture_late [get_clocks unit_capture_clock]

  # The reset synchronizer of the SoC is a flop behind the same balanced
  # tree, so the reset launches on the unit clock and then crosses the
  # SoC's reset tree with the top's budget.
  set_input_delay -max [expr {0.30 * $clk_period}] -clock unit_clock $reset_in
  set_input_delay -min 30 -clock unit_clock $reset_in

  # A unit's inputs come from another unit of the subsystem and its outputs
  # go to one. We give each end of such a path 40% of the cycle, which
  # leaves 20% for the wire between two blocks, as at the top's flash and
  # host ports. The hold side is a fast flop's clock-to-output (30 ps) at
  # the inputs and the receiving flop's hold and skew (30 ps) at the outputs.
  set_input_delay -max [expr {0.40 * $clk_period}] -clock unit_clock $unit_in
  set_input_delay -min 30 -clock unit_clock $unit_in
  set_output_delay -max [expr {0.40 * $clk_period}] -clock unit_capture_clock [all_outputs]
  set_output_delay -min -30 -clock unit_capture_clock [all_outputs]

  # The power-good lines of psb_pwrmon go straight into its synchronizer,
  # and get the same bound as at the top.
  if {[llength $async_in] > 0} {
    set_input_delay -max 0 -clock core_clock $async_in
    set_input_delay -min 0 -clock core_clock $async_in
    set_max_delay $clk_period -ignore_clock_latency -from $async_in -to [all_registers -data_pins]
    set_false_path -hold -from $async_in
  }
}
