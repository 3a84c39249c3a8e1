# Per-unit area estimate: UNIT names the instance in hmp_top (u_carrier).
# Every unit is read in place, so its interface ports and parameters are those of the chip.
set instance $::env(HMP_UNIT)
set report $::env(HMP_UNIT_REPORT)
set liberty $::env(PLATFORM_DIR)/lib/sg13g2_stdcell_typ_1p20V_25C.lib
set dont_use {-dont_use sg13g2_lgcp_1 -dont_use sg13g2_sighold -dont_use sg13g2_slgcp_1 -dont_use sg13g2_dfrbp_2}

yosys read_liberty -lib $liberty

# the SRAM macros stay black boxes, so a unit with a RAM is not counted as a flop array
set sram_dir $::env(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_sram/lib
foreach macro [glob -directory $sram_dir RM_IHPSG13_*_typ_1p20V_25C.lib] {
  yosys read_liberty -lib $macro
}
yosys read_slang -F $::env(HMP_RTL)/hmp.f -D HMP_IHP_CELLS -D HMP_IHP_MACROS --top hmp_top --keep-hierarchy

# the front end names a module after its instance path
yosys tee -q -o $report.modules ls
set handle [open $report.modules r]
set unit ""
foreach line [split [read $handle] "\n"] {
  set name [string trim $line]
  if {[string match "*\$hmp_top.$instance" $name]} {
    set unit $name
  }
}
close $handle
if {$unit eq ""} {
  error "no module for instance $instance"
}

yosys hierarchy -top $unit
yosys synth -flatten -top $unit -booth
yosys dfflibmap -liberty $liberty {*}$dont_use
yosys abc -liberty $liberty {*}$dont_use
yosys opt_clean -purge
yosys tee -o $report stat -liberty $liberty

# netlist for make unit-timing, under a plain module name
if {[info exists ::env(HMP_UNIT_NETLIST)]} {
  yosys rename $unit hmp_unit
  yosys write_verilog -noattr -noexpr $::env(HMP_UNIT_NETLIST)
}
