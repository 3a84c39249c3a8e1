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

# Accumulators of the arithmetic array are the flops of hmp_adapt_mac whose output returns to their
# input through an adder. A register split into several flops is counted once, by the adders of its loop.
set accumulator_bits 48
# four complex MACs, each with an I and a Q accumulator
set accumulator_count 8

proc selected {args} {
  yosys tee -q -o build/elab/selection.txt select -list {*}$args
  set handle [open build/elab/selection.txt r]
  set lines [split [string trim [read $handle]] "\n"]
  close $handle
  return [lsearch -all -inline -not -regexp $lines {^$|^Warning:}]
}

set accumulators [dict create]
foreach flop [selected hmp_adapt_mac*/t:*dff*] {
  # generate-block brackets in a name would be read as a character class
  set pattern [string map {[ ? ] ?} $flop]
  set split [string first / $pattern]
  set module [string range $pattern 0 [expr {$split - 1}]]
  yosys select -set flop $module/c:[string range $pattern [expr {$split + 1}] end]
  yosys select -assert-count 1 @flop
  yosys select -set ahead @flop %co:+\[Q\] @flop %d %coe*
  yosys select -set behind @flop %ci:+\[D\] @flop %d %cie*
  set adders [selected @ahead @behind %i \
    $module/t:\$add $module/t:\$sub %u $module/t:\$alu %u $module/t:\$macc* %u %i]
  if {[llength $adders] == 0} {
    continue
  }
  yosys tee -q -o build/elab/flop.txt dump @flop
  set handle [open build/elab/flop.txt r]
  set found [regexp {parameter \\WIDTH (\d+)} [read $handle] -> width]
  close $handle
  if {!$found} {
    error "elab could not read the width of $flop"
  }
  set key [lsort $adders]
  set name [string map {$driver$ {}} [string range $flop [expr {[string first / $flop] + 1}] end]]
  if {[dict exists $accumulators $key]} {
    lassign [dict get $accumulators $key] names bits
    dict set accumulators $key [list [concat $names [list $name]] [expr {$bits + $width}]]
  } else {
    dict set accumulators $key [list [list $name] $width]
  }
}

set wrong 0
foreach entry [lsort -index 0 [dict values $accumulators]] {
  lassign $entry names bits
  if {$bits != $accumulator_bits} {
    puts "accumulator [join $names { and }] of hmp_adapt_mac is $bits bits wide, not $accumulator_bits"
    incr wrong
  }
}
puts "elab: [dict size $accumulators] accumulators in hmp_adapt_mac, $wrong not $accumulator_bits bits wide"
if {[dict size $accumulators] == 0} {
  error "elab found no accumulator in hmp_adapt_mac, so the accumulator width check saw nothing"
}
if {[dict size $accumulators] != $accumulator_count} {
  error "the arithmetic array must have $accumulator_count accumulators"
}
if {$wrong > 0} {
  error "the arithmetic array must have $accumulator_bits-bit accumulators"
}
