# Slow-corner setup timing of one unit netlist from unit.tcl, after high-fanout repair.
# No placement, so wires are estimated from the pin loads only.
set platform $::env(PLATFORM_DIR)
set sram_dir $::env(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_sram

read_lef $platform/lef/sg13g2_tech.lef
read_lef $platform/lef/sg13g2_stdcell.lef
foreach lef [glob -directory $sram_dir/lef RM_IHPSG13_*.lef] {
  read_lef $lef
}
read_liberty $platform/lib/sg13g2_stdcell_slow_1p08V_125C.lib
foreach lib [glob -directory $sram_dir/lib RM_IHPSG13_*_slow_1p08V_125C.lib] {
  read_liberty $lib
}
read_verilog $::env(HMP_UNIT_NETLIST)
link_design hmp_unit
read_sdc $::env(HMP_ROOT)/syn/constraint.sdc

# the unit reset comes from one register of the reset tree, buffered after placement
set reset_ports [get_ports -quiet *rst*]
if {[llength $reset_ports] > 0} {
  set_false_path -from $reset_ports
}

set_dont_use {sg13g2_lgcp_1 sg13g2_sighold sg13g2_slgcp_1 sg13g2_dfrbp_2}
repair_design -buffer_gain 4

report_checks -path_delay max -group_path_count 5 -endpoint_path_count 1 -fields {fanout} -digits 2
report_worst_slack -max -digits 2
report_tns -digits 1
