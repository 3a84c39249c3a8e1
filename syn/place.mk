# floorplan and placement for make timing
# Floorplanning removes the synthesis buffers, and resize after global placement builds
# the buffer trees of high-fanout nets. Timing-driven and routability-driven placement
# are off because they only refine wire length, and on this design they would multiply
# the run time of an estimate that is read at the slow corner after resize.
export CORE_UTILIZATION = 40
export CORE_ASPECT_RATIO = 1
export PLACE_DENSITY = 0.60
export REMOVE_ABC_BUFFERS = 1
export GPL_TIMING_DRIVEN = 0
export GPL_ROUTABILITY_DRIVEN = 0
export POST_FLOORPLAN_TCL = $(HMP_ROOT)/syn/place_pins.tcl

# the summary comes from syn/timing.tcl, and the flow's own metrics take longer than a step
export SKIP_REPORT_METRICS = 1
