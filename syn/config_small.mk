include $(UMT_ROOT)/syn/config.mk

# a run whose pins need a longer die edge than its cells gives a lower utilization in
# the unit list
export CORE_UTILIZATION = $(or $(UMT_UTILIZATION),40)
export PLACE_DENSITY = 0.55

# pins on two layers each way, one track apart, so that a glue run with thousands of
# pins gets a die small enough for a short clock tree
export IO_PLACER_H = M4 M6
export IO_PLACER_V = M5 M7
export PLACE_PINS_ARGS = -min_distance 1 -min_distance_in_tracks

# layout
export PRE_CTS_TCL = $(UMT_ROOT)/syn/pnr_repair.tcl
export PRE_GLOBAL_ROUTE_TCL = $(UMT_ROOT)/syn/pnr_repair.tcl
