[gold]
read_slang @GOLD@/rtl/hmp_pkg.sv @GOLD@/rtl/hmp_keep_reg.sv @GOLD@/rtl/hmp_reset_leaves.sv @GOLD@/rtl/hmp_iq_if.sv @GOLD@/rtl/hmp_win_if.sv @GOLD@/rtl/hmp_phase_if.sv @GOLD@/rtl/hmp_adapt_cfg_if.sv @GOLD@/rtl/hmp_ram_port_if.sv @GOLD@/rtl/hmp_mac_if.sv @GOLD@/rtl/hmp_lut_if.sv @GOLD@/rtl/hmp_car_cfg_if.sv @GOLD@/rtl/hmp_cfr_cfg_if.sv @GOLD@/rtl/hmp_dpd_cfg_if.sv @GOLD@/rtl/hmp_guard_cfg_if.sv @GOLD@/rtl/hmp_ram_1p.sv @GOLD@/rtl/hmp_ram_2p.sv @GOLD@/rtl/hmp_clock_gate.sv @GOLD@/rtl/hmp_align_farrow_pkg.sv @GOLD@/rtl/hmp_align_divider.sv @GOLD@/rtl/hmp_align_search.sv @GOLD@/rtl/hmp_align_fit.sv @GOLD@/rtl/hmp_align_farrow.sv @GOLD@/rtl/hmp_align.sv --top hmp_align --allow-toplevel-iface-ports
prep -top hmp_align
memory_map
opt -full

[gate]
read_slang @GATE@/rtl/hmp_pkg.sv @GATE@/rtl/hmp_keep_reg.sv @GATE@/rtl/hmp_reset_leaves.sv @GATE@/rtl/hmp_iq_if.sv @GATE@/rtl/hmp_win_if.sv @GATE@/rtl/hmp_phase_if.sv @GATE@/rtl/hmp_adapt_cfg_if.sv @GATE@/rtl/hmp_ram_port_if.sv @GATE@/rtl/hmp_mac_if.sv @GATE@/rtl/hmp_lut_if.sv @GATE@/rtl/hmp_car_cfg_if.sv @GATE@/rtl/hmp_cfr_cfg_if.sv @GATE@/rtl/hmp_dpd_cfg_if.sv @GATE@/rtl/hmp_guard_cfg_if.sv @GATE@/rtl/hmp_ram_1p.sv @GATE@/rtl/hmp_ram_2p.sv @GATE@/rtl/hmp_clock_gate.sv @GATE@/rtl/hmp_align_farrow_pkg.sv @GATE@/rtl/hmp_align_divider.sv @GATE@/rtl/hmp_align_search.sv @GATE@/rtl/hmp_align_fit.sv @GATE@/rtl/hmp_align_farrow.sv @GATE@/rtl/hmp_align.sv --top hmp_align --allow-toplevel-iface-ports
prep -top hmp_align
memory_map
opt -full

# obs_live is read only together with obs_slot, and every branch that sets
# obs_slot assigns obs_live, so the default never reaches a register. Both
# are left unmatched so that the proof sees them from the same branch.
[match hmp_align]
gold-nomatch obs_live
gold-nomatch obs_slot
gate-nomatch obs_live
gate-nomatch obs_slot

[collect hmp_align]
group /(.*)/ \1

[strategy sat]
use sat
depth 5
