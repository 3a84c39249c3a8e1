# Runs inside the flow's canonicalize step after hmp_top is elaborated. The unit named
# by HMP_UNIT becomes the top under the plain name hmp_unit, so its ports and parameters
# are those it has in the chip.
set instance $::env(HMP_UNIT)
set unit ""
foreach module [tee -q -s result.string select -list-mod *] {
  if {[string match "*\$hmp_top.$instance" $module]} {
    set unit $module
  }
}
if {$unit eq ""} {
  error "no module for instance $instance"
}

hierarchy -top $unit
yosys rename $unit hmp_unit
hierarchy -check -top hmp_unit
