[options]
mode prove
depth 16

[engines]
smtbmc bitwuzla

[script]
read_slang -F rtl/common.f rtl/hmp_solve_pkg.sv rtl/hmp_recip.sv rtl/hmp_solve_path.sv rtl/hmp_solve_issue.sv rtl/hmp_solve_exponent.sv rtl/hmp_solve.sv hmp_phase_fv_chk.sv hmp_fv_reset.sv hmp_solve_fv.sv --top hmp_solve_fv
prep -top hmp_solve_fv
select -assert-any c:*u_solve.u_path.value_q*
select -set gated w:*_clk %co1:+[CLK] t:$dff %i
select -assert-any @gated
cutpoint @gated
cutpoint c:*u_solve.u_path.issue_a_* c:*u_solve.u_path.issue_b_* c:*u_solve.u_path.a_raw_q*
cutpoint c:*u_solve.u_path.middle_q* c:*u_solve.u_path.outer_q* c:*u_solve.u_path.value_q*
cutpoint c:*u_solve.u_path.shifted_q* c:*u_solve.u_path.overflow_q* c:*u_solve.u_path.result_field_q*
cutpoint c:*u_solve.pivot_q* c:*u_solve.scaled_pivot_q* c:*u_solve.u_issue.ram_wdata_q*
cutpoint c:*u_solve.u_recip.mantissa_q* c:*u_solve.u_recip.estimate_q* c:*u_solve.u_recip.left_q*
cutpoint c:*u_solve.u_recip.right_q*
cutpoint c:*u_solve.u_recip.accumulator_q*

[files]
rtl rtl
hmp_fv_reset.sv dv/formal/hmp_fv_reset.sv
hmp_adapt_fv_client.svh dv/formal/hmp_adapt_fv_client.svh
hmp_phase_fv_chk.sv dv/formal/hmp_phase_fv_chk.sv
hmp_solve_fv.sv dv/formal/hmp_solve_fv.sv
hmp_phase_ifs.svh dv/include/hmp_phase_ifs.svh
