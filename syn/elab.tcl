# the latch wrapper and the clock-gate model are the only intended latches
set latch_modules {hmp_latch hmp_clock_gate}

yosys read_slang -F rtl/hmp.f --top hmp_top --keep-hierarchy
yosys hierarchy -check -top hmp_top
yosys proc
yosys opt_clean

yosys check -assert

file mkdir build/elab
yosys tee -q -o build/elab/latches.txt select -list t:\$dlatch t:\$adlatch t:\$dlatchsr t:\$_DLATCH_*
set handle [open build/elab/latches.txt r]
set unintended 0
set intended 0
foreach line [split [read $handle] "\n"] {
  if {$line eq ""} {
    continue
  }
  set module [lindex [split $line /] 0]
  set allowed 0
  foreach name $latch_modules {
    if {[string match "*$name*" $module]} {
      set allowed 1
    }
  }
  if {$allowed} {
    incr intended
  } else {
    puts "unintended latch: $line"
    incr unintended
  }
}
close $handle

puts "elab: $intended latches in [join $latch_modules {, }], $unintended unintended"
if {$unintended > 0} {
  error "elab found unintended latches"
}
if {$intended == 0} {
  error "elab found no latch arrays, so the latch check saw nothing"
}
