# The banks' macros are clocked about 130 ps after their flops, so the macro data pins fed
# straight from ports need hold buffers for more than the resizer's default cap of 20% of
# the cells.
rename repair_timing_helper repair_timing_capped
proc repair_timing_helper { args } {
  repair_timing_capped {*}$args -max_buffer_percent 100
}
