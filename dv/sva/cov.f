hmp_carrier_cov.sv
hmp_cfr_cov.sv
hmp_dpd_cov.sv
hmp_guard_cov.sv
hmp_regs_cov.sv
hmp_adapt_cov.sv
