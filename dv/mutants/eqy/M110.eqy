[gold]
read_slang @GOLD@/rtl/hmp_pkg.sv @GOLD@/rtl/hmp_keep_reg.sv @GOLD@/rtl/hmp_dpd_csa.sv @GOLD@/rtl/hmp_reset_leaves.sv @GOLD@/rtl/hmp_phase_if.sv @GOLD@/rtl/hmp_adapt_cfg_if.sv @GOLD@/rtl/hmp_ram_port_if.sv @GOLD@/rtl/hmp_mac_if.sv @GOLD@/rtl/hmp_lut_if.sv @GOLD@/rtl/hmp_win_if.sv @GOLD@/rtl/hmp_ram_1p.sv @GOLD@/rtl/hmp_clock_gate.sv @GOLD@/rtl/hmp_magnitude.sv @GOLD@/rtl/hmp_adapt_mac.sv @GOLD@/rtl/hmp_gram_basis.sv @GOLD@/rtl/hmp_gram_sched.sv @GOLD@/rtl/hmp_gram.sv @GOLD@/rtl/hmp_lutgen.sv @GOLD@/dv/mutants/eqy/hmp_lutgen_gram_eqy.sv --top hmp_lutgen_gram_eqy --allow-toplevel-iface-ports --blackboxed-module hmp_ram_1p --blackboxed-module hmp_clock_gate
prep -top hmp_lutgen_gram_eqy
flatten
memory_map
opt -full
setundef -zero -init

[gate]
read_slang @GATE@/rtl/hmp_pkg.sv @GATE@/rtl/hmp_keep_reg.sv @GATE@/rtl/hmp_dpd_csa.sv @GATE@/rtl/hmp_reset_leaves.sv @GATE@/rtl/hmp_phase_if.sv @GATE@/rtl/hmp_adapt_cfg_if.sv @GATE@/rtl/hmp_ram_port_if.sv @GATE@/rtl/hmp_mac_if.sv @GATE@/rtl/hmp_lut_if.sv @GATE@/rtl/hmp_win_if.sv @GATE@/rtl/hmp_ram_1p.sv @GATE@/rtl/hmp_clock_gate.sv @GATE@/rtl/hmp_magnitude.sv @GATE@/rtl/hmp_adapt_mac.sv @GATE@/rtl/hmp_gram_basis.sv @GATE@/rtl/hmp_gram_sched.sv @GATE@/rtl/hmp_gram.sv @GATE@/rtl/hmp_lutgen.sv @GATE@/dv/mutants/eqy/hmp_lutgen_gram_eqy.sv --top hmp_lutgen_gram_eqy --allow-toplevel-iface-ports --blackboxed-module hmp_ram_1p --blackboxed-module hmp_clock_gate
prep -top hmp_lutgen_gram_eqy
flatten
memory_map
opt -full
setundef -zero -init

# (M110, M114) The build is proved together with the Gram unit, whose multiplexer hands the array
# to the owner of the phase and whose array reads c only for MAC_CORR. The wrapper gives the two
# units separate phase and configuration ports, so every interleaving of owners is covered, at
# MEM_DEPTH 2, LUT_ENTRIES 16 and CAPTURE_LEN 1024. The Gram RAM and the clock gate are black
# boxes, and their inputs are proved equal.
#
# The c operand of the build and the bus behind the multiplexer carry the stuck bit. They are left
# unmatched, so the proof is made on the operand registers of the array that read them. The
# operation of the build and of the bus are left unmatched too, so that the build's constant
# MAC_MUL reaches those registers instead of a free operation.
[match hmp_lutgen_gram_eqy]
gold-nomatch lutgen_mac.c_re
gold-nomatch lutgen_mac.c_im
gold-nomatch lutgen_mac.op
gold-nomatch u_gram.array_bus.c_re
gold-nomatch u_gram.array_bus.c_im
gold-nomatch u_gram.array_bus.op
gate-nomatch lutgen_mac.c_re
gate-nomatch lutgen_mac.c_im
gate-nomatch lutgen_mac.op
gate-nomatch u_gram.array_bus.c_re
gate-nomatch u_gram.array_bus.c_im
gate-nomatch u_gram.array_bus.op

# one partition per signal rather than per bit keeps the run within minutes
[collect hmp_lutgen_gram_eqy]
group /(.*)/ \1

# The partial products of the array are sums of Booth digit rows, which the SAT strategy does not
# close in reasonable time although gold and gate hold the same logic there, so a partition that
# it has not proved in 30 seconds goes to ABC's PDR, which merges the identical structure first.
[strategy sat]
use sat
depth 5
timeout 30

[strategy pdr]
use sby
engine abc pdr
