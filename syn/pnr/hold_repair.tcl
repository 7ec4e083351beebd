# Hold repair past the buffer cap

# Repair hold again with a higher cap on its buffers
# A unit whose registers take their ports straight from the die edge needs several hold buffers
# at nearly every register, more than the default cap of a fifth of the cells, because the clock
# tree is later than the earliest input arrival. Units that meet hold are left as they are.
set hold_paths [find_timing_paths -path_delay min -sort_by_slack -group_path_count 1]
if {[llength $hold_paths] > 0
    && [get_property [lindex $hold_paths 0] slack] < $::env(HOLD_SLACK_MARGIN)} {
  repair_timing -hold -hold_margin $::env(HOLD_SLACK_MARGIN) \
    -max_buffer_percent $::env(HOLD_BUFFER_PERCENT) -verbose
  detailed_placement
  check_placement -verbose
}
