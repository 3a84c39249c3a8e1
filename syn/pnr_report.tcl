source $::env(SCRIPTS_DIR)/load.tcl

# The routed design is timed at both corners with the parasitics that the flow's final
# step extracted.
load_design 6_final.odb 6_final.sdc
read_spef $::env(RESULTS_DIR)/6_final.spef
set_propagated_clock [all_clocks]

set summary [open $::env(REPORTS_DIR)/pnr_summary.txt w]

# die, core and area
set block [ord::get_db_block]
set die [$block getDieArea]
set core [$block getCoreArea]
set dbu [$block getDbUnitsPerMicron]
puts $summary [format "die %.1f %.1f" [expr {double([$die dx]) / $dbu}] [expr {double([$die dy]) / $dbu}]]
puts $summary [format "core %.1f %.1f" [expr {double([$core dx]) / $dbu}] [expr {double([$core dy]) / $dbu}]]

# fill and tap cells are physical only and do not count as standard-cell area
set physical [find_physical_only_masters]
set cell_area 0.0
set macro_area 0.0
set macro_count 0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  set area [expr {double([$master getWidth]) * [$master getHeight] / ($dbu * $dbu)}]
  if {[$master isBlock]} {
    set macro_area [expr {$macro_area + $area}]
    incr macro_count
  } elseif {[$master isCore] && [lsearch -exact $physical [$master getName]] < 0} {
    set cell_area [expr {$cell_area + $area}]
  }
}
set core_area [expr {double([$core dx]) * [$core dy] / ($dbu * $dbu)}]
puts $summary [format "cell_area %.1f" $cell_area]
puts $summary [format "macro_area %.1f %d" $macro_area $macro_count]
puts $summary [format "utilization %.2f" [expr {100.0 * ($cell_area + $macro_area) / $core_area}]]

# signal nets with two or more connections and no routed wire
set unrouted 0
foreach net [$block getNets] {
  if {[$net getSigType] in {POWER GROUND}} {
    continue
  }
  set connections [expr {[llength [$net getITerms]] + [llength [$net getBTerms]]}]
  if {$connections > 1 && [$net getWire] eq "NULL"} {
    incr unrouted
  }
}
puts $summary "unrouted $unrouted"

# setup and hold at every corner
foreach corner {slow fast} {
  foreach {check delay} {setup max hold min} {
    set paths [find_timing_paths -scenes $corner -path_delay $delay -sort_by_slack]
    if {[llength $paths] == 0} {
      error "no constrained $check path at the $corner corner"
    }
    set worst [worst_slack -scene $corner -$delay]
    set total [total_negative_slack -scene $corner -$delay]
    puts $summary [format "slack %s %s %.3f %.3f" $corner $check $worst $total]
  }
  report_power -scene $corner > $::env(REPORTS_DIR)/pnr_power_$corner.txt
  report_checks -scenes $corner -path_delay max -group_path_count 5 -fields {fanout} -digits 3 \
    > $::env(REPORTS_DIR)/pnr_setup_$corner.rpt
  report_checks -scenes $corner -path_delay min -group_path_count 5 -fields {fanout} -digits 3 \
    > $::env(REPORTS_DIR)/pnr_hold_$corner.rpt
}
close $summary
