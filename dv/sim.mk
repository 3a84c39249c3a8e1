SIM_BUILD := $(BUILD)/sim
SIM_CONFIGS := default min mid max

SIM_GPARAMS_default :=
SIM_GPARAMS_min := -GNUM_CARRIERS=1 -GMEM_DEPTH=2 -GLUT_ENTRIES=16 -GNUM_CPG=2 -GCAPTURE_LEN=1024
SIM_GPARAMS_mid := -GMEM_DEPTH=3 -GCAPTURE_LEN=2048
SIM_GPARAMS_max := -GMEM_DEPTH=4 -GLUT_ENTRIES=64 -GNUM_CPG=8

# the harness builds its reference model from the same values
SIM_DEFINES_default := -DHMP_NUM_CARRIERS=2 -DHMP_MEM_DEPTH=4 -DHMP_LUT_ENTRIES=32 -DHMP_NUM_CPG=4 -DHMP_CAPTURE_LEN=4096
SIM_DEFINES_min := -DHMP_NUM_CARRIERS=1 -DHMP_MEM_DEPTH=2 -DHMP_LUT_ENTRIES=16 -DHMP_NUM_CPG=2 -DHMP_CAPTURE_LEN=1024
SIM_DEFINES_mid := -DHMP_NUM_CARRIERS=2 -DHMP_MEM_DEPTH=3 -DHMP_LUT_ENTRIES=32 -DHMP_NUM_CPG=4 -DHMP_CAPTURE_LEN=2048
SIM_DEFINES_max := -DHMP_NUM_CARRIERS=2 -DHMP_MEM_DEPTH=4 -DHMP_LUT_ENTRIES=64 -DHMP_NUM_CPG=8 -DHMP_CAPTURE_LEN=4096

SIM_SVA_LIST := dv/sva/sva.f
SIM_WAIVERS := $(wildcard rtl/lint.vlt)
SIM_VFLAGS ?=
SIM_CPP := $(wildcard dv/sim/*.cpp) $(filter-out %_check.cpp,$(wildcard dv/model/*.cpp))
SIM_DEPS := $(wildcard rtl/*.sv rtl/*.f dv/sva/*.sv dv/sva/*.f dv/sim/*.sv dv/sim/*.cpp dv/sim/*.h dv/model/*.cpp dv/model/*.h sw/*.h)

.PHONY: sim $(addprefix sim-,$(SIM_CONFIGS))

# the configurations build side by side, each with four jobs
SIM_PARALLEL ?= 4

sim:
	@$(MAKE) --no-print-directory -j$(SIM_PARALLEL) $(addprefix sim-,$(SIM_CONFIGS))

$(addprefix sim-,$(SIM_CONFIGS)): sim-%: $(SIM_BUILD)/%/hmp_sim

$(SIM_BUILD)/%/hmp_sim: $(SIM_DEPS)
	@mkdir -p $(SIM_BUILD)/$*/obj
	flock $(SIM_BUILD)/$*/build.lock $(VERILATOR) --cc --exe --build --assert -O2 -j 4 \
	  --x-assign unique --x-initial unique \
	  --top-module $(TOP) $(SIM_GPARAMS_$*) $(SIM_VFLAGS) $(COVERAGE_FLAGS) \
	  $(SIM_WAIVERS) -F $(RTL_LIST) $(if $(SIM_SVA_LIST),-F $(SIM_SVA_LIST)) dv/sim/hmp_tap.sv \
	  --Mdir $(SIM_BUILD)/$*/obj -o $(abspath $(SIM_BUILD)/$*/hmp_sim) \
	  -CFLAGS "-std=c++17 -O2 -isystem /usr/include/eigen3 -I$(abspath sw) -I$(abspath dv/model) -I$(abspath dv/sim) $(SIM_DEFINES_$*)" \
	  -MAKEFLAGS "OPT_FAST=-O2 OPT_SLOW=-O1" \
	  $(abspath $(SIM_CPP))

# adaptation models and the coefficient check script on known answers
.PHONY: adapt-check
adapt-check: $(SIM_BUILD)/adapt_check
	$(SIM_BUILD)/adapt_check
	$(PYTHON) dv/scripts/check_coef.py --selftest

$(SIM_BUILD)/adapt_check: dv/model/adapt_check.cpp dv/model/hmp_adapt_ref.cpp dv/model/hmp_align_ref.cpp \
  dv/model/hmp_pa.cpp dv/model/hmp_dpd_ref.cpp $(wildcard dv/model/hmp_model*.cpp dv/model/*.h)
	@mkdir -p $(SIM_BUILD)
	$(CXX) -std=c++17 -O2 -Wall -Wextra -Werror -isystem /usr/include/eigen3 -Idv/model -o $@ \
	  $(filter %.cpp,$^)
