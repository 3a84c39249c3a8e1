FLOW_HOME ?= /opt/orfs/flow
SYN_BUILD := $(CURDIR)/$(BUILD)/syn
SYN_CORES := $(shell jobs=$(JOBS); echo $$(( jobs < 4 ? jobs : 4 )))

# rtl/hmp.f with its nested lists expanded, one path per word
HMP_RTL_FILES := $(shell awk '/^-F/ {while ((getline entry < ("rtl/" $$2)) > 0) if (entry != "") print "$(CURDIR)/rtl/" entry; next} NF {print "$(CURDIR)/rtl/" $$0}' $(RTL_LIST))

SYN_MAKE = $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(CURDIR)/syn/config.mk \
  HMP_ROOT=$(CURDIR) HMP_RTL_FILES="$(HMP_RTL_FILES)" WORK_HOME=$(SYN_BUILD) NUM_CORES=$(SYN_CORES)

.PHONY: synth

# the flow rebuilds on source changes only, so a new config or constraint starts afresh
$(SYN_BUILD)/config.stamp: syn/config.mk syn/constraint.sdc
	@mkdir -p $(SYN_BUILD)
	$(SYN_MAKE) clean_synth
	touch $@

synth: $(SYN_BUILD)/config.stamp
	$(SYN_MAKE) synth
	$(SYN_MAKE) run RUN_SCRIPT=$(CURDIR)/syn/timing.tcl RUN_LOG_NAME_STEM=synth_timing
	$(PYTHON) syn/area.py $(SYN_BUILD)
