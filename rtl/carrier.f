hmp_coef_pkg.sv
hmp_carrier_csd_pkg.sv
hmp_csd_mult.sv
hmp_carrier_sum_tree.sv
hmp_chan_fir.sv
hmp_nco.sv
hmp_carrier.sv
hmp_interp.sv
