export DESIGN_NAME ?= hmp_top
export DESIGN_NICKNAME ?= hampstead
export PLATFORM = ihp-sg13g2

export VERILOG_FILES = $(HMP_RTL_FILES)
export VERILOG_DEFINES = -D HMP_IHP_MACROS -D HMP_IHP_CELLS
export SDC_FILE = $(HMP_ROOT)/syn/constraint.sdc

export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc -booth

# unit-level hierarchy
# The front end names every instance's module after its path, so the units are kept by
# those names and everything below them is flattened into its unit. A unit added to
# hmp_top must be added here, or its cells land in the top level and area.py fails.
# The sine and inverse-square-root seed tables come out of elaboration as ROMs of up
# to 15,360 bits, which the flow would refuse at its default limit of 4,096. They map
# to logic. area.py fails if any memory over 4,096 bits has a write port.
export SYNTH_MEMORY_MAX_BITS = 16384

export SYNTH_HIERARCHICAL = 1
export SYNTH_MINIMUM_KEEP_SIZE = 1000000000
HMP_UNITS ?= \
  hmp_regs$$hmp_top.u_regs \
  hmp_carrier$$hmp_top.u_carrier \
  hmp_interp$$hmp_top.u_interp \
  hmp_cfr_stage$$hmp_top.u_cfr1 \
  hmp_cfr_peak$$hmp_top.u_cfr1.u_peak \
  hmp_cfr_cpg$$hmp_top.u_cfr1.u_cpg \
  hmp_cfr_stage$$hmp_top.u_cfr2 \
  hmp_cfr_peak$$hmp_top.u_cfr2.u_peak \
  hmp_cfr_cpg$$hmp_top.u_cfr2.u_cpg \
  hmp_dpd_act$$hmp_top.u_dpd_act \
  hmp_guard$$hmp_top.u_guard \
  hmp_obs$$hmp_top.u_obs \
  hmp_align$$hmp_top.u_align \
  hmp_gram$$hmp_top.u_gram \
  hmp_solve$$hmp_top.u_solve \
  hmp_lutgen$$hmp_top.u_lutgen
export SYNTH_KEEP_MODULES = $(HMP_UNITS)

export CORNERS = slow fast
export HOLD_SLACK_MARGIN = 0.2

# sram macros behind hmp_ram_1p and hmp_ram_2p
SRAM_DIR = $(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_sram
HMP_MACROS = \
  RM_IHPSG13_1P_256x64_c2_bm_bist \
  RM_IHPSG13_1P_512x64_c2_bm_bist \
  RM_IHPSG13_1P_1024x64_c2_bm_bist \
  RM_IHPSG13_1P_2048x64_c2_bm_bist \
  RM_IHPSG13_1P_1024x32_c2_bm_bist \
  RM_IHPSG13_2P_256x32_c2_bm_bist \
  RM_IHPSG13_2P_512x32_c2_bm_bist
export ADDITIONAL_LEFS = $(foreach macro,$(HMP_MACROS),$(SRAM_DIR)/lef/$(macro).lef)
export ADDITIONAL_SLOW_LIBS = $(foreach macro,$(HMP_MACROS),$(SRAM_DIR)/lib/$(macro)_slow_1p08V_125C.lib)
export ADDITIONAL_FAST_LIBS = $(foreach macro,$(HMP_MACROS),$(SRAM_DIR)/lib/$(macro)_fast_1p32V_m55C.lib)
export ADDITIONAL_TYP_LIBS = $(foreach macro,$(HMP_MACROS),$(SRAM_DIR)/lib/$(macro)_typ_1p20V_25C.lib)
export ADDITIONAL_GDS = $(foreach macro,$(HMP_MACROS),$(SRAM_DIR)/gds/$(macro).gds)


# Floorplan and placement settings are kept apart, so changing them does not restart synthesis.
include $(HMP_ROOT)/syn/place.mk
