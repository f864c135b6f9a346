[tasks]
safety
progress
merge
merge_stage
merge_stage_cover

[options]
safety: mode bmc
safety: depth 30
progress: mode bmc
progress: depth 56
merge: mode bmc
merge: depth 30
merge_stage: mode bmc
merge_stage: depth 8
merge_stage_cover: mode cover
merge_stage_cover: depth 8
timeout 2700

[engines]
safety: abc bmc3
progress: abc bmc3
merge: abc bmc3
merge_stage: abc bmc3
merge_stage_cover: smtbmc bitwuzla

[script]
safety: read_slang -D FORMAL -D UMT_BUILD_SMALL -D UMT_NO_ASSERT -G TICK_MIN=32 -G DESC_LIMIT=2 -G CAND_LIMIT=1 -G TRACK_DEPTH=8 -F files.f --top umt_sched_fv
progress: read_slang -D FORMAL -D UMT_BUILD_SMALL -D UMT_NO_ASSERT -G TICK_MIN=4 -G DESC_LIMIT=2 -G CAND_LIMIT=1 -G TRACK_DEPTH=8 -G ENGINE_BOUND=2 -G READY_BOUND=1 -G END_BOUND=24 -F files.f --top umt_sched_fv
merge: read_slang -D FORMAL -D UMT_BUILD_SMALL -D UMT_NO_ASSERT -D UMT_FV_MERGE -G TICK_MIN=32 -G DESC_LIMIT=2 -G CAND_LIMIT=1 -G TRACK_DEPTH=8 -F files_window.f --top umt_sched_fv
merge_stage: read_slang -D FORMAL -D UMT_BUILD_SMALL -D UMT_NO_ASSERT -G CCE_LIMIT=16 -G RNTI_LIMIT=4 -F files_window.f --top umt_sched_merge_fv
merge_stage_cover: read_slang -D FORMAL -D UMT_BUILD_SMALL -D UMT_NO_ASSERT -G CCE_LIMIT=16 -G RNTI_LIMIT=4 -F files_window.f --top umt_sched_merge_fv
safety: prep -top umt_sched_fv
progress: prep -top umt_sched_fv
merge: prep -top umt_sched_fv
merge_stage: prep -top umt_sched_merge_fv
merge_stage_cover: prep -top umt_sched_merge_fv
safety: cutpoint umt_sched_fv/*u_model.storage
safety: cutpoint umt_sched_fv/u_dut.u_merge.index_valid_q umt_sched_fv/u_dut.u_merge.class_valid_q umt_sched_fv/u_dut.u_merge.class_size_q umt_sched_fv/u_dut.u_merge.class_cinit_q
progress: cutpoint umt_sched_fv/*u_model.storage
progress: cutpoint umt_sched_fv/u_dut.u_merge.index_valid_q umt_sched_fv/u_dut.u_merge.class_valid_q umt_sched_fv/u_dut.u_merge.class_size_q umt_sched_fv/u_dut.u_merge.class_cinit_q
merge: chformal -assert -remove umt_sched_fv/*_a umt_sched_fv/merged_*_a %d
progress: chformal -assert -remove umt_sched_fv/*_a umt_sched_fv/g_progress.end_in_time_a %d

[file files.f]
umt_pkg.sv
umt_ram_pkg.sv
umt_fifo.sv
umt_ram_1r1w.sv
umt_ram_macro_2p.sv
umt_fakeregfile_model.sv
fakeregfile_32x46.sv
fakeregfile_64x64.sv
fakeregfile_128x64.sv
umt_sched_pkg.sv
umt_sched_enum.sv
umt_sched_merge.sv
umt_sched_dispatch.sv
umt_sched_close.sv
umt_sched.sv
umt_fv_merge_ref.sv
umt_sched_fv.sv
umt_sched_merge_fv.sv

[file files_window.f]
umt_pkg.sv
umt_ram_pkg.sv
umt_fifo.sv
umt_ram_1r1w.sv
umt_ram_macro_2p.sv
umt_fakeregfile_fv.sv
fakeregfile_32x46.sv
fakeregfile_64x64.sv
fakeregfile_128x64.sv
umt_sched_pkg.sv
umt_sched_enum.sv
umt_sched_merge.sv
umt_sched_dispatch.sv
umt_sched_close.sv
umt_sched.sv
umt_fv_merge_ref.sv
umt_sched_fv.sv
umt_sched_merge_fv.sv

[files]
../rtl/umt_pkg.sv
../rtl/umt_assert.svh
../rtl/lib/umt_ram_pkg.sv
../rtl/lib/umt_fifo.sv
../rtl/lib/umt_ram_1r1w.sv
../rtl/lib/umt_ram_macro_2p.sv
../rtl/lib/macros/umt_fakeregfile_model.sv
../rtl/lib/macros/fakeregfile_32x46.sv
../rtl/lib/macros/fakeregfile_64x64.sv
../rtl/lib/macros/fakeregfile_128x64.sv
../rtl/umt_sched_pkg.sv
../rtl/umt_sched_enum.sv
../rtl/umt_sched_merge.sv
../rtl/umt_sched_dispatch.sv
../rtl/umt_sched_close.sv
../rtl/umt_sched.sv
umt_fakeregfile_fv.sv
umt_fv_merge_ref.sv
umt_fv_reset.svh
umt_sched_fv.sv
umt_sched_merge_fv.sv
