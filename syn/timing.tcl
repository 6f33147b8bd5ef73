# Timing and size of a synthesized or routed build at both corners (run through the flow's make run)

source $::env(SCRIPTS_DIR)/load.tcl

set stage synth
if {[info exists ::env(EV_STAGE)]} {
  set stage $::env(EV_STAGE)
}

if {$stage eq "final"} {
  load_design 6_final.odb 6_final.sdc
  set_propagated_clock [all_clocks]
  read_spef $::env(RESULTS_DIR)/6_final.spef
} else {
  load_design 1_synth.odb 1_synth.sdc
  # The reset tree is not buffered before placement, so only data pins are timed
  set sta_recovery_removal_checks_enabled 0

  # Yosys leaves high-fanout nets unbuffered (one bank write enable drives 256 macro
  # pins). Nets over 16 loads or 20 fF get buffer trees first, and repair_design then
  # sizes up every driver whose slew is over its limit. Wires are not modelled here.
  set_dont_use $::env(DONT_USE_CELLS)
  source [file join [file dirname [info script]] fanout.tcl]
  set start [clock seconds]
  ev_buffer_fanout 16 BUFx4f_ASAP7_75t_R
  repair_design

  # The clock is still ideal, so a flop that drives a macro pin directly meets the
  # macro's 50 ps hold on its clock-to-output delay alone. We repair hold here, as the
  # layout flow does after clock tree synthesis.
  repair_timing -hold
  puts "Pre-placement buffering and sizing: [expr {[clock seconds] - $start}] s"
}

set report $::env(REPORTS_DIR)/ev_timing_$stage.rpt
set summary $::env(REPORTS_DIR)/ev_summary_$stage.txt
file delete -force $report $summary

# Paths, the register-to-register ones first
set registers [all_registers]
foreach corner {WC BC} {
  report_checks -corner $corner -path_delay max -from $registers -to $registers \
    -group_path_count 20 -endpoint_path_count 1 -fields {fanout cap slew} -digits 1 >> $report
  report_checks -corner $corner -path_delay max -group_path_count 20 -endpoint_path_count 1 \
    -fields {fanout cap slew} -digits 1 >> $report
  report_checks -corner $corner -path_delay min -group_path_count 5 -endpoint_path_count 1 \
    -fields {fanout cap slew} -digits 1 >> $report
}

# Size
set block [ord::get_db_block]
set cells 0
set macros 0
set area 0.0
set flops 0
foreach inst $registers {
  if {![string match fakeram* [get_property $inst ref_name]]} {
    incr flops
  }
}
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if {[$master isFiller] || [$master getType] eq "CORE_WELLTAP"} {
    continue
  }
  incr cells
  if {[$master isBlock]} {
    incr macros
  }
  set area [expr {$area + [ord::dbu_to_microns [$master getWidth]] \
    * [ord::dbu_to_microns [$master getHeight]]}]
}

set core [$block getCoreArea]
set core_area [expr {[ord::dbu_to_microns [$core dx]] * [ord::dbu_to_microns [$core dy]]}]

set out [open $summary w]
puts $out "design $::env(DESIGN_NAME)"
puts $out "stage $stage"
puts $out "cells $cells"
puts $out "flops $flops"
puts $out "macros $macros"
puts $out [format "area_um2 %.1f" $area]
if {$core_area > 0} {
  puts $out [format "core_um2 %.1f" $core_area]
  puts $out [format "utilization_pct %.1f" [expr {100.0 * $area / $core_area}]]
}
if {$stage ne "final"} {
  puts $out "slew_violations [sta::max_slew_violation_count]"
  puts $out "cap_violations [sta::max_capacitance_violation_count]"
}
foreach corner {WC BC} {
  puts $out [format "setup_%s_ps %.1f" $corner [sta::worst_slack -corner $corner -max]]
  puts $out [format "hold_%s_ps %.1f" $corner [sta::worst_slack -corner $corner -min]]
  set path [lindex [find_timing_paths -corner $corner -path_delay max -from $registers \
    -to $registers] 0]
  if {$path ne ""} {
    puts $out [format "setup_reg_%s_ps %.1f" $corner [get_property $path slack]]
  }
}

# Recovery and removal at the asynchronous reset pins, after routing. No such path means
# that the reset was never timed, and the summary then lacks the figures, which fails.
if {$stage eq "final"} {
  foreach corner {WC BC} {
    foreach {check delay} {recovery max removal min} {
      set path [lindex [find_timing_paths -corner $corner -path_delay $delay \
        -path_group asynchronous] 0]
      if {$path ne ""} {
        puts $out [format "%s_%s_ps %.1f" $check $corner [get_property $path slack]]
      }
    }
  }
}

# Routing
if {$stage eq "final"} {
  set unrouted 0
  foreach net [$block getNets] {
    if {[$net isSpecial] || [$net getSigType] in {POWER GROUND}} {
      continue
    }
    set pins [expr {[llength [$net getITerms]] + [llength [$net getBTerms]]}]
    if {$pins > 1 && [$net getWire] eq "NULL"} {
      incr unrouted
    }
  }
  puts $out "unrouted_nets $unrouted"

  # The router prints its violation count after every pass, so the last one counts
  set route_log [open $::env(LOG_DIR)/5_2_route.log]
  foreach line [split [read $route_log] "\n"] {
    if {[regexp {Number of violations = ([0-9]+)} $line -> count]} {
      set drc_errors $count
    }
  }
  close $route_log
  if {[info exists drc_errors]} {
    puts $out "drc_errors $drc_errors"
  }
}
close $out
