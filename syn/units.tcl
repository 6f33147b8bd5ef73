# Size and timing of each unit of the synthesized ev_top (run through the flow's make run)

source $::env(SCRIPTS_DIR)/load.tcl
load_design 1_synth.odb 1_synth.sdc
set sta_recovery_removal_checks_enabled 0

set units {u_csr u_rdma u_wdma u_spad u_twid u_xform u_seq u_loc u_kes u_fix u_pwr}
set rows [concat $units top]

# A kept module shows up as a path level ("u_seq/..."), a flattened one in the name
# ("u_pwr.state_q..."). Cells that ABC made in flattened logic carry no path and count
# as top, which also holds the clock gates, the reset synchronizer and the glue.
proc unit_of {name} {
  global units
  set first [lindex [split [string map {\\ ""} $name] "/."] 0]
  if {$first in $units} {
    return $first
  }
  return top
}

proc unit_of_pin {pin} {
  if {[$pin is_top_level_port]} {
    return port
  }
  return [unit_of [get_full_name [$pin instance]]]
}

# Size, counted before the pre-placement buffering
foreach row $rows {
  set cells($row) 0
  set flops($row) 0
  set macros($row) 0
  set area($row) 0.0
}
foreach inst [[ord::get_db_block] getInsts] {
  set master [$inst getMaster]
  set row [unit_of [$inst getName]]
  incr cells($row)
  if {[$master isBlock]} {
    incr macros($row)
  } elseif {[regexp {^(DFF|ASYNC_DFF|SDF|DHL|DLL)} [$master getName]]} {
    incr flops($row)
  }
  set area($row) [expr {$area($row) + [ord::dbu_to_microns [$master getWidth]] \
    * [ord::dbu_to_microns [$master getHeight]]}]
}

# Buffering as in the timing of the whole design (syn/timing.tcl)
set_dont_use $::env(DONT_USE_CELLS)
source [file join [file dirname [info script]] fanout.tcl]
ev_buffer_fanout 16 BUFx4f_ASAP7_75t_R
repair_design

# The clock is still ideal, so a flop that drives a macro pin directly meets the
# macro's 50 ps hold on its clock-to-output delay alone. We repair hold here, as the
# layout flow does after clock tree synthesis.
repair_timing -hold

# The worst path to each endpoint, sorted by the unit of the endpoint. A path from
# another unit counts for its endpoint's unit and also goes into the between-units row.
proc worst_by_unit {corner delay args} {
  global rows
  foreach row [concat $rows between] {
    set worst($row) ""
    set path_of($row) ""
  }
  foreach path [find_timing_paths -corner $corner -path_delay $delay -group_path_count 10000000 \
      -endpoint_path_count 1 {*}$args] {
    set slack [get_property $path slack]
    set from [get_property $path startpoint]
    set to [get_property $path endpoint]
    set end_unit [unit_of_pin $to]
    set start_unit [unit_of_pin $from]
    set keys [list $end_unit]
    if {$end_unit eq "port"} {
      set keys [list [expr {$start_unit eq "port" ? "top" : $start_unit}]]
    }
    if {$start_unit ne $end_unit && $start_unit ne "port" && $end_unit ne "port"} {
      lappend keys between
    }
    foreach key $keys {
      if {$worst($key) eq "" || $slack < $worst($key)} {
        set worst($key) $slack
        set path_of($key) [list $from $to]
      }
    }
  }
  return [list [array get worst] [array get path_of]]
}

set registers [all_registers]
lassign [worst_by_unit WC max] setup_list setup_paths
lassign [worst_by_unit WC max -from $registers -to $registers] reg_list reg_paths
lassign [worst_by_unit BC min] hold_list hold_paths
array set setup $setup_list
array set setup_reg $reg_list
array set hold $hold_list
array set setup_path $setup_paths
array set hold_path $hold_paths

proc ps {value} {
  if {$value eq ""} {
    return "-"
  }
  return [format "%.0f" $value]
}

set table $::env(REPORTS_DIR)/ev_units_synth.txt
set out [open $table w]
puts $out [format "%-8s %9s %8s %7s %10s %9s %9s %8s" unit cells flops macros area_um2 \
  setup_WC reg_WC hold_BC]
foreach row $rows {
  puts $out [format "%-8s %9d %8d %7d %10.1f %9s %9s %8s" $row $cells($row) $flops($row) \
    $macros($row) $area($row) [ps $setup($row)] [ps $setup_reg($row)] [ps $hold($row)]]
}
puts $out [format "%-8s %9s %8s %7s %10s %9s %9s %8s" between - - - - [ps $setup(between)] \
  [ps $setup_reg(between)] [ps $hold(between)]]
close $out

# The worst setup path between units and into each unit, in full. Path objects do not
# outlive the next search, so the pins were kept instead.
set report $::env(REPORTS_DIR)/ev_units_paths_synth.rpt
file delete -force $report
foreach row [concat between $rows] {
  if {$setup_path($row) eq ""} {
    continue
  }
  lassign $setup_path($row) from to
  puts "Worst WC setup path, $row: [get_full_name $from] to [get_full_name $to]"
  report_checks -corner WC -path_delay max -from $from -to $to -fields {fanout cap slew} \
    -digits 1 >> $report
}
