# HOLD REPAIR LIMIT
# With no external hold budget, nearly every input of a unit needs a hold buffer, because an
# input may change at the clock edge while its capture flop sees the clock one insertion delay
# later. On a small unit with many ports that is more than the resizer's default cap of 20%
# new buffers, so the cap is lifted for the flow's repair steps.
if {[info procs repair_timing_helper_stock] eq ""} {
  rename repair_timing_helper repair_timing_helper_stock
  proc repair_timing_helper {args} {
    repair_timing_helper_stock {*}$args -max_buffer_percent 100
  }
}
