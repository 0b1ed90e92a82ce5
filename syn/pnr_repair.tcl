# Timing repair limit for unit layouts

# Let timing repair add as many buffers as there are instances, and run it again from
# the larger design when it stops at that limit. Every unit input has a 20 ps minimum
# delay from the clock root and reaches a flop that the clock tree delays by far more,
# so hold repair buffers almost every input. A unit with more input bits than flops
# (plw_descramble) needs more buffers than it has instances.
if {[info procs orfs_repair_timing_helper] eq ""} {
  rename repair_timing_helper orfs_repair_timing_helper
  proc repair_timing_helper {args} {
    for {set attempt 1} {1} {incr attempt} {
      if {![catch {orfs_repair_timing_helper -max_buffer_percent 100 {*}$args} message]} {
        return
      }
      if {$attempt == 3 || ![string match "*RSZ-0060*" $message]} {
        error $message
      }
      puts "Buffer limit reached, repairing again from [llength [get_cells *]] instances"
    }
  }
}
