source $::env(SCRIPTS_DIR)/load.tcl

proc value_or_zero { values key } {
  if { [dict exists $values $key] } {
    return [dict get $values $key]
  }
  return 0
}

set stage $::env(HMP_TIMING_STAGE)
if { $stage eq "synth" } {
  load_design 1_synth.odb 1_synth.sdc

  # Each reset tree register reaches its part of a unit through one unbuffered net before
  # placement, so its paths are cut here and timed after resize has buffered them.
  set reset_tree [concat [get_cells -quiet u_reset_sync*] [get_cells -quiet -hierarchical *u_reset_leaves*]]
  if { [llength $reset_tree] == 0 } {
    puts "warning: no reset tree cells, reset paths stay in the synthesis timing"
  } else {
    set_false_path -from $reset_tree
  }
} elseif { $stage eq "placed" } {
  load_design 3_4_place_resized.odb 2_floorplan.sdc
  estimate_parasitics -placement
} else {
  error "unknown timing stage $stage"
}

# standard-cell area per unit after placement and resize, for area.py
if { $stage eq "placed" } {
  set block [ord::get_db_block]
  set dbu [$block getDbUnitsPerMicron]
  set cell_area [dict create]
  set buffer_area [dict create]
  foreach inst [$block getInsts] {
    set master [$inst getMaster]
    if { [$master isBlock] } {
      continue
    }
    set area [expr {double([$master getWidth]) * [$master getHeight] / ($dbu * $dbu)}]
    set unit [lindex [split [$inst getName] /] 0]
    if { ![string match u_* $unit] || [string first . $unit] >= 0 } {
      set unit top
    }
    dict set cell_area $unit [expr {[value_or_zero $cell_area $unit] + $area}]
    if { [regexp {^sg13g2_(buf_|dlygate)} [$master getName]] } {
      dict set buffer_area $unit [expr {[value_or_zero $buffer_area $unit] + $area}]
    }
  }
  set area_file [open $::env(REPORTS_DIR)/placed_area.txt w]
  dict for {unit area} $cell_area {
    puts $area_file [format "unit %s %.1f %.1f" $unit $area [value_or_zero $buffer_area $unit]]
  }
  close $area_file
}

set corner slow
set path_count 10
set report_file $::env(REPORTS_DIR)/${stage}_timing.rpt
set paths_file $::env(REPORTS_DIR)/${stage}_timing_paths.txt

check_setup -verbose
report_checks -corner $corner -path_delay max -group_path_count $path_count \
  -format full_clock_expanded -fields {slew cap fanout} > $report_file
report_tns -max

# summary for area.py
set paths [find_timing_paths -corner $corner -path_delay max -group_path_count $path_count \
  -sort_by_slack]
if { [llength $paths] == 0 } {
  error "no constrained setup path at the $corner corner"
}
set summary [open $paths_file w]
puts $summary "corner $corner"
puts $summary "period [get_property [get_clocks clk] period]"
foreach path $paths {
  set start [get_full_name [get_property $path startpoint]]
  set end [get_full_name [get_property $path endpoint]]
  puts $summary "path [format %.3f [get_property $path slack]] $start $end"
}

# worst endpoint, failing endpoints and total negative slack of every unit

set worst_pin [dict create]
set failing [dict create]
set negative [dict create]
foreach pin [all_registers -data_pins] {
  set slack [get_property $pin slack_max]
  if { $slack eq "" || $slack eq "INF" || $slack > 1e20 } {
    continue
  }
  set unit [lindex [split [get_full_name $pin] /] 0]
  if { ![dict exists $worst_pin $unit] || $slack < [lindex [dict get $worst_pin $unit] 1] } {
    dict set worst_pin $unit [list $pin $slack]
  }
  if { $slack < 0 } {
    dict incr failing $unit
    dict set negative $unit [expr {[value_or_zero $negative $unit] + $slack}]
  }
}
dict for {unit entry} $worst_pin {
  set path [lindex [find_timing_paths -corner $corner -path_delay max -to [lindex $entry 0]] 0]
  set start [get_full_name [get_property $path startpoint]]
  set end [get_full_name [get_property $path endpoint]]
  puts $summary [format "unit %s %.3f %d %.1f %s %s" $unit [get_property $path slack] \
    [value_or_zero $failing $unit] [value_or_zero $negative $unit] $start $end]
}
close $summary
puts "$stage timing: [llength $paths] paths written to $paths_file"
