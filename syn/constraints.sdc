# Eaves-RS timing constraints (ASAP7, times in ps, loads in fF)

# One clock for the engine and both AXI ports
set clk_period 2778
set clk_port [get_ports clk_i]
create_clock -name clk_i -period $clk_period $clk_port

# Port budgets
# The AXI fabric and the register bus are registered at their side, so a port
# gets 30 % of the cycle outside the block at most. At least 5 % is spent
# outside on every input, and the receivers of the outputs need no hold time.
set in_max [expr {0.30 * $clk_period}]
set in_min [expr {0.05 * $clk_period}]
set out_max [expr {0.30 * $clk_period}]
set out_min 0

# Budgets at the cuts between layout parts. A path from a flop in one unit to a flop in
# another leaves its part, crosses the top part's wiring and enters the other part, so
# the three shares must add up to one cycle. A unit's part gets 45 % of the cycle on
# each side of its cut ports (55 % outside) and the top part 10 % between two of its cut
# ports (45 % outside each), so 45 + 10 + 45 = 100. A path that enters a unit's part and
# leaves it again without a flop has no share and must be registered in the RTL. The
# ports of a part below the top are all cuts. The top part keeps the block's own ports,
# and the ports that expose the parts cut out of it are named after the instance path,
# with a dot.
set cut_max [expr {0.55 * $clk_period}]
set top_cut_max [expr {0.45 * $clk_period}]
set design ""
if {[info exists ::env(DESIGN_NAME)]} {
  set design $::env(DESIGN_NAME)
}
proc ev_is_cut_port {design name} {
  if {![string match ev_part_* $design]} {
    return 0
  }
  if {$design ne "ev_part_top"} {
    return 1
  }
  return [string match *.* $name]
}

# A layout part passes the clock on to the parts cut out of it through output ports
# named after their clock input, which carry the clock and no data
set block_inputs {}
set cut_inputs {}
foreach port [all_inputs -no_clocks] {
  if {[ev_is_cut_port $design [get_property $port name]]} {
    lappend cut_inputs $port
  } else {
    lappend block_inputs $port
  }
}
set block_outputs {}
set cut_outputs {}
foreach port [all_outputs] {
  set name [get_property $port name]
  if {[string match *clk_i $name]} {
    continue
  }
  if {[ev_is_cut_port $design $name]} {
    lappend cut_outputs $port
  } else {
    lappend block_outputs $port
  }
}
set data_inputs [concat $block_inputs $cut_inputs]
set data_outputs [concat $block_outputs $cut_outputs]

if {[llength $block_inputs] > 0} {
  set_input_delay -max $in_max -clock clk_i $block_inputs
}
if {[llength $cut_inputs] > 0} {
  set_input_delay -max [expr {$design eq "ev_part_top" ? $top_cut_max : $cut_max}] \
    -clock clk_i $cut_inputs
}
set_input_delay -min $in_min -clock clk_i $data_inputs
if {[llength $block_outputs] > 0} {
  set_output_delay -max $out_max -clock clk_i $block_outputs
}
if {[llength $cut_outputs] > 0} {
  set_output_delay -max [expr {$design eq "ev_part_top" ? $top_cut_max : $cut_max}] \
    -clock clk_i $cut_outputs
}
set_output_delay -min $out_min -clock clk_i $data_outputs

# Port drive and load
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 4.0 $data_outputs

# Exceptions
# rst_ni is asynchronous. It clears the reset synchronizer directly and its
# deassertion reaches the rest of the block only through the synchronizer flops,
# so no path from the pin is timed against clk_i.
set_false_path -from [get_ports rst_ni]
# qreqn_i may come from another clock domain and goes straight into the two-flop
# synchronizer of ev_pwr, so only the synchronizer's second flop is timed against clk_i.
set qreqn_ports [get_ports -quiet qreqn_i]
if {[llength $qreqn_ports] > 0} {
  set_false_path -from $qreqn_ports
}
