hmp_regs_field.sv
hmp_regs_apb.sv
hmp_regs_commit.sv
hmp_regs_guard.sv
hmp_regs_status.sv
hmp_regs_adapt.sv
hmp_regs.sv
hmp_guard.sv
