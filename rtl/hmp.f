-F common.f
-F carrier.f
-F cfr.f
-F dpd.f
-F regs.f
-F adapt.f
hmp_top.sv
