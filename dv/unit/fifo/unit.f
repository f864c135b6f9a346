+incdir+rtl
-f rtl/umt_large.f
dv/unit/fifo/umt_fifo_check.sv
dv/unit/fifo/umt_arb_check.sv
dv/unit/fifo/umt_ram_check.sv
dv/unit/fifo/umt_fifo_tb.sv
