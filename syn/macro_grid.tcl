# Macro placement of a layout run: every macro in one block of rows at the
# centre of the core, in name order, with a channel left of each macro for the
# cells on its pins (the register-file macros have all pins on the west edge)
# and one between rows. MACRO_GRID_COLUMNS sets the macros per row. The pitch
# comes from the first macro, so every macro of the run must have its size.

set block [ord::get_db_block]
set dbu [[$block getTech] getDbUnitsPerMicron]
set core [$block getCoreArea]
set row [lindex [$block getRows] 0]
set site [$row getSite]
set site_w [$site getWidth]
set row_h [$site getHeight]

set macros {}
foreach inst [$block getInsts] {
  if { [[$inst getMaster] isBlock] } {
    lappend macros [list [$inst getName] $inst]
  }
}
set macros [lsort -index 0 $macros]

set columns $::env(MACRO_GRID_COLUMNS)
set channel [expr { round(8.0 * $dbu) }]
set master [[lindex $macros 0 1] getMaster]
set pitch_x [expr { [$master getWidth] + $channel }]
set pitch_y [expr { [$master getHeight] + $channel }]
set rows [expr { ([llength $macros] + $columns - 1) / $columns }]
set block_w [expr { $columns * $pitch_x }]
set block_h [expr { $rows * $pitch_y - $channel }]
set x0 [expr { ([$core xMin] + [$core xMax] - $block_w) / 2 + $channel }]
set y0 [expr { ([$core yMin] + [$core yMax] - $block_h) / 2 }]

set index 0
foreach entry $macros {
  set inst [lindex $entry 1]
  set x [expr { $x0 + ($index % $columns) * $pitch_x }]
  set y [expr { $y0 + ($index / $columns) * $pitch_y }]
  set x [expr { [$core xMin] + (($x - [$core xMin]) / $site_w) * $site_w }]
  set y [expr { [$core yMin] + (($y - [$core yMin]) / $row_h) * $row_h }]
  $inst setOrient R0
  $inst setLocation $x $y
  $inst setPlacementStatus LOCKED
  incr index
}
puts "macro_grid: [llength $macros] macros in $rows rows of $columns"
