+incdir+rtl
+incdir+dv/model
rtl/umt_pkg.sv
rtl/umt_tables_pkg.sv
rtl/umt_crc.sv
dv/unit/crc/umt_crc_tb.sv
