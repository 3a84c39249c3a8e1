PNR_BUILD := $(CURDIR)/$(BUILD)/pnr
PNR_CORES := $(JOBS)

PNR_MAKE = $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(CURDIR)/syn/layout.mk \
  HMP_ROOT=$(CURDIR) HMP_RTL_FILES="$(HMP_RTL_FILES)" WORK_HOME=$(PNR_BUILD) NUM_CORES=$(PNR_CORES)

.PHONY: pnr pnr-report

# synthesis through detailed routing and the final report, then the summary of both corners
pnr:
	@mkdir -p $(PNR_BUILD)
	$(PNR_MAKE) finish
	$(PNR_MAKE) run RUN_SCRIPT=$(CURDIR)/syn/pnr_report.tcl RUN_LOG_NAME_STEM=pnr_report
	$(PYTHON) syn/pnr_report.py $(PNR_BUILD)

pnr-report:
	$(PNR_MAKE) run RUN_SCRIPT=$(CURDIR)/syn/pnr_report.tcl RUN_LOG_NAME_STEM=pnr_report
	$(PYTHON) syn/pnr_report.py $(PNR_BUILD)
