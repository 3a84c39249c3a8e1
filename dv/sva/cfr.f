hmp_cfr_peak_chk.sv
hmp_cfr_gen_chk.sv
hmp_cfr_cpg_chk.sv
hmp_cfr_stage_chk.sv
