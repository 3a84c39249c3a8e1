[options]
mode prove
depth 20

[engines]
smtbmc bitwuzla

[script]
read_slang -F rtl/common.f rtl/hmp_align_farrow_pkg.sv rtl/hmp_align_divider.sv rtl/hmp_align_search.sv rtl/hmp_align_fit.sv rtl/hmp_align_farrow.sv rtl/hmp_align.sv hmp_phase_fv_chk.sv hmp_fv_reset.sv hmp_align_fv.sv --top hmp_align_fv
prep -top hmp_align_fv
select -set gated w:*_clk %co1:+[CLK] t:$dff %i
cutpoint @gated
cutpoint c:*u_align.u_fit.u_divider.shifted* c:*u_align.u_fit.u_divider.divisor_held* c:*u_align.u_fit.u_divider.quotient*
cutpoint c:*u_align.u_fit.mu* c:*u_align.first_half* c:*u_align.obs_ram.wdata*

[files]
rtl rtl
hmp_fv_reset.sv dv/formal/hmp_fv_reset.sv
hmp_adapt_fv_client.svh dv/formal/hmp_adapt_fv_client.svh
hmp_phase_fv_chk.sv dv/formal/hmp_phase_fv_chk.sv
hmp_align_fv.sv dv/formal/hmp_align_fv.sv
hmp_phase_ifs.svh dv/include/hmp_phase_ifs.svh
hmp_align_hookup.svh dv/include/hmp_align_hookup.svh
hmp_capture_ram_ifs.svh dv/include/hmp_capture_ram_ifs.svh
