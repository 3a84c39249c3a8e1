hmp_adapt_seq.sv
hmp_obs.sv
hmp_align_farrow_pkg.sv
hmp_align_divider.sv
hmp_align_search.sv
hmp_align_fit.sv
hmp_align_farrow.sv
hmp_align.sv
hmp_adapt_mac.sv
hmp_gram_basis.sv
hmp_gram_sched.sv
hmp_gram.sv
hmp_solve_pkg.sv
hmp_recip.sv
hmp_solve_path.sv
hmp_solve_issue.sv
hmp_solve_exponent.sv
hmp_solve.sv
hmp_lutgen.sv
