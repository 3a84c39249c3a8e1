hmp_cfr_pulse_if.sv
hmp_cfr_scale.sv
hmp_cfr_peak.sv
hmp_cfr_gen.sv
hmp_cfr_cpg.sv
hmp_cfr_stage.sv
