# The ports of a unit run are timed against the ideal clock while its flops see the
# clock tree's insertion delay, so hold repair on the inputs needs more buffers than
# the resizer's default cap of 20% of the cells.
rename repair_timing_helper repair_timing_capped
proc repair_timing_helper { args } {
  repair_timing_capped {*}$args -max_buffer_percent 100
}
