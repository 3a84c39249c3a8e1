WIDTH_BUILD := $(BUILD)/width
WIDTH_SOURCES := $(addprefix dv/model/,width_check.cpp hmp_stimulus.cpp hmp_pulse.cpp hmp_pa.cpp hmp_dpd_ref.cpp \
  hmp_adapt_ref.cpp) \
  $(wildcard dv/model/hmp_model*.cpp)

# sweep lists, one dimension at a time, or every pair with WIDTH_GRID=1, for example
# make width-sweep-cfr WIDTH_GRID=1 WIDTH_TAPS=12,11 WIDTH_AMPLITUDES=12,11
WIDTH_GRID ?=
WIDTH_TAPS ?= 16,14,13,12,11,10,9,8
WIDTH_AMPLITUDES ?= 16,14,13,12,11,10,9,8
WIDTH_ENTRIES ?= 16,15,14,13,12,11,10
WIDTH_FRACTIONS ?= 10,9,8,7,6,5,4
# generator counts of the CFR builds: the default and mid build, the smallest and the largest
WIDTH_CFR_BUILDS ?= 4,2,8
# predistorter builds as LUT_ENTRIES,MEM_DEPTH pairs: the default, smallest and largest build
WIDTH_ACT_BUILDS ?= 32,4,16,2,64,4

# LUT hold margins in eighths, seeds, capture offsets in cycles, drive levels in dBFS and threads of the hold sweep
HOLD_MARGINS ?= 2,3,4,6,8
HOLD_SEEDS ?= 11,12,13,14,15
HOLD_OFFSETS ?= 0,3,150,400
HOLD_DRIVES ?= -10,-13,-20
HOLD_JOBS ?= 3

.PHONY: width-sweep width-sweep-cfr width-sweep-act hold-sweep

width-sweep: width-sweep-cfr width-sweep-act

width-sweep-cfr: $(WIDTH_BUILD)/width_check
	@mkdir -p $(WIDTH_BUILD)/dump
	$(WIDTH_BUILD)/width_check dv/scripts/analyze.py $(WIDTH_BUILD)/dump cfr$(if $(WIDTH_GRID),-grid) $(WIDTH_TAPS) $(WIDTH_AMPLITUDES) \
	  $(WIDTH_CFR_BUILDS)

width-sweep-act: $(WIDTH_BUILD)/width_check
	@mkdir -p $(WIDTH_BUILD)/dump
	$(WIDTH_BUILD)/width_check dv/scripts/analyze.py $(WIDTH_BUILD)/dump act$(if $(WIDTH_GRID),-grid) $(WIDTH_ENTRIES) $(WIDTH_FRACTIONS) \
	  $(WIDTH_ACT_BUILDS)

hold-sweep: $(WIDTH_BUILD)/width_check
	@mkdir -p $(WIDTH_BUILD)/hold
	$(WIDTH_BUILD)/width_check dv/scripts/analyze.py $(WIDTH_BUILD)/hold hold $(HOLD_MARGINS) $(HOLD_SEEDS) \
	  $(HOLD_OFFSETS) $(HOLD_DRIVES) $(HOLD_JOBS)

$(WIDTH_BUILD)/width_check: $(WIDTH_SOURCES) $(wildcard dv/model/*.h) dv/model/width.mk
	@mkdir -p $(WIDTH_BUILD)
	$(CXX) -std=c++17 -O2 -Wall -Wextra -Werror -isystem /usr/include/eigen3 -Idv/model -o $@ $(WIDTH_SOURCES) -lpthread
