# Macros stand in columns from the left edge of the core, in order of master and instance name, so
# the banks of one RAM stay together. Each column is as wide as its widest macro. Within a pair of
# columns the halos of neighbouring macros meet, so the channel between them carries only wires to
# the RAM pins, which face left, and leaves no sliver of a row. Between pairs a channel of rows
# of 10 um keeps every buffer that the resizer puts on a RAM pin within reach of a row.
# The standard cells take these channels and the rest of the core.
set block [ord::get_db_block]
set core [$block getCoreArea]
set dbu [$block getDbUnitsPerMicron]
lassign $::env(MACRO_PLACE_HALO) halo_x halo_y
set channel_x [expr {2 * $halo_x}]
set channel_y [expr {2 * $halo_y}]
set row_channel 10.0

set macros {}
foreach inst [$block getInsts] {
  if {[[$inst getMaster] isBlock]} {
    lappend macros [list [[$inst getMaster] getName] [$inst getName] $inst]
  }
}
set macros [lsort -index 1 [lsort -index 0 $macros]]

set left [expr {[$core xMin] / double($dbu) + $halo_x}]
set bottom [expr {[$core yMin] / double($dbu) + $halo_y}]
set top [expr {[$core yMax] / double($dbu) - $halo_y}]
set right [expr {[$core xMax] / double($dbu) - $halo_x}]
set x $left
set y $bottom
set column_width 0.0
set column 0
foreach entry $macros {
  set inst [lindex $entry 2]
  set master [$inst getMaster]
  set width [expr {[$master getWidth] / double($dbu)}]
  set height [expr {[$master getHeight] / double($dbu)}]
  if {$y + $height > $top} {
    incr column
    set x [expr {$x + $column_width + $channel_x}]
    if {$column % 2 == 0} {
      set x [expr {$x + $row_channel}]
    }
    set y $bottom
    set column_width 0.0
  }
  if {$x + $width > $right} {
    error "macros do not fit in the core in columns"
  }
  place_macro -macro_name [$inst getName] -location [list $x $y] -orientation R0
  set y [expr {$y + $height + $channel_y}]
  set column_width [expr {max($column_width, $width)}]
}
puts "placed [llength $macros] macros in columns up to x = [format %.1f [expr {$x + $column_width}]] um"
