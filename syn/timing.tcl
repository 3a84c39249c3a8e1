source $::env(SCRIPTS_DIR)/load.tcl

set stage $::env(HMP_TIMING_STAGE)
if { $stage eq "synth" } {
  load_design 1_synth.odb 1_synth.sdc

  # The synchronous reset reaches every flop through one unbuffered net before placement,
  # so its paths are cut here and timed after the reset tree is built.
  set_false_path -from [get_ports rst_n]
} elseif { $stage eq "placed" } {
  load_design 3_4_place_resized.odb 2_floorplan.sdc
  estimate_parasitics -placement
} else {
  error "unknown timing stage $stage"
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
proc value_or_zero { values key } {
  if { [dict exists $values $key] } {
    return [dict get $values $key]
  }
  return 0
}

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
