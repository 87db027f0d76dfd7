source $::env(SCRIPTS_DIR)/load.tcl
load_design 1_synth.odb 1_synth.sdc

# the reset net is one unbuffered fanout of every control register until
# placement inserts its tree, so its paths are left out here and timed in layout
set_false_path -from [get_ports rst]

set summary [open $::env(REPORTS_DIR)/hsb_summary.txt w]
set path_limit 50000

# the unit of an instance is its top-level instance; a pin drops its own name first
# the database escapes brackets in instance names and the timer does not, so
# both are compared without escapes
# a unit below the size limit of hierarchical synthesis is flattened into the
# top, and its submodules keep its instance name before a dot (u_l1.u_data)
proc unit_of { name is_pin } {
  set parts [split [string map {\\ {}} $name] /]
  if { $is_pin } {
    set parts [lrange $parts 0 end-1]
  }
  if { [llength $parts] < 2 } {
    return top
  }
  return [lindex [split [lindex $parts 0] .] 0]
}

# worst slack per corner, then the worst path into each unit
foreach corner $::env(CORNERS) {
  set scene [sta::find_scene $corner]
  foreach {check min_max} {setup max hold min} {
    set slack [expr { [sta::worst_slack_scene $scene $min_max] * 1e12 }]
    puts $summary [format "slack %s %s %.1f" $check $corner $slack]

    set seen [dict create]
    set paths [find_timing_paths -path_delay $min_max -scenes $corner \
      -group_path_count $path_limit -endpoint_path_count 1 -sort_by_slack]
    foreach path $paths {
      set endpoint [get_full_name [get_property $path endpoint]]
      set unit [unit_of $endpoint 1]
      if { [dict exists $seen $unit] } {
        continue
      }
      dict set seen $unit 1
      set startpoint [get_full_name [get_property $path startpoint]]
      set path_slack [expr { [get_property $path slack] }]
      puts $summary [format "path %s %s %s %.1f %s %s" $check $corner $unit $path_slack \
        $startpoint $endpoint]
    }

    report_checks -path_delay $min_max -scenes $corner -group_path_count 20 \
      -endpoint_path_count 1 -fields {fanout input_pin} -digits 1 \
      > $::env(REPORTS_DIR)/hsb_${check}_${corner}.txt
  }
}

# cells and area by unit
set block [ord::get_db_block]
set dbu [$block getDbUnitsPerMicron]
set cells [dict create]
set area [dict create]
foreach inst [$block getInsts] {
  set unit [unit_of [$inst getName] 0]
  set master [$inst getMaster]
  dict incr cells $unit
  if { ![dict exists $area $unit] } {
    dict set area $unit 0.0
  }
  dict set area $unit [expr { [dict get $area $unit] + 1.0 * [$master getWidth] * [$master getHeight] / $dbu / $dbu }]
}
foreach unit [lsort [dict keys $cells]] {
  puts $summary [format "unit %s %d %.1f" $unit [dict get $cells $unit] [dict get $area $unit]]
}
close $summary
