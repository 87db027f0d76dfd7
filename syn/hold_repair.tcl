# Hold repair without the flow's default cap on inserted buffers.
#
# The port delays refer to the clock at its source, while the flops of a run
# see it after the clock tree, so every path from an input port to a flop or
# macro needs hold buffers once the tree is built. A run with many such ports
# needs more of them than the default cap of the resizer (20 percent of the
# cells). The clock, the port delays and the slack margins stay those of
# every run.
if {[info commands ::hsb_repair_timing_default] eq ""} {
  rename ::repair_timing_helper ::hsb_repair_timing_default
  proc ::repair_timing_helper {args} {
    ::hsb_repair_timing_default {*}$args -max_buffer_percent 100
  }
}
