# layout settings for make pnr, on top of the synthesis configuration and its constraints
include $(HMP_ROOT)/syn/config.mk

# The flow's macro placer keeps this halo free of standard cells around every SRAM.
export MACRO_PLACE_HALO = 20 20
export PDN_TCL = $(HMP_ROOT)/syn/pdn.tcl

export CORE_UTILIZATION = 45
export PLACE_DENSITY = 0.62
export GPL_TIMING_DRIVEN = 1
export GPL_ROUTABILITY_DRIVEN = 1
export TNS_END_PERCENT = 100
export SKIP_REPORT_METRICS = 0
export USE_FILL = 1

export CORNERS = slow fast
export HOLD_SLACK_MARGIN = 0.2
