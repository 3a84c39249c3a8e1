[options]
mode prove
depth 12

[engines]
smtbmc bitwuzla

[script]
read_slang -F rtl/common.f rtl/hmp_align_farrow_pkg.sv rtl/hmp_align_divider.sv rtl/hmp_align.sv hmp_phase_fv_chk.sv hmp_fv_reset.sv hmp_align_fv.sv --top hmp_align_fv
prep -top hmp_align_fv

[files]
rtl rtl
hmp_fv_reset.sv dv/formal/hmp_fv_reset.sv
hmp_adapt_fv_client.svh dv/formal/hmp_adapt_fv_client.svh
hmp_phase_fv_chk.sv dv/formal/hmp_phase_fv_chk.sv
hmp_align_fv.sv dv/formal/hmp_align_fv.sv
