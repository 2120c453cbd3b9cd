# A register behind an input must see the input at least 85 ps after the edge at the fast corner,
# past its clock tree, the minimum input budget, the hold uncertainty and the margin, and an input
# passed straight to an output needs about 70 ps. That is many short buffers on most inputs, often
# more than the resizer's default share of 20% of the design, so the share is raised to its
# largest, 100%. The platform keeps its hold buffers (HB1xp67 to HB4xp67, up to about 35 ps each at
# the fast corner against 13 ps for BUFx2) out of use with every other xp67 cell. The flow sets
# that list again before clock tree synthesis, so hold repair releases the hold buffers each time
# it runs.
if {[info procs kl_repair_timing_helper] eq "" && [info procs repair_timing_helper] ne ""} {
  rename repair_timing_helper kl_repair_timing_helper
  proc repair_timing_helper {args} {
    foreach cell [get_lib_cells -quiet */HB*xp67_ASAP7_75t_*] {
      unset_dont_use $cell
    }
    kl_repair_timing_helper {*}$args -max_buffer_percent 100
  }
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
