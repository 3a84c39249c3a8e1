[options]
mode prove
depth 10

[engines]
smtbmc bitwuzla

[script]
read_slang -F rtl/common.f rtl/hmp_magnitude.sv rtl/hmp_latch.sv rtl/hmp_lut_array.sv rtl/hmp_dpd_index.sv rtl/hmp_dpd_act.sv hmp_fv_reset.sv hmp_dpd_act_fv.sv --top hmp_dpd_act_fv
prep -top hmp_dpd_act_fv
select -set gated w:*_clk %co1:+[CLK] t:$dff %i
cutpoint @gated t:$dlatch t:$adlatch

[files]
rtl rtl
hmp_fv_reset.sv dv/formal/hmp_fv_reset.sv
hmp_dpd_act_fv.sv dv/formal/hmp_dpd_act_fv.sv
hmp_dpd_act_hookup.svh dv/include/hmp_dpd_act_hookup.svh
