hmp_carrier_chk.sv
hmp_interp_chk.sv
