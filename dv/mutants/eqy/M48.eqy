[gold]
read_slang @GOLD@/rtl/hmp_pkg.sv @GOLD@/rtl/hmp_coef_pkg.sv @GOLD@/rtl/hmp_cfr_scale.sv --top hmp_cfr_scale
prep -top hmp_cfr_scale
memory_map
opt -full

[gate]
read_slang @GATE@/rtl/hmp_pkg.sv @GATE@/rtl/hmp_coef_pkg.sv @GATE@/rtl/hmp_cfr_scale.sv --top hmp_cfr_scale
prep -top hmp_cfr_scale
memory_map
opt -full

# the low bits of the error product are shifted out before the factor
# register, so the partitions are cut at that register
[match hmp_cfr_scale]
gold-nomatch error_product
gate-nomatch error_product

[strategy sat]
use sat
depth 5
