hmp_regs_adapt.sv
hmp_regs.sv
hmp_guard.sv
