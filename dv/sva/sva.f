-F carrier.f
-F cfr.f
-F dpd.f
-F regs.f
-F adapt.f
-F cov.f
