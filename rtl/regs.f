hmp_regs.sv
hmp_guard.sv
