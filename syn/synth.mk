FLOW_HOME ?= /opt/orfs/flow
# SYN_CONFIG=max synthesizes and times the max build's sizes (make timing SYN_CONFIG=max),
# and ABC_AREA=1 maps with the flow's ABC area script, each in a work folder of its own
SYN_CONFIG ?= default
ABC_AREA ?= 0
SYN_BUILD := $(CURDIR)/$(BUILD)/syn$(if $(filter-out default,$(SYN_CONFIG)),-$(SYN_CONFIG))$(if $(filter 1,$(ABC_AREA)),-abc-area)
SYN_CORES := $(shell jobs=$(JOBS); echo $$(( jobs < 4 ? jobs : 4 )))

# rtl/hmp.f with its nested lists expanded, one path per word
HMP_RTL_FILES := $(shell awk '/^-F/ {while ((getline entry < ("rtl/" $$2)) > 0) if (entry != "") print "$(CURDIR)/rtl/" entry; next} NF {print "$(CURDIR)/rtl/" $$0}' $(RTL_LIST))

SYN_MAKE = $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(CURDIR)/syn/config.mk \
  HMP_ROOT=$(CURDIR) HMP_RTL_FILES="$(HMP_RTL_FILES)" WORK_HOME=$(SYN_BUILD) NUM_CORES=$(SYN_CORES) \
  VERILOG_TOP_PARAMS="$(subst =, ,$(PARAMS_$(SYN_CONFIG)))"

SYN_RESULTS = $(SYN_BUILD)/results/ihp-sg13g2/hampstead/base
HMP_RTL ?= rtl

.PHONY: synth timing unit-area unit-timing

# the flow rebuilds on source changes only, so a new config or constraint starts afresh
$(SYN_BUILD)/config.stamp: syn/config.mk syn/constraint.sdc
	@test -n "$(filter $(SYN_CONFIG),$(CONFIGS))" || { echo "SYN_CONFIG must be one of $(CONFIGS)"; exit 1; }
	@mkdir -p $(SYN_BUILD)
	$(SYN_MAKE) clean_synth
	touch $@

synth: $(SYN_BUILD)/config.stamp
	$(SYN_MAKE) synth
	$(SYN_MAKE) run RUN_SCRIPT=$(CURDIR)/syn/timing.tcl RUN_LOG_NAME_STEM=synth_timing HMP_TIMING_STAGE=synth
	$(PYTHON) syn/area.py $(SYN_BUILD)

# The power grid is left out: it changes neither placement nor the parasitic estimate,
# and the macro grid is built by the layout flow, not here.
timing: $(SYN_BUILD)/config.stamp
	$(SYN_MAKE) synth
	$(SYN_MAKE) do-2_1_floorplan do-2_2_floorplan_macro do-2_3_floorplan_tapcell
	cp $(SYN_RESULTS)/2_3_floorplan_tapcell.odb $(SYN_RESULTS)/2_floorplan.odb
	cp $(SYN_RESULTS)/2_1_floorplan.sdc $(SYN_RESULTS)/2_floorplan.sdc
	$(SYN_MAKE) do-3_1_place_gp_skip_io do-3_2_place_iop do-3_3_place_gp do-3_4_place_resized
	$(SYN_MAKE) run RUN_SCRIPT=$(CURDIR)/syn/timing.tcl RUN_LOG_NAME_STEM=placed_timing HMP_TIMING_STAGE=placed
	$(PYTHON) syn/area.py --placed $(SYN_BUILD)

# quick area of one unit, UNIT is its instance in hmp_top (make unit-area UNIT=u_carrier)
unit-area:
	@mkdir -p $(BUILD)/unit_area
	HMP_UNIT=$(UNIT) HMP_RTL=$(HMP_RTL) HMP_UNIT_REPORT=$(CURDIR)/$(BUILD)/unit_area/$(UNIT).txt \
	  PLATFORM_DIR=$(FLOW_HOME)/platforms/ihp-sg13g2 \
	  $(YOSYS) -q -l $(BUILD)/unit_area/$(UNIT).log -c syn/unit.tcl
	@grep -i 'chip area' $(BUILD)/unit_area/$(UNIT).txt

# slow-corner timing of one unit before placement, after high-fanout repair (make unit-timing UNIT=u_gram)
unit-timing:
	@mkdir -p $(BUILD)/unit_area
	HMP_UNIT=$(UNIT) HMP_RTL=$(HMP_RTL) HMP_UNIT_REPORT=$(CURDIR)/$(BUILD)/unit_area/$(UNIT).txt \
	  HMP_UNIT_NETLIST=$(CURDIR)/$(BUILD)/unit_area/$(UNIT).v \
	  PLATFORM_DIR=$(FLOW_HOME)/platforms/ihp-sg13g2 \
	  $(YOSYS) -q -l $(BUILD)/unit_area/$(UNIT).log -c syn/unit.tcl
	HMP_UNIT_NETLIST=$(CURDIR)/$(BUILD)/unit_area/$(UNIT).v HMP_ROOT=$(CURDIR) \
	  PLATFORM_DIR=$(FLOW_HOME)/platforms/ihp-sg13g2 \
	  openroad -exit -no_init -log $(BUILD)/unit_area/$(UNIT)_timing.log syn/unit_timing.tcl > /dev/null
	@grep -E '^(worst slack|tns)' $(BUILD)/unit_area/$(UNIT)_timing.log

# The synthesized netlist replays one harness run, whole, from unknown state. The run's traffic lasts one
# frame, because Icarus manages one to three cycles a second once the samples flow, and the trace holds every
# port in every cycle. NETLIST_CYCLES cuts the replay short.
NETLIST ?= $(SYN_RESULTS)/1_2_yosys.v
NETLIST_BUILD := $(CURDIR)/$(BUILD)/netlist
NETLIST_RUN := --scenario netlist_trace --seed 11 --frame 800
NETLIST_CYCLES ?=
SRAM_VERILOG = $(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_sram/verilog
NETLIST_MACROS = $(foreach macro,$(shell grep -ohE 'RM_IHPSG13_[A-Za-z0-9_]+' $(NETLIST) 2>/dev/null | sort -u),\
  $(SRAM_VERILOG)/$(macro).v) $(SRAM_VERILOG)/RM_IHPSG13_1P_core_behavioral_bm_bist.v \
  $(SRAM_VERILOG)/RM_IHPSG13_2P_core_behavioral_bm_bist_ideal.v

.PHONY: netlist-test
netlist-test: $(SIM_BUILD)/default/hmp_sim
	@test -f $(NETLIST) || { echo "no netlist $(NETLIST): run make synth first"; exit 1; }
	@mkdir -p $(NETLIST_BUILD)
	$(SIM_BUILD)/default/hmp_sim $(NETLIST_RUN) --port-trace $(NETLIST_BUILD)/trace.txt > $(NETLIST_BUILD)/reference.log
	@tail -n 1 $(NETLIST_BUILD)/reference.log | grep -qx PASS || { cat $(NETLIST_BUILD)/reference.log; exit 1; }
	iverilog -g2012 -gno-specify -s hmp_top_gate_tb -o $(NETLIST_BUILD)/netlist.vvp syn/hmp_top_gate_tb.sv \
	  $(NETLIST) $(NETLIST_MACROS) $(STDCELL_VERILOG)/sg13g2_stdcell.v $(STDCELL_VERILOG)/sg13g2_udp.v \
	  > $(NETLIST_BUILD)/compile.log 2>&1 || { cat $(NETLIST_BUILD)/compile.log; exit 1; }
	vvp -n $(NETLIST_BUILD)/netlist.vvp +trace=$(NETLIST_BUILD)/trace.txt \
	  +cycles=$(or $(NETLIST_CYCLES),$$(wc -l < $(NETLIST_BUILD)/trace.txt)) +progress=500 \
	  | tee $(NETLIST_BUILD)/netlist.log
	@grep -q '^pass' $(NETLIST_BUILD)/netlist.log
