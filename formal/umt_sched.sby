[tasks]
safety
progress
merge
merge_stage
merge_stage_cover
cover

[options]
safety: mode bmc
safety: depth 32
progress: mode bmc
progress: depth 100
merge: mode bmc
merge: depth 36
merge_stage: mode bmc
merge_stage: depth 14
merge_stage_cover: mode cover
merge_stage_cover: depth 14
cover: mode cover
cover: depth 36
timeout 1200

[engines]
smtbmc yices

[script]
safety: read_slang -D FORMAL -D UMT_BUILD_SMALL -D UMT_NO_ASSERT -G TICK_MIN=4 -G DESC_LIMIT=2 -G CAND_LIMIT=2 -G TRACK_DEPTH=8 -F files.f --top umt_sched_fv
cover: read_slang -D FORMAL -D UMT_BUILD_SMALL -D UMT_NO_ASSERT -G TICK_MIN=4 -G DESC_LIMIT=2 -G CAND_LIMIT=2 -G TRACK_DEPTH=8 -F files.f --top umt_sched_fv
progress: read_slang -D FORMAL -D UMT_BUILD_SMALL -D UMT_NO_ASSERT -G TICK_MIN=4 -G DESC_LIMIT=2 -G CAND_LIMIT=2 -G TRACK_DEPTH=8 -G ENGINE_BOUND=4 -G READY_BOUND=2 -G END_BOUND=64 -F files.f --top umt_sched_fv
merge: read_slang -D FORMAL -D UMT_BUILD_SMALL -D UMT_NO_ASSERT -D UMT_FV_MERGE -G TICK_MIN=4 -G DESC_LIMIT=2 -G CAND_LIMIT=2 -G TRACK_DEPTH=8 -F files.f --top umt_sched_fv
merge_stage: read_slang -D FORMAL -D UMT_BUILD_SMALL -D UMT_NO_ASSERT -F files.f --top umt_sched_merge_fv
merge_stage_cover: read_slang -D FORMAL -D UMT_BUILD_SMALL -D UMT_NO_ASSERT -F files.f --top umt_sched_merge_fv
safety: prep -top umt_sched_fv
progress: prep -top umt_sched_fv
merge: prep -top umt_sched_fv
cover: prep -top umt_sched_fv
merge_stage: prep -top umt_sched_merge_fv
merge_stage_cover: prep -top umt_sched_merge_fv
safety: cutpoint umt_sched_fv/*u_model.storage
progress: cutpoint umt_sched_fv/*u_model.storage
cover: cutpoint umt_sched_fv/*u_model.storage
merge: chformal -assert -remove umt_sched_fv/*_a umt_sched_fv/merged_*_a %d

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
umt_sched_fv.sv
umt_sched_merge_fv.sv
