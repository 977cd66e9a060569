# A unit's inputs have a minimum delay of 0 at the ideal clock edge, while its flops see the
# propagated clock, so every input that reaches a flop directly needs hold buffers. Pipeline
# units have hundreds of such bits, more than the resizer's default cap of 20% of the cells.
if { [info commands orfs_repair_timing_helper] eq "" } {
  rename repair_timing_helper orfs_repair_timing_helper
  proc repair_timing_helper { args } {
    orfs_repair_timing_helper -max_buffer_percent 100 {*}$args
  }
}
