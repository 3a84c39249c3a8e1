# layout of one unit for make pnr, on top of the synthesis configuration and its constraints
# The flow elaborates hmp_top and syn/pnr_unit.tcl keeps the unit as hmp_unit.
export DESIGN_NAME = hmp_unit
include $(HMP_ROOT)/syn/config.mk

# a unit is flattened, so none of the synthesis keep list applies
export SYNTH_HIERARCHICAL = 0
export SYNTH_KEEP_MODULES =
export SYNTH_CANONICALIZE_TCL = $(HMP_ROOT)/syn/pnr_unit.tcl

# The die is sized from the utilization. The ring sits between core and die edge, and
# needs about 20 um there.
export CORE_UTILIZATION = 45
export CORE_MARGIN = 20
export PLACE_DENSITY = 0.62
# The halo is the platform's 40 um. It sets the gaps beside and below the macros that
# syn/macro_place.tcl places, and the channels in front of their pin edges are sized there.
export MACRO_PLACE_HALO = 40 40

# The units with SRAM macros place them by script, pin edges toward the standard cells.
MACRO_UNITS = u_cfr1 u_cfr2 u_obs u_gram
# Their ports keep off the bottom edge, because a signal from a pin under a macro row can
# neither cross the macro, which blocks Metal2 to Metal4, nor pass the halo below it. The
# pins are placed after a placement of the cells without them, so each lies beside its cells.
ifneq ($(filter $(HMP_UNIT),$(MACRO_UNITS)),)
export MACRO_PLACEMENT_TCL = $(HMP_ROOT)/syn/macro_place.tcl
export POST_FLOORPLAN_TCL =
export PLACE_PINS_ARGS = -exclude bottom:*
endif

# The two 2048x64 capture macros need a row 1,688 um wide, and a square core at this
# utilization is 1,580 um wide, so the core of u_obs is made wider at the same area.
ifeq ($(HMP_UNIT),u_obs)
export CORE_ASPECT_RATIO = 0.6
endif

# The register file has 2,420 ports, and at 45 % its die edge holds only 2,088 pin positions,
# so its core is sized for the pins rather than for its cells.
# Its pins are left out of the floorplan, so the flow places the cells without pins first
# and then puts each port beside its own cells. Pins placed before the cells lay round the
# edge in no relation to the logic, and their nets crowded Metal2 and Metal3 around the
# read multiplexer in the middle of the die. A density of 0.40 spreads the cells over the
# large core.
ifeq ($(HMP_UNIT),u_regs)
export CORE_UTILIZATION = 25
export POST_FLOORPLAN_TCL =
export PLACE_DENSITY = 0.40
endif
export PDN_TCL = $(HMP_ROOT)/syn/pdn.tcl
export FASTROUTE_TCL = $(HMP_ROOT)/syn/fastroute.tcl

export GPL_TIMING_DRIVEN = 1
export GPL_ROUTABILITY_DRIVEN = 1
export TNS_END_PERCENT = 100

# Decap cells break rule M1.b of the kit's DRC deck, so the rows are filled with fill cells only.
export FILL_CELLS = sg13g2_fill_1 sg13g2_fill_2
export USE_FILL = 1

export CORNERS = slow fast
export HOLD_SLACK_MARGIN = 0.2
