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

# The requirements give the array 48-bit accumulators (acc_*_q), and no register of the array may
# be wider. Its register arrays are read as memories, so they are mapped to flops first.
set array_module hmp_adapt_mac*
set acc_width 48

proc list_cells {selection file} {
  yosys tee -q -o $file select -list {*}$selection
  set handle [open $file r]
  set names {}
  foreach line [split [read $handle] "\n"] {
    if {$line ne ""} {
      lappend names $line
    }
  }
  close $handle
  return $names
}

yosys memory_map $array_module
set array_flops [list $array_module/t:\$*dff*]
set wide [list_cells [concat $array_flops $array_module/r:WIDTH>$acc_width %i] build/elab/array_wide.txt]
set accumulators [list_cells [concat $array_module/w:*acc_*_q %ci1 $array_flops %i \
    $array_module/r:WIDTH=$acc_width %i] build/elab/array_accumulators.txt]

foreach path $wide {
  set slash [string first / $path]
  set width [rtlil::get_param -uint [string range $path 0 [expr {$slash - 1}]] \
      [string range $path [expr {$slash + 1}] end] WIDTH]
  puts "array register of $width bits: $path"
}
puts "elab: [llength $accumulators] accumulator registers of $acc_width bits in the array,\
    [llength $wide] registers wider"
if {[llength $wide] > 0} {
  error "elab found array registers wider than $acc_width bits"
}
if {[llength $accumulators] == 0} {
  error "elab found no $acc_width-bit accumulator in the array, so the width check saw nothing"
}
