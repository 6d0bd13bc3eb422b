# Hold repair with a larger buffer budget, sourced before CTS and global route.
# The constraints give every input port a 49 ps minimum delay from an ideal clock, while a
# unit with macros has 250 to 500 ps of clock insertion delay at its flops and macro pins.
# Every input path then needs buffers, beyond the resizer's default of 20% of the instances.
if { [info procs orfs_repair_timing_helper] == "" } {
  rename repair_timing_helper orfs_repair_timing_helper
  proc repair_timing_helper { args } {
    orfs_repair_timing_helper -max_buffer_percent 100 {*}$args
  }
}
