# Macro placement of a part with many small macros: EV_MACRO_ROWS rows, the first near
# the bottom and the last near the top edge of the core, the others evenly between,
# each row spread evenly across the core's width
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
set rows $::env(EV_MACRO_ROWS)
set per_row [expr {([llength $macros] + $rows - 1) / $rows}]
set pitch [expr {($core_ux - $core_lx) / max($per_row, 1)}]

set index 0
foreach name $macros {
  set inst [$block findInst $name]
  set width [ord::dbu_to_microns [[$inst getMaster] getWidth]]
  set height [ord::dbu_to_microns [[$inst getMaster] getHeight]]
  set column [expr {$index % $per_row}]
  set row [expr {$index / $per_row}]
  set x [expr {$core_lx + $column * $pitch + ($pitch - $width) / 2.0}]
  set row_step [expr {($core_uy - $core_ly - 2 * $edge_gap - $height) / max($rows - 1, 1)}]
  if {$rows > 1 && $row_step < $height + $edge_gap || $pitch < $width + $edge_gap} {
    error "macro_rows: $rows rows of $per_row macros do not fit the core"
  }
  set y [expr {$core_ly + $edge_gap + $row * $row_step}]
  place_macro -macro_name $name -location [list $x $y] -orientation R0
  incr index
}
puts "macro_rows: [llength $macros] macros in $rows rows of $per_row, [format %.1f $pitch] um apart"
