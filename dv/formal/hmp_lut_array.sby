# Bounded check. The latch banks need the two-phase clock model, under which the induction
# step of this flow does not advance the global clock, so the check is bounded instead. Every
# reachable state (any shadow and active contents at 4 entries, any registered inputs) is
# reached within 14 cycles of reset: the reset cycle, the input registers, four shadow writes,
# one copy, four more writes, the write latency and two edges for the checks. The depth of
# 48 steps is 24 cycles.
[options]
mode bmc
depth 48
multiclock on

[engines]
smtbmc bitwuzla

[script]
read_slang -F rtl/common.f rtl/hmp_latch.sv rtl/hmp_lut_array.sv hmp_lut_array_fv.sv --top hmp_lut_array_fv
prep -top hmp_lut_array_fv
setattr -set gclk 1 w:global_clk
select -assert-count 1 a:gclk

[files]
rtl rtl
hmp_lut_array_fv.sv dv/formal/hmp_lut_array_fv.sv
