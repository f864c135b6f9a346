+incdir+rtl
+incdir+dv/model
rtl/umt_pkg.sv
rtl/umt_tables_pkg.sv
rtl/umt_crc_paths.sv
rtl/umt_crc.sv
dv/unit/crc/umt_crc_tb.sv
dv/tb/umt_exit.cpp
dv/unit/umt_unit_guard.sv
