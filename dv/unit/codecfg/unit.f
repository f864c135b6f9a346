+incdir+rtl
rtl/umt_pkg.sv
rtl/umt_tables_pkg.sv
rtl/umt_codecfg.sv
dv/unit/codecfg/umt_codecfg_tb.sv
