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

# Reference of a part's cut ports. A part times every cut port against the clock at one
# of its own flops, so the insertion delay of its clock tree counts on neither side of a
# cut, at either corner. Timed against clk_i at the part's pin, a cut input would have
# the whole tree to cross before the capturing flops: seq and wdma failed hold by 160 to
# 470 ps at such flops after clock tree synthesis. The assembly must bring the
# reference flops of all parts to the same clock arrival. Before clock tree synthesis
# the clock is ideal and the reference is the same as clk_i at the pin.
set cut_reference {}
if {$is_part} {
  set reference_pins {}
  foreach pin [all_registers -edge_triggered -clock_pins] {
    if {[string match DFF* [get_property [get_cells -of_objects $pin] ref_name]]} {
      lappend reference_pins [get_full_name $pin]
    }
  }
  if {[llength $reference_pins] == 0} {
    error "constraints: no flop in $design to time its cut ports against"
  }
  set cut_reference [get_pins [lindex [lsort $reference_pins] 0]]
}

proc ev_delay {kind minmax value ports} {
  global cut_reference
  set block_ports {}
  set cut_ports {}
  foreach port $ports {
    if {[ev_port_is_cut $port]} {
      lappend cut_ports $port
    } else {
      lappend block_ports $port
    }
  }
  if {[llength $block_ports] > 0} {
    set_${kind}_delay -$minmax [lindex $value 0] -clock clk_i $block_ports
  }
  if {[llength $cut_ports] > 0} {
    set_${kind}_delay -$minmax [lindex $value 1] -clock clk_i \
      -reference_pin $cut_reference $cut_ports
  }
}

# Maximum delays
array set input_budget {}
foreach port $data_inputs {
  lappend input_budget([ev_port_budget $port $in_max]) $port
}
foreach budget [array names input_budget] {
  ev_delay input max [list $budget $budget] $input_budget($budget)
}
array set output_budget {}
foreach port $data_outputs {
  lappend output_budget([ev_port_budget $port $out_max]) $port
}
foreach budget [array names output_budget] {
  ev_delay output max [list $budget $budget] $output_budget($budget)
}

# Minimum delays. At a cut, data leaves the sending part no earlier than its reference
# clock edge and the receiving part assumes no more than that. The flow's hold margin
# on both sides is left for the skew between the parts' reference flops.
ev_delay input min [list $in_min 0] $data_inputs
ev_delay output min [list $out_min 0] $data_outputs

# Port drive and load
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 4.0 $data_outputs

# Exceptions
# The block's rst_ni is asynchronous. It clears the reset synchronizer directly and its
# deassertion reaches the rest of the block only through the synchronizer flops, so no
# path from that pin is timed against clk_i. In every layout part but the top one,
# rst_ni is the synchronizer's output, which ev_top wires to every unit: there it is a
# cut input like any other, with its budget from the cut above, and the recovery and
# removal checks at every asynchronous reset pin of the part stay on.
if {!$is_part || $design eq "ev_part_top"} {
  set_false_path -from [get_ports rst_ni]
}
# qreqn_i may come from another clock domain and goes straight into the two-flop
# synchronizer of ev_pwr, so only the synchronizer's second flop is timed against clk_i.
set qreqn_ports [get_ports -quiet qreqn_i]
if {[llength $qreqn_ports] > 0} {
  set_false_path -from $qreqn_ports
}
