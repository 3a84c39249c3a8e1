[options]
mode prove
depth 8

[engines]
smtbmc bitwuzla

[script]
read_slang -F rtl/common.f rtl/hmp_adapt_seq.sv hmp_fv_reset.sv hmp_adapt_seq_fv.sv --top hmp_adapt_seq_fv
prep -top hmp_adapt_seq_fv

[files]
rtl rtl
hmp_fv_reset.sv dv/formal/hmp_fv_reset.sv
hmp_adapt_seq_fv.sv dv/formal/hmp_adapt_seq_fv.sv
hmp_seq_phase_ifs.svh dv/include/hmp_seq_phase_ifs.svh
