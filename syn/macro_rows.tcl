# Macro placement of a part with many small macros: two rows, one near the bottom and
# one near the top edge of the core, each spread evenly across the core's width
#
# The macro placer packs such macros side by side with only their halos between them,
# and the pins along each macro's left edge then share a narrow gap. Here every gap is
# wide enough for standard-cell rows, so the pins have room for their wires and the
# clock buffers can be legalized next to the macros. The macros are placed and locked
# before the macro placer runs, which then leaves them where they are.
set edge_gap 6.0

set block [ord::get_db_block]
set core [$block getCoreArea]
set core_lx [ord::dbu_to_microns [$core xMin]]
set core_ly [ord::dbu_to_microns [$core yMin]]
set core_ux [ord::dbu_to_microns [$core xMax]]
set core_uy [ord::dbu_to_microns [$core yMax]]

set macros {}
foreach inst [$block getInsts] {
  if {[[$inst getMaster] isBlock]} {
    lappend macros [$inst getName]
  }
}
set macros [lsort $macros]
set per_row [expr {([llength $macros] + 1) / 2}]
set pitch [expr {($core_ux - $core_lx) / max($per_row, 1)}]

set index 0
foreach name $macros {
  set inst [$block findInst $name]
  set width [ord::dbu_to_microns [[$inst getMaster] getWidth]]
  set height [ord::dbu_to_microns [[$inst getMaster] getHeight]]
  set column [expr {$index % $per_row}]
  set x [expr {$core_lx + $column * $pitch + ($pitch - $width) / 2.0}]
  if {$index < $per_row} {
    set y [expr {$core_ly + $edge_gap}]
  } else {
    set y [expr {$core_uy - $edge_gap - $height}]
  }
  place_macro -macro_name $name -location [list $x $y] -orientation R0
  incr index
}
puts "macro_rows: [llength $macros] macros in two rows of $per_row, [format %.1f $pitch] um apart"
