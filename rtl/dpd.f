hmp_magnitude.sv
hmp_latch.sv
hmp_lut_array.sv
hmp_dpd_index.sv
hmp_dpd_act.sv
