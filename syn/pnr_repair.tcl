# Timing repair limit for unit layouts

# Let timing repair add as many buffers as there are instances. Every unit input
# has a 20 ps minimum delay from the clock root and reaches a flop that the clock tree
# delays by far more, so hold repair buffers almost every input, which in a small unit
# is more buffers than the flow's default limit of 20 % of the instances.
if {[info procs orfs_repair_timing_helper] eq ""} {
  rename repair_timing_helper orfs_repair_timing_helper
  proc repair_timing_helper {args} {
    orfs_repair_timing_helper -max_buffer_percent 100 {*}$args
  }
}
