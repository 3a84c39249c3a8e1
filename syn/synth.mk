FLOW_HOME ?= /opt/orfs/flow
SYN_BUILD := $(CURDIR)/$(BUILD)/syn
HMP_RTL_FILES := $(shell awk '/^-F/ {while ((getline entry < ("rtl/" $$2)) > 0) if (entry != "") print "$(CURDIR)/rtl/" entry; next} NF {print "$(CURDIR)/rtl/" $$0}' rtl/hmp.f)
SYN_MAKE = $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(CURDIR)/syn/config.mk \
  HMP_ROOT=$(CURDIR) HMP_RTL_FILES="$(HMP_RTL_FILES)" WORK_HOME=$(SYN_BUILD) NUM_CORES=$(JOBS)

.PHONY: synth

synth:
	@mkdir -p $(SYN_BUILD)
	$(SYN_MAKE) synth
	$(SYN_MAKE) run RUN_SCRIPT=$(CURDIR)/syn/timing.tcl RUN_LOG_NAME_STEM=synth_timing
	$(PYTHON) syn/area.py $(SYN_BUILD)
