# Hold repair with a larger buffer budget, sourced before CTS and global route.
# A unit with deep RAM macros reaches their clock pins about 200 ps after its own flops, so
# the paths from its flops into the macros need more buffers than the resizer's default
# budget of 20% of the instances.
if { [info procs orfs_repair_timing_helper] == "" } {
  rename repair_timing_helper orfs_repair_timing_helper
  proc repair_timing_helper { args } {
    orfs_repair_timing_helper -max_buffer_percent 100 {*}$args
  }
}
