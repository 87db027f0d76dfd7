source $::env(SCRIPTS_DIR)/load.tcl
load_design 6_final.odb 6_final.sdc
set_propagated_clock [all_clocks]
read_spef $::env(RESULTS_DIR)/6_final.spef

set summary [open $::env(REPORTS_DIR)/hsb_layout.txt w]

# worst slack per corner
foreach corner $::env(CORNERS) {
  set scene [sta::find_scene $corner]
  foreach {check min_max} {setup max hold min} {
    set slack [expr { [sta::worst_slack_scene $scene $min_max] * 1e12 }]
    puts $summary [format "slack %s %s %.1f" $check $corner $slack]
  }
}

# signal nets that join two or more pins but carry no routed wire
set unrouted 0
foreach net [[ord::get_db_block] getNets] {
  if { [$net getSigType] in {POWER GROUND} } {
    continue
  }
  if { [llength [$net getITerms]] + [llength [$net getBTerms]] < 2 } {
    continue
  }
  if { [$net getWire] == "NULL" } {
    incr unrouted
  }
}
puts $summary "unrouted $unrouted"
close $summary
