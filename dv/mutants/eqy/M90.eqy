[gold]
read_slang @GOLD@/rtl/hmp_pkg.sv @GOLD@/rtl/hmp_keep_reg.sv @GOLD@/rtl/hmp_reset_leaves.sv @GOLD@/rtl/hmp_iq_if.sv @GOLD@/rtl/hmp_win_if.sv @GOLD@/rtl/hmp_phase_if.sv @GOLD@/rtl/hmp_adapt_cfg_if.sv @GOLD@/rtl/hmp_ram_port_if.sv @GOLD@/rtl/hmp_ram_1p.sv @GOLD@/rtl/hmp_clock_gate.sv @GOLD@/rtl/hmp_adapt_seq.sv @GOLD@/rtl/hmp_obs.sv --top hmp_obs -G CAPTURE_LEN=16 --allow-toplevel-iface-ports --blackboxed-module hmp_clock_gate
prep -top hmp_obs
flatten
memory_map
opt -full
setundef -zero -init

[gate]
read_slang @GATE@/rtl/hmp_pkg.sv @GATE@/rtl/hmp_keep_reg.sv @GATE@/rtl/hmp_reset_leaves.sv @GATE@/rtl/hmp_iq_if.sv @GATE@/rtl/hmp_win_if.sv @GATE@/rtl/hmp_phase_if.sv @GATE@/rtl/hmp_adapt_cfg_if.sv @GATE@/rtl/hmp_ram_port_if.sv @GATE@/rtl/hmp_ram_1p.sv @GATE@/rtl/hmp_clock_gate.sv @GATE@/rtl/hmp_adapt_seq.sv @GATE@/rtl/hmp_obs.sv --top hmp_obs -G CAPTURE_LEN=16 --allow-toplevel-iface-ports --blackboxed-module hmp_clock_gate
prep -top hmp_obs
flatten
memory_map
opt -full
setundef -zero -init

# The reference RAM address keeps its default only in the wait phase, where the RAM is not enabled,
# and the simulation model of the RAM takes neither a write nor a read without its enable. The model
# is read at a capture of 16 samples (8 words), which the argument does not depend on. The address
# and enable nets are left unmatched, so the words and the read register of the RAM are proved
# through them from the phase.
[match hmp_obs]
gold-nomatch ref_addr
gold-nomatch ref_enable
gold-nomatch u_ref_ram.addr
gold-nomatch u_ref_ram.enable
gate-nomatch ref_addr
gate-nomatch ref_enable
gate-nomatch u_ref_ram.addr
gate-nomatch u_ref_ram.enable

# one partition per signal rather than per bit keeps the run within minutes
[collect hmp_obs]
group /(.*)/ \1

[strategy pdr]
use sby
engine abc pdr
xprop off
