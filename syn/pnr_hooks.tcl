# A path from an input straight to an output must take 70 ps at the fast corner to meet the minimum
# port budgets, the hold uncertainty and the hold margin, which takes several hold buffers. A unit
# that passes many bits through needs far more than the resizer's default share of 20% of the
# design, so the share is raised to the resizer's largest, 100%.
if {[info procs kl_repair_timing_helper] eq "" && [info procs repair_timing_helper] ne ""} {
  rename repair_timing_helper kl_repair_timing_helper
  proc repair_timing_helper {args} {
    kl_repair_timing_helper {*}$args -max_buffer_percent 100
  }
}

# The platform keeps its hold buffers (HB1xp67 to HB4xp67) out of use with every other xp67 cell.
# Hold repair may use them, so that a bit passed through a unit takes a few long buffers instead of
# many short ones.
foreach cell [get_lib_cells -quiet */HB*xp67_ASAP7_75t_*] {
  unset_dont_use $cell
}

# Buffers that the resizer puts on the wires to RAM pins can land inside the macro columns, up to
# a column from the nearest row, beyond the legalizer's default reach of 500 sites and 100 rows
# (27 um). The reach is 100 um instead.
if {[info procs kl_detailed_placement] eq ""} {
  rename detailed_placement kl_detailed_placement
  proc detailed_placement {args} {
    if {[lsearch -exact $args -max_displacement] < 0} {
      lappend args -max_displacement {100 100}
    }
    kl_detailed_placement {*}$args
  }
}
