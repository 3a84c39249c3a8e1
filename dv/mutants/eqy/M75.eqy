[gold]
read_slang @GOLD@/rtl/hmp_pkg.sv @GOLD@/rtl/hmp_phase_if.sv @GOLD@/rtl/hmp_adapt_cfg_if.sv @GOLD@/rtl/hmp_ram_port_if.sv @GOLD@/rtl/hmp_mac_if.sv @GOLD@/rtl/hmp_clock_gate.sv @GOLD@/rtl/hmp_solve_pkg.sv @GOLD@/rtl/hmp_recip.sv @GOLD@/rtl/hmp_solve_path.sv @GOLD@/rtl/hmp_solve_issue.sv @GOLD@/rtl/hmp_solve_exponent.sv @GOLD@/rtl/hmp_solve.sv @GOLD@/dv/mutants/eqy/eqy_solve.sv --top eqy_solve
prep -top eqy_solve
memory_map
opt -full

[gate]
read_slang @GATE@/rtl/hmp_pkg.sv @GATE@/rtl/hmp_phase_if.sv @GATE@/rtl/hmp_adapt_cfg_if.sv @GATE@/rtl/hmp_ram_port_if.sv @GATE@/rtl/hmp_mac_if.sv @GATE@/rtl/hmp_clock_gate.sv @GATE@/rtl/hmp_solve_pkg.sv @GATE@/rtl/hmp_recip.sv @GATE@/rtl/hmp_solve_path.sv @GATE@/rtl/hmp_solve_issue.sv @GATE@/rtl/hmp_solve_exponent.sv @GATE@/rtl/hmp_solve.sv @GOLD@/dv/mutants/eqy/eqy_solve.sv --top eqy_solve
prep -top eqy_solve
memory_map
opt -full

# The solve is read inside a wrapper that gives its interfaces the widths of the default build. The
# larger of two lengths is the same value when they are equal, so the product window does not change.
# one partition per signal rather than per bit keeps the run within minutes
[collect *]
group /(.*)/ \1

[strategy sat]
use sat
depth 5
