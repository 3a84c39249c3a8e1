[gold]
read_slang @GOLD@/rtl/hmp_pkg.sv @GOLD@/rtl/hmp_keep_reg.sv @GOLD@/rtl/hmp_reset_leaves.sv @GOLD@/rtl/hmp_coef_pkg.sv @GOLD@/rtl/hmp_cfr_scale.sv --top hmp_cfr_scale
prep -top hmp_cfr_scale
memory_map
opt -full

[gate]
read_slang @GATE@/rtl/hmp_pkg.sv @GATE@/rtl/hmp_keep_reg.sv @GATE@/rtl/hmp_reset_leaves.sv @GATE@/rtl/hmp_coef_pkg.sv @GATE@/rtl/hmp_cfr_scale.sv --top hmp_cfr_scale
prep -top hmp_cfr_scale
memory_map
opt -full

# the mutated bit is shifted out before the mantissa register, so the
# partitions are cut at that register
[match hmp_cfr_scale]
gold-nomatch norm_full
gate-nomatch norm_full

[strategy sat]
use sat
depth 5
