source $::env(SCRIPTS_DIR)/load.tcl
load_design 1_synth.odb 1_synth.sdc

# the reset fan-out is not buffered before placement, so only data pins are timed here
set_false_path -from [get_ports rst_n]

report_checks -path_delay max -group_path_count 10 -format full_clock_expanded -fields {slew cap fanout}
report_worst_slack -max
report_tns
report_design_area
