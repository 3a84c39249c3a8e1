[options]
mode prove
depth 8

[engines]
smtbmc bitwuzla

[script]
read_slang -F rtl/common.f -F rtl/carrier.f rtl/hmp_cfr_pulse_if.sv rtl/hmp_cfr_scale.sv rtl/hmp_cfr_peak.sv hmp_fv_reset.sv hmp_cfr_peak_fv_probe.sv hmp_cfr_peak_fv.sv --top hmp_cfr_peak_fv
prep -top hmp_cfr_peak_fv
select -assert-any c:*u_peak.u_scale.*
cutpoint c:*u_peak.u_scale.*

[files]
rtl rtl
hmp_fv_reset.sv dv/formal/hmp_fv_reset.sv
hmp_cfr_peak_fv_probe.sv dv/formal/hmp_cfr_peak_fv_probe.sv
hmp_cfr_peak_fv.sv dv/formal/hmp_cfr_peak_fv.sv
