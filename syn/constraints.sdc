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
# another leaves its part, crosses the wiring of the part that holds both and enters the
# other part, so the shares must add up to one cycle: 45 % in each unit and 10 % for the
# wiring (45 + 10 + 45 = 100). A part's own ports are cuts unless it is the top part,
# whose own ports are the block's. The ports that a part gets for the parts nested in
# it are named after the instance path, with a dot, and have 45 % outside, so the part
# itself has 55 % from a flop to such a port and 10 % between two of them. Its own ports
# have 55 % outside (45 % inside).
#
# A wire that goes from a part's own port straight into a nested part takes 5 % of the
# 10 % that the parent's wiring had, since the path now crosses two levels of wiring
# (unit 45, parent wiring 5, pass-through 5, nested unit 45). Such own ports get 50 %
# outside, and the parent's ports to them 50 % as well. syn/partition.tcl lists both
# kinds for every part. A path that enters a unit's part and leaves it again through
# logic, without a flop, has no share and must be registered in the RTL.
set cut_max [expr {0.55 * $clk_period}]
set nested_max [expr {0.45 * $clk_period}]
set pass_max [expr {0.50 * $clk_period}]
set design ""
if {[info exists ::env(DESIGN_NAME)]} {
  set design $::env(DESIGN_NAME)
}
set is_part [string match ev_part_* $design]

array set pass_ports {}
if {$is_part} {
  if {![info exists ::env(EV_PART_PASS)] || ![file readable $::env(EV_PART_PASS)]} {
    error "constraints: no list of pass-through ports for $design"
  }
  set pass_file [open $::env(EV_PART_PASS)]
  foreach line [split [read $pass_file] "\n"] {
    if {[llength $line] == 2 && [lindex $line 0] in {own nested}} {
      set pass_ports([lindex $line 1]) 1
    } elseif {[string trim $line] ne "" && ![string match #* $line]} {
      error "constraints: unparsed line in $::env(EV_PART_PASS): $line"
    }
  }
  close $pass_file
}

# Maximum delay outside a data port
proc ev_port_budget {port block_max} {
  global is_part design cut_max nested_max pass_max pass_ports
  set name [get_property $port name]
  regsub {\[[0-9]+\]$} $name "" base
  if {$is_part && [info exists pass_ports($base)]} {
    return $pass_max
  }
  if {$is_part && [string match *.* $name]} {
    return $nested_max
  }
  if {!$is_part || $design eq "ev_part_top"} {
    return $block_max
  }
  return $cut_max
}

# Every port of a part is a cut except the top part's own ports, which are the block's
proc ev_port_is_cut {port} {
  global is_part design
  if {!$is_part} {
    return 0
  }
  return [expr {$design ne "ev_part_top" || [string match *.* [get_property $port name]]}]
}

# A layout part passes the clock on to the parts cut out of it through output ports
# named after their clock input, which carry the clock and no data
set data_inputs [all_inputs -no_clocks]
set data_outputs {}
foreach port [all_outputs] {
  if {![string match *clk_i [get_property $port name]]} {
    lappend data_outputs $port
  }
}

array set input_budget {}
foreach port $data_inputs {
  lappend input_budget([ev_port_budget $port $in_max]) $port
}
foreach budget [array names input_budget] {
  set_input_delay -max $budget -clock clk_i $input_budget($budget)
}
set_input_delay -min $in_min -clock clk_i $data_inputs
array set output_budget {}
foreach port $data_outputs {
  lappend output_budget([ev_port_budget $port $out_max]) $port
}
foreach budget [array names output_budget] {
  set_output_delay -max $budget -clock clk_i $output_budget($budget)
}
# Hold at a cut. The receiving part assumes in_min outside, the same as at the block's
# inputs, so the sending part must hold its output for that long: a cut output gets a
# minimum output delay of -in_min, and the two sides of every cut add up.
set block_outputs {}
set cut_outputs {}
foreach port $data_outputs {
  if {[ev_port_is_cut $port]} {
    lappend cut_outputs $port
  } else {
    lappend block_outputs $port
  }
}
if {[llength $block_outputs] > 0} {
  set_output_delay -min $out_min -clock clk_i $block_outputs
}
if {[llength $cut_outputs] > 0} {
  set_output_delay -min [expr {-$in_min}] -clock clk_i $cut_outputs
}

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
