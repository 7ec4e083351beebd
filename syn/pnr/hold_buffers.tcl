# Hold buffer cap

# Pass the unit's cap on hold buffers to every timing repair of this step
if {[info commands repair_timing_uncapped] eq ""} {
  rename repair_timing repair_timing_uncapped
  proc repair_timing {args} {
    repair_timing_uncapped -max_buffer_percent $::env(HOLD_BUFFER_PERCENT) {*}$args
  }
}
