[tasks]
safety_prove
safety
merge
progress
merge_stage
merge_stage_cover
cover
slot_cover
merge_cover
hold_prove
hold_cover
stall_cover

[options]
safety_prove: mode prove
safety_prove: timeout 1200
safety: mode bmc
safety: depth 28
merge: mode bmc
merge: depth 19
progress: mode bmc
progress: depth 44
merge_stage: mode bmc
merge_stage: depth 9
merge_stage_cover: mode cover
merge_stage_cover: depth 9
cover: mode cover
cover: depth 28
slot_cover: mode cover
slot_cover: depth 28
slot_cover: timeout 1200
merge_cover: mode cover
merge_cover: depth 20
merge_cover: timeout 1200
cover: timeout 1200
safety: timeout 2700
merge: timeout 2700
progress: timeout 2700
merge_stage: timeout 2700
merge_stage_cover: timeout 2700
hold_prove: mode prove
hold_prove: depth 12
hold_prove: timeout 600
hold_cover: mode cover
hold_cover: depth 28
hold_cover: expect fail
hold_cover: timeout 900
stall_cover: mode cover
stall_cover: depth 30
stall_cover: timeout 600

[engines]
safety_prove: abc pdr
safety: abc bmc3
merge: abc bmc3
progress: abc bmc3
merge_stage: abc bmc3
merge_stage_cover: smtbmc bitwuzla
cover: smtbmc yices
slot_cover: smtbmc yices
merge_cover: smtbmc yices
hold_prove: smtbmc yices
hold_cover: smtbmc yices
stall_cover: smtbmc yices

[script]
safety_prove: read_slang -D FORMAL -D UMT_BUILD_SMALL -D UMT_NO_ASSERT -G DESC_COUNT=1 -G CAND_COUNT=2 -G DECODE_COUNT=2 -G CCE_COUNT=16 -G CLASS_COUNT=2 -G TRACK_DEPTH=4 -G RNTI_LIMIT=2 -G CINIT_BITS=1 -G V_LIMIT=2 -G PASS_DATA=0 -G SLOT_BITS=3 -G TICK_MIN=4 -F files.f --top umt_sched_fv
safety: read_slang -D FORMAL -D UMT_BUILD_SMALL -D UMT_NO_ASSERT -G DESC_COUNT=1 -G CAND_COUNT=2 -G DECODE_COUNT=2 -G CCE_COUNT=16 -G CLASS_COUNT=2 -G TRACK_DEPTH=4 -G RNTI_LIMIT=2 -G CINIT_BITS=1 -G V_LIMIT=2 -G PASS_DATA=0 -G SLOT_BITS=3 -G TICK_MIN=12 -F files.f --top umt_sched_fv
merge: read_slang -D FORMAL -D UMT_BUILD_SMALL -D UMT_NO_ASSERT -D UMT_FV_MERGE -G DESC_COUNT=2 -G CAND_COUNT=2 -G DECODE_COUNT=2 -G CCE_COUNT=16 -G CLASS_COUNT=2 -G TRACK_DEPTH=4 -G RNTI_LIMIT=2 -G CINIT_BITS=1 -G V_LIMIT=2 -G PASS_DATA=0 -G SLOT_BITS=3 -G TICK_MIN=14 -G FREE_RUN=1 -F files.f --top umt_sched_fv
merge_cover: read_slang -D FORMAL -D UMT_BUILD_SMALL -D UMT_NO_ASSERT -G DESC_COUNT=2 -G CAND_COUNT=2 -G DECODE_COUNT=2 -G CCE_COUNT=16 -G CLASS_COUNT=2 -G TRACK_DEPTH=4 -G RNTI_LIMIT=2 -G CINIT_BITS=1 -G V_LIMIT=2 -G PASS_DATA=0 -G SLOT_BITS=3 -G TICK_MIN=14 -G FREE_RUN=1 -F files.f --top umt_sched_fv
progress: read_slang -D FORMAL -D UMT_BUILD_SMALL -D UMT_NO_ASSERT -G DESC_COUNT=2 -G CAND_COUNT=2 -G DECODE_COUNT=2 -G CCE_COUNT=16 -G CLASS_COUNT=2 -G TRACK_DEPTH=4 -G RNTI_LIMIT=2 -G CINIT_BITS=1 -G V_LIMIT=2 -G PASS_DATA=0 -G SLOT_BITS=3 -G TICK_MIN=4 -G ENGINE_BOUND=2 -G READY_BOUND=1 -G END_BOUND=24 -F files.f --top umt_sched_fv
cover: read_slang -D FORMAL -D UMT_BUILD_SMALL -D UMT_NO_ASSERT -G DESC_COUNT=1 -G CAND_COUNT=2 -G DECODE_COUNT=2 -G CCE_COUNT=16 -G CLASS_COUNT=2 -G TRACK_DEPTH=4 -G RNTI_LIMIT=2 -G CINIT_BITS=1 -G V_LIMIT=2 -G PASS_DATA=0 -G SLOT_BITS=3 -G TICK_MIN=4 -G FREE_RUN=1 -F files.f --top umt_sched_fv
slot_cover: read_slang -D FORMAL -D UMT_BUILD_SMALL -D UMT_NO_ASSERT -G DESC_COUNT=1 -G CAND_COUNT=2 -G DECODE_COUNT=2 -G CCE_COUNT=16 -G CLASS_COUNT=2 -G TRACK_DEPTH=4 -G RNTI_LIMIT=2 -G CINIT_BITS=1 -G V_LIMIT=2 -G PASS_DATA=0 -G SLOT_BITS=3 -G TICK_MIN=13 -G TICK_MAX=13 -G FREE_RUN=1 -F files.f --top umt_sched_fv
hold_prove: read_slang -D FORMAL -D UMT_BUILD_SMALL -D UMT_NO_ASSERT -G DESC_COUNT=4 -G CAND_COUNT=4 -G DECODE_COUNT=2 -G CCE_COUNT=16 -G CLASS_COUNT=2 -G TRACK_DEPTH=4 -G RNTI_LIMIT=2 -G CINIT_BITS=1 -G V_LIMIT=2 -G PASS_DATA=0 -G SLOT_BITS=3 -G TICK_MIN=1 -F files.f --top umt_sched_fv
hold_cover: read_slang -D FORMAL -D UMT_BUILD_SMALL -D UMT_NO_ASSERT -G DESC_COUNT=4 -G CAND_COUNT=2 -G DECODE_COUNT=2 -G CCE_COUNT=16 -G CLASS_COUNT=2 -G TRACK_DEPTH=4 -G RNTI_LIMIT=2 -G CINIT_BITS=1 -G V_LIMIT=2 -G PASS_DATA=0 -G SLOT_BITS=3 -G TICK_MIN=1 -F files.f --top umt_sched_fv
stall_cover: read_slang -D FORMAL -D UMT_BUILD_SMALL -D UMT_NO_ASSERT -G DESC_COUNT=4 -G CAND_COUNT=2 -G DECODE_COUNT=2 -G CCE_COUNT=16 -G CLASS_COUNT=2 -G TRACK_DEPTH=4 -G RNTI_LIMIT=2 -G CINIT_BITS=1 -G V_LIMIT=2 -G PASS_DATA=0 -G SLOT_BITS=3 -G TICK_MIN=1 -F files.f --top umt_sched_fv
merge_stage: read_slang -D FORMAL -D UMT_BUILD_SMALL -D UMT_NO_ASSERT -G DECODE_COUNT=8 -G CCE_COUNT=32 -G CLASS_COUNT=8 -G RNTI_LIMIT=4 -F files.f --top umt_sched_merge_fv
merge_stage_cover: read_slang -D FORMAL -D UMT_BUILD_SMALL -D UMT_NO_ASSERT -G DECODE_COUNT=8 -G CCE_COUNT=32 -G CLASS_COUNT=8 -G RNTI_LIMIT=4 -F files.f --top umt_sched_merge_fv
safety_prove: prep -top umt_sched_fv
safety: prep -top umt_sched_fv
merge: prep -top umt_sched_fv
progress: prep -top umt_sched_fv
merge_stage: prep -top umt_sched_merge_fv
merge_stage_cover: prep -top umt_sched_merge_fv
cover: prep -top umt_sched_fv
slot_cover: prep -top umt_sched_fv
merge_cover: prep -top umt_sched_fv
hold_prove: prep -top umt_sched_fv
hold_cover: prep -top umt_sched_fv
stall_cover: prep -top umt_sched_fv
safety_prove: chformal -assert -remove umt_sched_fv/*_a umt_sched_fv/one_offer_a umt_sched_fv/no_dispatch_at_tick_a %u umt_sched_fv/dispatch_in_range_a %u umt_sched_fv/record_type_a %u umt_sched_fv/record_order_a %u %d
merge: chformal -assert -remove umt_sched_fv/*_a umt_sched_fv/merged_*_a %d
cover: chformal -cover -remove umt_sched_fv/merged_job_r umt_sched_fv/merged_pbch_job_r %u umt_sched_fv/next_after_verdict_r %u umt_sched_fv/next_after_abort_r %u umt_sched_fv/walker_held_r %u umt_sched_fv/store_*_r %u
safety: chformal -assert -remove umt_sched_fv/walker_not_held_a umt_sched_fv/hold_*_a %u
hold_prove: chformal -assert -remove umt_sched_fv/*_a umt_sched_fv/walker_not_held_a umt_sched_fv/hold_*_a %u %d
hold_cover: chformal -cover -remove umt_sched_fv/*_r umt_sched_fv/walker_held_r %d
stall_cover: chformal -cover -remove umt_sched_fv/*_r umt_sched_fv/store_*_r %d
slot_cover: chformal -cover -remove umt_sched_fv/*_r umt_sched_fv/next_after_abort_r %d
merge_cover: chformal -cover -remove umt_sched_fv/*_r umt_sched_fv/merged_job_r umt_sched_fv/merged_pbch_job_r %u %d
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
umt_fv_pkg.sv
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
umt_fv_pkg.sv
umt_fv_merge_ref.sv
umt_fv_reset.svh
umt_sched_fv.sv
umt_sched_merge_fv.sv
