hmp_dpd_act_chk.sv
hmp_dpd_lut_chk.sv
