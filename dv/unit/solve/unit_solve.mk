UNIT_SOLVE_DIR := dv/unit/solve
UNIT_SOLVE_CONFIGS := solve_m4_l32 solve_m2_l16 solve_m4_l64
UNIT_SOLVE_SRCS = -F rtl/common.f rtl/hmp_solve_pkg.sv rtl/hmp_recip.sv rtl/hmp_solve_path.sv rtl/hmp_solve_issue.sv rtl/hmp_solve_exponent.sv rtl/hmp_solve.sv \
  rtl/hmp_lutgen.sv $(if $(wildcard dv/sva/hmp_solve_chk.sv),dv/sva/hmp_solve_chk.sv) \
  $(if $(wildcard dv/sva/hmp_lutgen_chk.sv),dv/sva/hmp_lutgen_chk.sv) \
  $(UNIT_SOLVE_DIR)/tb_solve_mac_model.sv $(UNIT_SOLVE_DIR)/tb_solve_ram_model.sv +incdir+dv/include $(UNIT_SOLVE_DIR)/tb_solve.sv
UNIT_SOLVE_CXXFLAGS := -std=c++17 -O2 -I/usr/include/eigen3 -I$(abspath dv/model)

$(foreach depth,2 4,$(foreach entries,16 32 64,\
  $(eval UNIT_G_solve_m$(depth)_l$(entries) := -GMEM_DEPTH=$(depth) -GLUT_ENTRIES=$(entries))\
  $(eval UNIT_D_solve_m$(depth)_l$(entries) := -DHMP_MEM_DEPTH=$(depth) -DHMP_LUT_ENTRIES=$(entries))))

.PHONY: unit-solve unit-solve-sweep $(addprefix unit-run-,$(UNIT_SOLVE_CONFIGS))

unit-solve: unit-run-solve_m4_l32

# measurement behind the LAMBDA and PIVOT_LOG2 defaults, not a pass or fail check
unit-solve-sweep: $(UNIT_BUILD)/solve_m4_l32/tb
	$(UNIT_BUILD)/solve_m4_l32/tb --test sweep --cases $(UNIT_CASES)/solve.txt

$(addprefix unit-run-,$(UNIT_SOLVE_CONFIGS)): unit-run-%: $(UNIT_BUILD)/%/tb
	@mkdir -p $(UNIT_CASES)
	@echo "unit $*"
	$(UNIT_BUILD)/$*/tb --cases $(UNIT_CASES)/solve.txt $(UNIT_ARGS)

define unit_solve_rule
$(UNIT_BUILD)/$(1)/tb: $$(UNIT_DEPS) $$(wildcard $(UNIT_SOLVE_DIR)/*)
	@mkdir -p $(UNIT_BUILD)/$(1)/obj
	$$(VERILATOR) $$(UNIT_VERILATOR_FLAGS) --top-module tb_solve $$(UNIT_G_$(1)) \
	  $$(UNIT_SOLVE_SRCS) --Mdir $(UNIT_BUILD)/$(1)/obj -o $$(abspath $$@) \
	  -CFLAGS "$$(UNIT_SOLVE_CXXFLAGS) $$(UNIT_D_$(1))" \
	  -MAKEFLAGS "OPT_FAST=-O2 OPT_SLOW=-O1" \
	  $$(abspath $(UNIT_SOLVE_DIR)/tb_solve.cpp)
endef

$(foreach config,$(UNIT_SOLVE_CONFIGS),$(eval $(call unit_solve_rule,$(config))))

UNIT_EXTRA_TARGETS += unit-run-solve_m4_l32 unit-run-solve_m2_l16
