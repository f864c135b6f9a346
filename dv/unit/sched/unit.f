+incdir+rtl
+incdir+dv/unit/sched
rtl/umt_pkg.sv
rtl/lib/umt_ram_pkg.sv
rtl/lib/umt_fifo.sv
rtl/lib/umt_arb_rr.sv
rtl/lib/umt_ram_1p.sv
rtl/lib/umt_ram_1r1w.sv
rtl/lib/umt_ram_macro_1p.sv
rtl/lib/umt_ram_macro_2p.sv
rtl/lib/macros/umt_fakeram_model.sv
rtl/lib/macros/umt_fakeregfile_model.sv
rtl/lib/macros/fakeram7_64x21.sv
rtl/lib/macros/fakeram7_64x25.sv
rtl/lib/macros/fakeram7_64x28.sv
rtl/lib/macros/fakeram7_64x256.sv
rtl/lib/macros/fakeram7_128x64.sv
rtl/lib/macros/fakeram7_256x32.sv
rtl/lib/macros/fakeram7_256x34.sv
rtl/lib/macros/fakeram7_256x256.sv
rtl/lib/macros/fakeram7_2048x39.sv
rtl/lib/macros/fakeram_512x8.sv
rtl/lib/macros/fakeram_256x64.sv
rtl/lib/macros/fakeram_256x128.sv
rtl/lib/macros/fakeregfile_32x46.sv
rtl/lib/macros/fakeregfile_64x64.sv
rtl/lib/macros/fakeregfile_128x64.sv
rtl/umt_sched_pkg.sv
rtl/umt_sched_enum.sv
rtl/umt_sched_merge.sv
rtl/umt_sched_dispatch.sv
rtl/umt_sched_close.sv
rtl/umt_sched.sv
dv/unit/sched/umt_sched_if.sv
dv/unit/sched/umt_sched_tb.sv
dv/tb/umt_exit.cpp
dv/unit/umt_unit_guard.sv
