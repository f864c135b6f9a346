+incdir+rtl
rtl/umt_pkg.sv
rtl/umt_tables_pkg.sv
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
rtl/umt_scl_pe_chan.sv
rtl/umt_scl_pe_mem.sv
rtl/umt_scl_pe_lanes.sv
rtl/umt_scl_pe_path.sv
rtl/umt_scl_pe_xbar.sv
rtl/umt_scl_pe.sv
rtl/umt_psum_group.sv
rtl/umt_psum_info.sv
rtl/umt_psum.sv
rtl/umt_nodes_sum.sv
rtl/umt_nodes_least.sv
rtl/umt_nodes_pattern.sv
rtl/umt_nodes.sv
rtl/umt_pm_sort_order.sv
rtl/umt_pm_sort_merge.sv
rtl/umt_pm_sort.sv
rtl/umt_scl_ctrl.sv
rtl/umt_scl_core_beta.sv
rtl/umt_scl_core.sv
rtl/umt_codecfg.sv
rtl/umt_crc_paths.sv
rtl/umt_crc.sv
rtl/umt_screen.sv
rtl/umt_ratercv_scram.sv
rtl/umt_ratercv_order.sv
rtl/umt_ratercv_ybuf.sv
rtl/umt_ratercv.sv
rtl/umt_engine_verdict.sv
rtl/umt_engine.sv
rtl/umt_regs_axil.sv
rtl/umt_regs_desc.sv
rtl/umt_regs_cand.sv
rtl/umt_regs_rnti.sv
rtl/umt_regs_tables.sv
rtl/umt_regs_status.sv
rtl/umt_regs.sv
rtl/umt_llr_in.sv
rtl/umt_sched_pkg.sv
rtl/umt_sched_enum.sv
rtl/umt_sched_merge.sv
rtl/umt_sched_dispatch.sv
rtl/umt_sched_close.sv
rtl/umt_sched.sv
rtl/umt_out.sv
rtl/umt_top.sv
