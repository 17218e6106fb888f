# Hold repair of a small module can need a buffer on most of its flops, past the
# default cap of 20% of the instances (a 128-bit shift register has no logic between
# its flops to size up). The cap is raised for the CTS and global route repairs.
if {[info commands repair_timing_helper_orfs] eq ""} {
  rename repair_timing_helper repair_timing_helper_orfs
  proc repair_timing_helper { args } {
    repair_timing_helper_orfs {*}$args -max_buffer_percent 100
  }
}
