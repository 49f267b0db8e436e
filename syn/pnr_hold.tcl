# Allow the resizer more buffers than its default of 20% of the cells. The
# clock gate unit has a thousand endpoints within the hold margin behind its
# gates, and the memory unit at the data inputs of its macros, and both reach
# that limit at the clock tree step.
rename repair_timing_helper kmap_repair_timing_helper

proc repair_timing_helper {args} {
  kmap_repair_timing_helper {*}$args -max_buffer_percent $::env(KMAP_BUFFER_PERCENT)
}
