hmp_regs_chk.sv
hmp_guard_chk.sv
