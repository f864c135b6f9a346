include $(UMT_ROOT)/syn/config.mk

# a glue run whose pins need a longer die edge than its cells gives a lower utilization in
# the unit list, and a run of large macros a higher one
export CORE_UTILIZATION = $(or $(UMT_UTILIZATION),40)
export PLACE_DENSITY = $(or $(UMT_PLACE_DENSITY),0.55)

# macros placed by a script of the project in place of the flow's macro placer, for a run
# whose list entry names one
ifneq ($(strip $(UMT_MACRO_PLACEMENT)),)
export MACRO_PLACEMENT_TCL = $(UMT_ROOT)/syn/pnr_macro_$(UMT_MACRO_PLACEMENT).tcl
endif

# a run whose list entry derates M2 and M3 for global route
ifneq ($(strip $(UMT_LOW_LAYER_ADJUSTMENT)),)
export FASTROUTE_TCL = $(UMT_ROOT)/syn/pnr_fastroute.tcl
export UMT_LOW_LAYER_ADJUSTMENT
endif

# pins on two layers each way, one track apart, so that a glue run with thousands of
# pins gets a die small enough for a short clock tree; a run whose die has room to spare
# can spread them further in the unit list
export IO_PLACER_H = M4 M6
export IO_PLACER_V = M5 M7

# a unit that a parent places as a hard macro leaves the upper layers to its parent, which
# routes and straps over it there: a block of standard cells routes on M2 to M5, and a
# block with unit macros of its own on M2 to M6
ifeq ($(UMT_BLOCK),1)
export MAX_ROUTING_LAYER = $(if $(strip $(UMT_ABSTRACTS)),M6,M5)
export IO_PLACER_H = M4 $(if $(strip $(UMT_ABSTRACTS)),M6)
export IO_PLACER_V = M5
endif
ifneq ($(strip $(UMT_BLOCK)$(UMT_ABSTRACTS)),)
export PDN_TCL = $(UMT_ROOT)/syn/pnr_pdn.tcl
endif

export PLACE_PINS_ARGS = -min_distance $(or $(UMT_PIN_TRACKS),1) -min_distance_in_tracks

# layout. Hold is repaired to 20 ps beyond zero, because detailed route changes the
# parasitics after the last repair and left umt_llr_in at -10.6 ps into a RAM macro.
export HOLD_SLACK_MARGIN = 20
export PRE_CTS_TCL = $(UMT_ROOT)/syn/pnr_repair.tcl
export PRE_GLOBAL_ROUTE_TCL = $(UMT_ROOT)/syn/pnr_repair.tcl
export POST_FINAL_REPORT_TCL = $(UMT_ROOT)/syn/pnr_reset_report.tcl
