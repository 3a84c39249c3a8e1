[gold]
read_slang @GOLD@/rtl/hmp_pkg.sv @GOLD@/rtl/hmp_keep_reg.sv @GOLD@/rtl/hmp_reset_leaves.sv @GOLD@/rtl/hmp_clock_gate.sv @GOLD@/rtl/hmp_ram_1p.sv @GOLD@/rtl/hmp_cfr_gen.sv --top hmp_cfr_gen --blackboxed-module hmp_ram_1p --blackboxed-module hmp_clock_gate
prep -top hmp_cfr_gen
opt -full
setundef -zero -init

[gate]
read_slang @GATE@/rtl/hmp_pkg.sv @GATE@/rtl/hmp_keep_reg.sv @GATE@/rtl/hmp_reset_leaves.sv @GATE@/rtl/hmp_clock_gate.sv @GATE@/rtl/hmp_ram_1p.sv @GATE@/rtl/hmp_cfr_gen.sv --top hmp_cfr_gen --blackboxed-module hmp_ram_1p --blackboxed-module hmp_clock_gate
prep -top hmp_cfr_gen
opt -full
setundef -zero -init

# The table RAM and the clock gate are black boxes, so their inputs are proved equal and their outputs
# are shared. The sequencer registers are left unmatched and pdr proves that index, bank and odd agree in
# every state in which they are read, from the pulse start that loads them on.
[match hmp_cfr_gen]
gold-nomatch state
gold-nomatch index
gold-nomatch bank
gold-nomatch odd
gold-nomatch odd_pipe
gold-nomatch step_pipe
gate-nomatch state
gate-nomatch index
gate-nomatch bank
gate-nomatch odd
gate-nomatch odd_pipe
gate-nomatch step_pipe

[collect hmp_cfr_gen]
group /(.*)/ \1

# reading is an output port, so it stays matched; merging it into the partition of the registered
# taps keeps it from becoming a free input there. The tap select feeds the tap registers and the tap
# sum registers, so both and the select are one partition, in which the odd flags are not free.
[partition hmp_cfr_gen]
merge /^(tap|tap_q|tap_sum_q|reading)$/

[strategy pdr]
use sby
engine abc pdr
xprop off
