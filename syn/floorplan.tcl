# Floorplan hook: a core large enough for the ports
#
# place_pins puts a pin on every second M4 or M5 track, about ten to a micron of die edge.
# The glue part and the parts with wide buses between units have more ports than the
# edge of a core at CORE_UTILIZATION holds, so for those we lower the utilization until
# the pins fill at most three quarters of the edge.
set pin_pitch 0.1
set pin_fill 0.75

set block [ord::get_db_block]
set pins [llength [$block getBTerms]]
set area 0.0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  set area [expr {$area + [ord::dbu_to_microns [$master getWidth]] \
    * [ord::dbu_to_microns [$master getHeight]]}]
}

set die_side [expr {$pins * $pin_pitch / 4 / $pin_fill}]
set core_side [expr {$die_side - 2 * $::env(CORE_MARGIN)}]
set utilization [expr {100.0 * $area / ($core_side * $core_side)}]
# A part with a fixed core (no CORE_UTILIZATION) keeps it
if {![info exists ::env(CORE_UTILIZATION)] || $::env(CORE_UTILIZATION) eq ""} {
  puts "Ports: $pins pins, fixed core"
} elseif {$core_side > 0 && $utilization < $::env(CORE_UTILIZATION)} {
  puts [format "Ports: %d pins need a %.0f um die, core utilization %.2f %% instead of %s %%" \
    $pins $die_side $utilization $::env(CORE_UTILIZATION)]
  set ::env(CORE_UTILIZATION) [format %.3f $utilization]
}
