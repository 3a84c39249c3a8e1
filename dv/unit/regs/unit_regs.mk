UNIT_RTL_regs = -F rtl/common.f -F rtl/regs.f dv/sva/hmp_regs_chk.sv

.PHONY: unit-run-regs

unit-run-regs: $(UNIT_BUILD)/regs/tb
	@mkdir -p $(UNIT_CASES)
	@echo "unit regs"
	$(UNIT_BUILD)/regs/tb --cases $(UNIT_CASES)/regs.txt $(UNIT_ARGS)

$(UNIT_BUILD)/regs/tb: $(UNIT_DEPS) $(wildcard dv/unit/regs/*)
	@mkdir -p $(UNIT_BUILD)/regs/obj
	$(VERILATOR) $(UNIT_VERILATOR_FLAGS) --top-module tb_regs \
	  $(UNIT_RTL_regs) +incdir+dv/unit/regs +incdir+dv/include dv/unit/regs/tb_regs.sv \
	  --Mdir $(UNIT_BUILD)/regs/obj -o $(abspath $@) \
	  -CFLAGS "$(UNIT_CXXFLAGS)" \
	  -MAKEFLAGS "OPT_FAST=-O2 OPT_SLOW=-O1" \
	  $(abspath dv/unit/regs/tb_regs.cpp $(UNIT_MODEL_SRCS))

UNIT_EXTRA_TARGETS += unit-run-regs
