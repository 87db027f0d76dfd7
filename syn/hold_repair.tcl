# Hold repair without the flow's default cap on inserted buffers.
#
# Sourced before clock tree synthesis and global routing of the runs named in
# HSB_HOLD_RUNS of syn/config.mk. Their data inputs go straight to flops
# through one level of logic, so with the SDC's minimum input delay every such
# path needs hold buffers once the clock tree is built, and there are more of
# them than the default cap of the resizer (20 percent of the cells) allows.
# The clock, the port delays and the slack margins are those of every run.
if {[info commands ::hsb_repair_timing_default] eq ""} {
  rename ::repair_timing_helper ::hsb_repair_timing_default
  proc ::repair_timing_helper {args} {
    ::hsb_repair_timing_default {*}$args -max_buffer_percent 100
  }
}
