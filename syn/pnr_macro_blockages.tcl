# Every macro and its halo are closed to standard cells. Global placement would otherwise put
# buffers on the RAM pins inside the macro columns, where no row is near enough for detailed
# placement. The blockages are added after the flow's macro placer, which counts them against the
# room for standard cells.
set block [ord::get_db_block]
set dbu [$block getDbUnitsPerMicron]
lassign $::env(MACRO_PLACE_HALO) halo_x halo_y
set halo_x [expr {round($halo_x * $dbu)}]
set halo_y [expr {round($halo_y * $dbu)}]
set count 0
foreach inst [$block getInsts] {
  if {[[$inst getMaster] isBlock]} {
    set box [$inst getBBox]
    odb::dbBlockage_create $block [expr {[$box xMin] - $halo_x}] [expr {[$box yMin] - $halo_y}] \
      [expr {[$box xMax] + $halo_x}] [expr {[$box yMax] + $halo_y}]
    incr count
  }
}
puts "closed $count macros and their halos to standard cells"
