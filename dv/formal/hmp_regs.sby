[options]
mode prove
depth 8

[engines]
smtbmc bitwuzla

[script]
read_slang -F rtl/common.f rtl/hmp_regs_field.sv rtl/hmp_regs_apb.sv rtl/hmp_regs_commit.sv rtl/hmp_regs_guard.sv rtl/hmp_regs_status.sv rtl/hmp_regs_adapt.sv rtl/hmp_regs.sv hmp_fv_reset.sv hmp_regs_fv.sv --top hmp_regs_fv
prep -top hmp_regs_fv
select -set gated w:*_clk %co1:+[CLK] t:$dff %i
cutpoint @gated

[files]
rtl rtl
hmp_fv_reset.sv dv/formal/hmp_fv_reset.sv
hmp_regs_fv.sv dv/formal/hmp_regs_fv.sv
hmp_regs_hookup.svh dv/include/hmp_regs_hookup.svh
