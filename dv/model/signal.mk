SIGNAL_DIR := $(patsubst %/,%,$(dir $(lastword $(MAKEFILE_LIST))))
SIGNAL_BUILD := $(SIGNAL_DIR)/../../build/signal
SIGNAL_SOURCES := $(addprefix $(SIGNAL_DIR)/,hmp_stimulus.cpp hmp_pulse.cpp hmp_pa.cpp hmp_dpd_ref.cpp signal_check.cpp)
SIGNAL_CXXFLAGS := -std=c++17 -O2 -Wall -Wextra -isystem /usr/include/eigen3

# the quantized LUT is checked through the bit-exact actuator of the model
SIGNAL_SOURCES += $(wildcard $(SIGNAL_DIR)/hmp_model*.cpp)
SIGNAL_CXXFLAGS += -DHMP_HAVE_ACTUATOR

.PHONY: signal-check
signal-check: $(SIGNAL_BUILD)/signal_check
	@mkdir -p $(SIGNAL_BUILD)/dump
	$(SIGNAL_BUILD)/signal_check $(SIGNAL_DIR)/../scripts/analyze.py $(SIGNAL_BUILD)/dump
	python3 $(SIGNAL_DIR)/../scripts/check_filters.py --selftest

$(SIGNAL_BUILD)/signal_check: $(SIGNAL_SOURCES) $(wildcard $(SIGNAL_DIR)/*.h) $(SIGNAL_DIR)/signal.mk
	@mkdir -p $(SIGNAL_BUILD)
	$(CXX) $(SIGNAL_CXXFLAGS) -o $@ $(SIGNAL_SOURCES)
