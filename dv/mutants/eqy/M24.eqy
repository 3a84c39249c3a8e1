[gold]
read_slang @GOLD@/rtl/hmp_pkg.sv @GOLD@/rtl/hmp_keep_reg.sv @GOLD@/rtl/hmp_reset_leaves.sv @GOLD@/rtl/hmp_iq_if.sv @GOLD@/rtl/hmp_guard_cfg_if.sv @GOLD@/rtl/hmp_cfr_cfg_if.sv @GOLD@/rtl/hmp_dpd_cfg_if.sv @GOLD@/rtl/hmp_guard.sv @GOLD@/dv/unit/guard/tb_guard.sv --top tb_guard
prep -top tb_guard
flatten
memory_map
opt -full
setundef -zero -init

[gate]
read_slang @GATE@/rtl/hmp_pkg.sv @GATE@/rtl/hmp_keep_reg.sv @GATE@/rtl/hmp_reset_leaves.sv @GATE@/rtl/hmp_iq_if.sv @GATE@/rtl/hmp_guard_cfg_if.sv @GATE@/rtl/hmp_cfr_cfg_if.sv @GATE@/rtl/hmp_dpd_cfg_if.sv @GATE@/rtl/hmp_guard.sv @GATE@/dv/unit/guard/tb_guard.sv --top tb_guard
prep -top tb_guard
flatten
memory_map
opt -full
setundef -zero -init

# The mutated register is set whenever the window tags of its stage are clear, and the trip flag it
# feeds is only read with the tags two stages on, which are then clear too. The three registers are
# left unmatched, start from the same state in both designs, and pdr proves the relation unbounded.
[match tb_guard]
gold-nomatch dut.peak_first_q
gold-nomatch dut.peak_trip_q
gold-nomatch dut.stage_tag_q
gate-nomatch dut.peak_first_q
gate-nomatch dut.peak_trip_q
gate-nomatch dut.stage_tag_q

# one partition per signal rather than per bit keeps the run within minutes
[collect tb_guard]
group /(.*)/ \1

[strategy pdr]
use sby
engine abc pdr
xprop off
