[options]
mode prove
depth 20

[engines]
smtbmc bitwuzla

[script]
read_slang -F rtl/common.f rtl/hmp_align_farrow_pkg.sv rtl/hmp_align_divider.sv rtl/hmp_align.sv hmp_phase_fv_chk.sv hmp_fv_reset.sv hmp_align_fv.sv --top hmp_align_fv
prep -top hmp_align_fv
cutpoint c:*u_align.u_divider.remainder* c:*u_align.u_divider.divisor_held* c:*u_align.u_divider.quotient*
cutpoint c:*u_align.best_value* c:*u_align.left_value* c:*u_align.right_value* c:*u_align.previous_value*
cutpoint c:*u_align.envelopes* c:*u_align.ref_envelopes* c:*u_align.window_* c:*u_align.hold_i* c:*u_align.hold_q*
cutpoint c:*u_align.taps* c:*u_align.mu* c:*u_align.first_half* c:*u_align.obs_ram.wdata*

[files]
rtl rtl
hmp_fv_reset.sv dv/formal/hmp_fv_reset.sv
hmp_adapt_fv_client.svh dv/formal/hmp_adapt_fv_client.svh
hmp_phase_fv_chk.sv dv/formal/hmp_phase_fv_chk.sv
hmp_align_fv.sv dv/formal/hmp_align_fv.sv
