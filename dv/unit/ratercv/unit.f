+incdir+rtl
+incdir+dv/model
rtl/umt_pkg.sv
rtl/umt_tables_pkg.sv
rtl/umt_ratercv_scram.sv
rtl/umt_ratercv_order.sv
rtl/umt_ratercv_ybuf.sv
rtl/umt_ratercv.sv
dv/unit/ratercv/umt_ratercv_tb.sv
dv/tb/umt_exit.cpp
dv/unit/umt_unit_guard.sv
