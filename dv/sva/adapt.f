hmp_adapt_seq_chk.sv
hmp_obs_chk.sv
hmp_align_chk.sv
hmp_adapt_own_chk.sv
hmp_regs_adapt_chk.sv
hmp_adapt_mac_chk.sv
hmp_gram_chk.sv
hmp_solve_chk.sv
hmp_lutgen_chk.sv
hmp_top_chk.sv
