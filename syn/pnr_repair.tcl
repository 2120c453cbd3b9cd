# A unit that passes signals from its inputs straight to its outputs needs a hold buffer on most of
# those bits to meet the minimum port budgets, often more than the resizer's default share of 20%
# of the design.
if {[info procs kl_repair_timing_helper] eq ""} {
  rename repair_timing_helper kl_repair_timing_helper
  proc repair_timing_helper {args} {
    kl_repair_timing_helper {*}$args -max_buffer_percent 100
  }
}
