# A miter of the unchanged and the mutated alignment at CAPTURE_LEN 1024. Both copies start from
# zero, reset at any time and share every input. Every register and clock gate latch except the
# first-issue flag is made an output, and the miter asserts that all outputs agree. The flag is
# read only when a search or sum issue comes, and those issues arrive as one unbroken run per pass
# after the flag was set in step 0 of the pass. The run is bounded by the read pipeline, so
# k-induction over 16 clocks closes without a helper on the flag. The clock gates are modelled
# with multiclock, and the top toggles the clock in every step.
[options]
mode prove
depth 32
multiclock on

[engines]
smtbmc bitwuzla

[script]
read_slang @GOLD@/rtl/hmp_pkg.sv @GOLD@/rtl/hmp_keep_reg.sv @GOLD@/rtl/hmp_reset_leaves.sv @GOLD@/rtl/hmp_iq_if.sv @GOLD@/rtl/hmp_win_if.sv @GOLD@/rtl/hmp_phase_if.sv @GOLD@/rtl/hmp_adapt_cfg_if.sv @GOLD@/rtl/hmp_ram_port_if.sv @GOLD@/rtl/hmp_mac_if.sv @GOLD@/rtl/hmp_clock_gate.sv @GOLD@/rtl/hmp_align_farrow_pkg.sv @GOLD@/rtl/hmp_align_divider.sv @GOLD@/rtl/hmp_align_search.sv @GOLD@/rtl/hmp_align_fit.sv @GOLD@/rtl/hmp_align_farrow.sv @GOLD@/rtl/hmp_align.sv -G CAPTURE_LEN=1024 --top hmp_align --allow-toplevel-iface-ports
prep -top hmp_align
flatten
memory_map
opt_clean
rename hmp_align gold
design -save gold_design
design -reset
read_slang @GATE@/rtl/hmp_pkg.sv @GATE@/rtl/hmp_keep_reg.sv @GATE@/rtl/hmp_reset_leaves.sv @GATE@/rtl/hmp_iq_if.sv @GATE@/rtl/hmp_win_if.sv @GATE@/rtl/hmp_phase_if.sv @GATE@/rtl/hmp_adapt_cfg_if.sv @GATE@/rtl/hmp_ram_port_if.sv @GATE@/rtl/hmp_mac_if.sv @GATE@/rtl/hmp_clock_gate.sv @GATE@/rtl/hmp_align_farrow_pkg.sv @GATE@/rtl/hmp_align_divider.sv @GATE@/rtl/hmp_align_search.sv @GATE@/rtl/hmp_align_fit.sv @GATE@/rtl/hmp_align_farrow.sv @GATE@/rtl/hmp_align.sv -G CAPTURE_LEN=1024 --top hmp_align --allow-toplevel-iface-ports
prep -top hmp_align
flatten
memory_map
opt_clean
rename hmp_align gate
design -copy-from gold_design gold
setundef -zero -init gold gate
expose -dff gold/w:* gold/w:first_issue %d
expose -dff gate/w:* gate/w:first_issue %d
expose gold/w:*enable_latched gate/w:*enable_latched
miter -equiv -flatten -make_assert gold gate miter
read_verilog -formal -sv @GOLD@/dv/mutants/eqy/hmp_align_miter_top.sv
proc
hierarchy -top hmp_align_miter_top
flatten
setundef -undriven -anyseq
