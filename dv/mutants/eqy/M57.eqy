[gold]
read_slang @GOLD@/rtl/hmp_pkg.sv @GOLD@/rtl/hmp_keep_reg.sv @GOLD@/rtl/hmp_reset_leaves.sv @GOLD@/rtl/hmp_iq_if.sv @GOLD@/rtl/hmp_win_if.sv @GOLD@/rtl/hmp_phase_if.sv @GOLD@/rtl/hmp_adapt_cfg_if.sv @GOLD@/rtl/hmp_ram_port_if.sv @GOLD@/rtl/hmp_mac_if.sv @GOLD@/rtl/hmp_lut_if.sv @GOLD@/rtl/hmp_car_cfg_if.sv @GOLD@/rtl/hmp_cfr_cfg_if.sv @GOLD@/rtl/hmp_dpd_cfg_if.sv @GOLD@/rtl/hmp_guard_cfg_if.sv @GOLD@/rtl/hmp_clock_gate.sv @GOLD@/rtl/hmp_regs_apb.sv --top hmp_regs_apb --allow-toplevel-iface-ports --blackboxed-module hmp_clock_gate
prep -top hmp_regs_apb
memory_map
opt -full
setundef -zero -init

[gate]
read_slang @GATE@/rtl/hmp_pkg.sv @GATE@/rtl/hmp_keep_reg.sv @GATE@/rtl/hmp_reset_leaves.sv @GATE@/rtl/hmp_iq_if.sv @GATE@/rtl/hmp_win_if.sv @GATE@/rtl/hmp_phase_if.sv @GATE@/rtl/hmp_adapt_cfg_if.sv @GATE@/rtl/hmp_ram_port_if.sv @GATE@/rtl/hmp_mac_if.sv @GATE@/rtl/hmp_lut_if.sv @GATE@/rtl/hmp_car_cfg_if.sv @GATE@/rtl/hmp_cfr_cfg_if.sv @GATE@/rtl/hmp_dpd_cfg_if.sv @GATE@/rtl/hmp_guard_cfg_if.sv @GATE@/rtl/hmp_clock_gate.sv @GATE@/rtl/hmp_regs_apb.sv --top hmp_regs_apb --allow-toplevel-iface-ports --blackboxed-module hmp_clock_gate
prep -top hmp_regs_apb
memory_map
opt -full
setundef -zero -init

# Every target that the held access can take assigns the acknowledge, so its default is never seen.
# The target register is left unmatched, so pdr sees that it only ever holds one of the five targets.
[match hmp_regs_apb]
gold-nomatch target_q
gold-nomatch held_ack
gate-nomatch target_q
gate-nomatch held_ack

[collect hmp_regs_apb]
group /(.*)/ \1

[strategy sat]
use sat
depth 5

[strategy pdr]
use sby
engine abc pdr
xprop off
