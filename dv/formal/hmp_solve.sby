[options]
mode prove
depth 6

[engines]
smtbmc bitwuzla

[script]
read_slang -F rtl/common.f rtl/hmp_solve_pkg.sv rtl/hmp_recip.sv rtl/hmp_solve_path.sv rtl/hmp_solve.sv hmp_phase_fv_chk.sv hmp_solve_fv.sv --top hmp_solve_fv
prep -top hmp_solve_fv

[files]
rtl rtl
hmp_phase_fv_chk.sv dv/formal/hmp_phase_fv_chk.sv
hmp_solve_fv.sv dv/formal/hmp_solve_fv.sv
