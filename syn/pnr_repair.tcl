# Timing repair of unit layouts

source [file join [file dirname [info script]] pnr_latency.tcl]

# Let timing repair add as many buffers as there are instances, and run it again from
# the larger design when it stops at that limit. The flow's default of 20 % is too low
# for a unit whose inputs mostly go straight to flops (plw_descramble has more input
# bits than flops), because each such input can need a hold buffer. Set the port clock
# latency from the current tree before every repair.
if {[info procs orfs_repair_timing_helper] eq ""} {
  rename repair_timing_helper orfs_repair_timing_helper
  proc repair_timing_helper {args} {
    plw_set_port_latency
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
