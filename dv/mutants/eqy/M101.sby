# (M101, M102) A miter of the unchanged and the mutated sequencer, taken from the two trees through
# a configuration of the miter, with shared inputs and a reset in the first cycle. It asserts that
# every output agrees and, as induction helpers, every register, except that the unit index and the
# late abort may differ in IDLE: the unit index is read only while a unit runs or is aborted and
# the late abort only in the swap, and every start from IDLE loads both. The count registers run
# on gated clocks, so the proof models the clock gates with multiclock.
[options]
mode prove
depth 8
multiclock on

[engines]
smtbmc bitwuzla

[script]
read_slang @GOLD@/rtl/hmp_pkg.sv @GOLD@/rtl/hmp_keep_reg.sv @GOLD@/rtl/hmp_reset_leaves.sv @GOLD@/rtl/hmp_phase_if.sv @GOLD@/rtl/hmp_clock_gate.sv -v goldlib=@GOLD@/rtl/hmp_adapt_seq.sv -v gatelib=@GATE@/rtl/hmp_adapt_seq.sv @GOLD@/dv/mutants/eqy/hmp_adapt_seq_miter_side.sv @GOLD@/dv/mutants/eqy/hmp_adapt_seq_miter.sv --top hmp_adapt_seq_miter_cfg
prep -top hmp_adapt_seq_miter
