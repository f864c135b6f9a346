include $(UMT_ROOT)/syn/config.mk

# a run whose pins need a longer die edge than its cells gives a lower utilization in
# the unit list
export CORE_UTILIZATION = $(or $(UMT_UTILIZATION),40)
export PLACE_DENSITY = 0.55

# layout
export PRE_CTS_TCL = $(UMT_ROOT)/syn/pnr_repair.tcl
export PRE_GLOBAL_ROUTE_TCL = $(UMT_ROOT)/syn/pnr_repair.tcl
export POST_FINAL_REPORT_TCL = $(UMT_ROOT)/syn/pnr_reset_report.tcl
