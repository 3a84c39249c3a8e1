hmp_pkg.sv
hmp_iq_if.sv
hmp_win_if.sv
hmp_phase_if.sv
hmp_adapt_cfg_if.sv
hmp_ram_port_if.sv
hmp_mac_if.sv
hmp_lut_if.sv
hmp_car_cfg_if.sv
hmp_cfr_cfg_if.sv
hmp_dpd_cfg_if.sv
hmp_guard_cfg_if.sv
hmp_ram_1p.sv
hmp_ram_2p.sv
hmp_clock_gate.sv
hmp_reset_sync.sv
hmp_keep_reg.sv
hmp_reset_leaves.sv
hmp_dpd_csa.sv
