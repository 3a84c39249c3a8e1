UNIT_OBS_DIR := dv/unit/obs
UNIT_OBS_LENGTHS := 1024 4096
UNIT_OBS_RTL = -F rtl/common.f rtl/hmp_adapt_seq.sv rtl/hmp_obs.sv \
  dv/sva/hmp_adapt_seq_chk.sv dv/sva/hmp_obs_chk.sv dv/sva/hmp_adapt_cov.sv
UNIT_OBS_FLAGS := --binary --timing --assert -O2 -j 4 --x-assign unique --x-initial unique -Wno-fatal \
  -Wno-lint -Wno-style $(COVERAGE_FLAGS)

.PHONY: unit-obs unit-run-regs_adapt $(addprefix unit-run-obs_,$(UNIT_OBS_LENGTHS))

unit-obs: $(addprefix unit-run-obs_,$(UNIT_OBS_LENGTHS)) unit-run-regs_adapt

$(addprefix unit-run-obs_,$(UNIT_OBS_LENGTHS)): unit-run-obs_%: $(UNIT_BUILD)/obs_%/tb
	@echo "unit obs_$*"
	$(UNIT_BUILD)/obs_$*/tb +verilator+seed+$* +verilator+coverage+file+$(HMP_COVERAGE_DIR)/obs_$*.dat

$(UNIT_BUILD)/obs_%/tb: $(UNIT_DEPS) $(wildcard $(UNIT_OBS_DIR)/*)
	@mkdir -p $(UNIT_BUILD)/obs_$*/obj
	$(VERILATOR) $(UNIT_OBS_FLAGS) --top-module tb_obs -GCAPTURE_LEN=$* \
	  $(UNIT_OBS_RTL) +incdir+dv/include $(UNIT_OBS_DIR)/tb_obs.sv \
	  --Mdir $(UNIT_BUILD)/obs_$*/obj -o $(abspath $@) \
	  -MAKEFLAGS "OPT_FAST=-O2 OPT_SLOW=-O1"

UNIT_REGS_ADAPT_RTL = -F rtl/common.f rtl/hmp_regs_field.sv rtl/hmp_regs_apb.sv rtl/hmp_regs_commit.sv \
  rtl/hmp_regs_guard.sv rtl/hmp_regs_status.sv rtl/hmp_regs_adapt.sv rtl/hmp_regs.sv \
  dv/sva/hmp_regs_adapt_chk.sv $(wildcard dv/sva/hmp_regs_chk.sv)

unit-run-regs_adapt: $(UNIT_BUILD)/regs_adapt/tb
	@echo "unit regs_adapt"
	$(UNIT_BUILD)/regs_adapt/tb +verilator+coverage+file+$(HMP_COVERAGE_DIR)/regs_adapt.dat

# the register file and its unit interfaces are instantiated as in the register file testbench
$(UNIT_BUILD)/regs_adapt/tb: $(UNIT_DEPS) $(wildcard $(UNIT_OBS_DIR)/*) $(wildcard dv/unit/regs/*.svh)
	@mkdir -p $(UNIT_BUILD)/regs_adapt/obj
	$(VERILATOR) $(UNIT_OBS_FLAGS) --top-module tb_regs_adapt \
	  $(UNIT_REGS_ADAPT_RTL) +incdir+dv/unit/regs +incdir+dv/include $(UNIT_OBS_DIR)/tb_regs_adapt.sv \
	  --Mdir $(UNIT_BUILD)/regs_adapt/obj -o $(abspath $@) \
	  -MAKEFLAGS "OPT_FAST=-O2 OPT_SLOW=-O1"

UNIT_EXTRA_TARGETS += unit-obs
