[gold]
read_slang @GOLD@/rtl/hmp_pkg.sv @GOLD@/rtl/hmp_keep_reg.sv @GOLD@/rtl/hmp_reset_leaves.sv @GOLD@/rtl/hmp_coef_pkg.sv @GOLD@/rtl/hmp_carrier_csd_pkg.sv @GOLD@/rtl/hmp_iq_if.sv @GOLD@/rtl/hmp_clock_gate.sv @GOLD@/rtl/hmp_csd_mult.sv @GOLD@/rtl/hmp_interp.sv --top hmp_interp --allow-toplevel-iface-ports --blackboxed-module hmp_clock_gate
prep -top hmp_interp
memory_map
opt -full
setundef -zero -init

[gate]
read_slang @GATE@/rtl/hmp_pkg.sv @GATE@/rtl/hmp_keep_reg.sv @GATE@/rtl/hmp_reset_leaves.sv @GATE@/rtl/hmp_coef_pkg.sv @GATE@/rtl/hmp_carrier_csd_pkg.sv @GATE@/rtl/hmp_iq_if.sv @GATE@/rtl/hmp_clock_gate.sv @GATE@/rtl/hmp_csd_mult.sv @GATE@/rtl/hmp_interp.sv --top hmp_interp --allow-toplevel-iface-ports --blackboxed-module hmp_clock_gate
prep -top hmp_interp
memory_map
opt -full
setundef -zero -init

# The marker of the even half is loaded by the first push after reset, and no pair is popped before
# that push. The rate buffer registers are left unmatched, so pdr sees the order of push and pop.
[match hmp_interp]
gold-nomatch even_mark
gold-nomatch write_half
gold-nomatch read_pair
gold-nomatch occupancy
gold-nomatch pop
gate-nomatch even_mark
gate-nomatch write_half
gate-nomatch read_pair
gate-nomatch occupancy
gate-nomatch pop

[collect hmp_interp]
group /(.*)/ \1

[strategy sat]
use sat
depth 5

[strategy pdr]
use sby
engine abc pdr
xprop off
