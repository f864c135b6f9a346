+incdir+rtl
-f rtl/umt_large.f
dv/unit/fifo/umt_fifo_check.sv
dv/unit/fifo/umt_arb_check.sv
dv/unit/fifo/umt_ram_check.sv
dv/unit/fifo/umt_fifo_tb.sv
dv/tb/umt_exit.cpp
dv/unit/umt_unit_guard.sv
