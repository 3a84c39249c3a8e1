# PNR_CONFIG=min lays the unit out at the sizes of the min build (make pnr UNIT=u_gram PNR_CONFIG=min),
# for a unit whose layout at the default sizes does not finish in about four hours here.
PNR_CONFIG ?= default
PNR_BUILD := $(CURDIR)/$(BUILD)/pnr/$(UNIT)$(if $(filter-out default,$(PNR_CONFIG)),-$(PNR_CONFIG))
PNR_RESULTS = $(PNR_BUILD)/results/ihp-sg13g2/hampstead/base
PNR_CORES := $(shell jobs=$(JOBS); echo $$(( jobs < 4 ? jobs : 4 )))

PNR_MAKE = $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(CURDIR)/syn/layout.mk \
  HMP_ROOT=$(CURDIR) HMP_RTL_FILES="$(HMP_RTL_FILES)" HMP_UNIT=$(UNIT) WORK_HOME=$(PNR_BUILD) \
  NUM_CORES=$(PNR_CORES) VERILOG_TOP_PARAMS="$(subst =, ,$(PARAMS_$(PNR_CONFIG)))"

.PHONY: pnr pnr-report pnr-gate pnr-unit-check pnr-synth pnr-floorplan

pnr-unit-check:
	@test -n "$(UNIT)" || { echo "make pnr needs UNIT, the unit's instance in hmp_top (UNIT=u_lutgen)"; exit 1; }
	@test -n "$(filter $(PNR_CONFIG),$(CONFIGS))" || { echo "PNR_CONFIG must be one of $(CONFIGS)"; exit 1; }

# The flow elaborates the whole design once, with hmp_top as its top, and keeps the unit.
pnr: pnr-unit-check
	@mkdir -p $(PNR_BUILD)
	$(PNR_MAKE) DESIGN_NAME=hmp_top $(PNR_RESULTS)/1_1_yosys_canonicalize.rtlil
	$(PNR_MAKE) finish
	$(PNR_MAKE) run RUN_SCRIPT=$(CURDIR)/syn/pnr_report.tcl RUN_LOG_NAME_STEM=pnr_report
	$(PYTHON) syn/pnr_report.py $(PNR_BUILD)

# the flow's synthesis of one unit alone, for pnr-floorplan and pnr-gate (make pnr-synth UNIT=u_regs)
pnr-synth: pnr-unit-check
	@mkdir -p $(PNR_BUILD)
	$(PNR_MAKE) DESIGN_NAME=hmp_top $(PNR_RESULTS)/1_1_yosys_canonicalize.rtlil
	$(PNR_MAKE) $(PNR_RESULTS)/1_2_yosys.v

# floorplan, macro placement, tap cells and power grid, then the placed macros (make pnr-floorplan UNIT=u_obs)
pnr-floorplan: pnr-synth
	$(PNR_MAKE) floorplan
	$(PNR_MAKE) run RUN_SCRIPT=$(CURDIR)/syn/macro_report.tcl RUN_LOG_NAME_STEM=macro_report

pnr-report: pnr-unit-check
	$(PNR_MAKE) run RUN_SCRIPT=$(CURDIR)/syn/pnr_report.tcl RUN_LOG_NAME_STEM=pnr_report
	$(PYTHON) syn/pnr_report.py $(PNR_BUILD)

# routed netlist from unknown state in Icarus, with the kit's cell and SRAM models (make pnr-gate UNIT=u_lutgen)
# PNR_NETLIST=$(PNR_RESULTS)/1_2_yosys.v checks the unit's synthesized netlist before layout.
STDCELL_VERILOG = $(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_stdcell/verilog
PNR_GATE_TB = hmp_$(patsubst u_%,%,$(UNIT))_gate_tb
PNR_NETLIST ?= $(PNR_RESULTS)/6_final.v
PNR_MACROS = $(foreach macro,$(shell grep -ohE 'RM_IHPSG13_[A-Za-z0-9_]+' $(PNR_NETLIST) 2>/dev/null | sort -u),\
  $(SRAM_VERILOG)/$(macro).v) $(SRAM_VERILOG)/RM_IHPSG13_1P_core_behavioral_bm_bist.v \
  $(SRAM_VERILOG)/RM_IHPSG13_2P_core_behavioral_bm_bist_ideal.v

# A testbench declares the build parameters that its port widths follow (NUM_CARRIERS in the
# carrier and register file testbenches) and gets their PNR_CONFIG values. Any compile warning,
# a port width mismatch among them, fails the target, because Icarus pads or prunes such a port.
PNR_GATE_TB_PARAMS = $(shell sed -n 's/^ *parameter int unsigned \([A-Z_]*\) .*/\1/p' syn/$(PNR_GATE_TB).sv)
PNR_GATE_PARAMS = $(foreach param,$(PARAMS_$(PNR_CONFIG)),\
  $(if $(filter $(firstword $(subst =, ,$(param))),$(PNR_GATE_TB_PARAMS)),-P$(PNR_GATE_TB).$(param)))

pnr-gate: pnr-unit-check
	@test -f $(PNR_NETLIST) || { echo "no netlist $(PNR_NETLIST)"; exit 1; }
	@test -f syn/$(PNR_GATE_TB).sv || { echo "no testbench syn/$(PNR_GATE_TB).sv"; exit 1; }
	@mkdir -p $(PNR_BUILD)
	iverilog -g2012 -gno-specify -Isyn -s $(PNR_GATE_TB) $(strip $(PNR_GATE_PARAMS)) -o $(PNR_BUILD)/gate.vvp \
	  syn/$(PNR_GATE_TB).sv $(PNR_NETLIST) $(PNR_MACROS) \
	  $(STDCELL_VERILOG)/sg13g2_stdcell.v $(STDCELL_VERILOG)/sg13g2_udp.v \
	  > $(PNR_BUILD)/gate_compile.log 2>&1 || { cat $(PNR_BUILD)/gate_compile.log; exit 1; }
	@if grep -A1 'warning:' $(PNR_BUILD)/gate_compile.log; then \
	  echo "pnr-gate: syn/$(PNR_GATE_TB).sv does not match $(PNR_NETLIST) at PNR_CONFIG=$(PNR_CONFIG)"; exit 1; fi
	vvp -n $(PNR_BUILD)/gate.vvp | tee $(PNR_BUILD)/gate.log
	@grep -q '^pass' $(PNR_BUILD)/gate.log
