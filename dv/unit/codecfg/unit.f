+incdir+rtl
rtl/umt_pkg.sv
rtl/umt_tables_pkg.sv
rtl/umt_codecfg.sv
dv/unit/codecfg/umt_codecfg_tb.sv
dv/tb/umt_exit.cpp
dv/unit/umt_unit_guard.sv
