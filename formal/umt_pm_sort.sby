[tasks]
order
merge_first
merge_second
merge_last
cover

[options]
order: mode bmc
order: depth 6
merge_first: mode bmc
merge_first: depth 6
merge_second: mode bmc
merge_second: depth 6
merge_last: mode bmc
merge_last: depth 6
cover: mode cover
cover: depth 20
timeout 2400

[engines]
order: abc bmc3
merge_first: abc bmc3
merge_second: abc bmc3
merge_last: abc bmc3
cover: smtbmc yices

[script]
order: read_slang -D FORMAL -D UMT_BUILD_SMALL -D UMT_NO_ASSERT -D UMT_FV_STAGES -D UMT_FV_FREE_START -G FREE_BITS=4 umt_pkg.sv umt_pm_sort.sv umt_pm_sort_fv.sv --top umt_pm_sort_fv
merge_first: read_slang -D FORMAL -D UMT_BUILD_SMALL -D UMT_NO_ASSERT -D UMT_FV_STAGES -D UMT_FV_FREE_START -G ZERO_ONE=1 umt_pkg.sv umt_pm_sort.sv umt_pm_sort_fv.sv --top umt_pm_sort_fv
merge_second: read_slang -D FORMAL -D UMT_BUILD_SMALL -D UMT_NO_ASSERT -D UMT_FV_STAGES -D UMT_FV_FREE_START -G ZERO_ONE=1 umt_pkg.sv umt_pm_sort.sv umt_pm_sort_fv.sv --top umt_pm_sort_fv
merge_last: read_slang -D FORMAL -D UMT_BUILD_SMALL -D UMT_NO_ASSERT -D UMT_FV_STAGES -D UMT_FV_FREE_START -G KEY_FREE_BITS=2 umt_pkg.sv umt_pm_sort.sv umt_pm_sort_fv.sv --top umt_pm_sort_fv
cover: read_slang -D FORMAL -D UMT_BUILD_SMALL -D UMT_NO_ASSERT -G FREE_BITS=8 umt_pkg.sv umt_pm_sort.sv umt_pm_sort_fv.sv --top umt_pm_sort_fv
prep -top umt_pm_sort_fv
order: chformal -assert -remove umt_pm_sort_fv/*_a umt_pm_sort_fv/order_stage_a %d
order: chformal -assume -remove umt_pm_sort_fv/merge_first_in_a umt_pm_sort_fv/merge_second_in_a umt_pm_sort_fv/merge_last_in_a
merge_first: chformal -assert -remove umt_pm_sort_fv/*_a umt_pm_sort_fv/merge_first_a %d
merge_first: chformal -assume -remove umt_pm_sort_fv/merge_second_in_a umt_pm_sort_fv/merge_last_in_a
merge_second: chformal -assert -remove umt_pm_sort_fv/*_a umt_pm_sort_fv/merge_second_a %d
merge_second: chformal -assume -remove umt_pm_sort_fv/merge_first_in_a umt_pm_sort_fv/merge_last_in_a
merge_last: chformal -assert -remove umt_pm_sort_fv/*_a umt_pm_sort_fv/merge_last_a %d
merge_last: chformal -assume -remove umt_pm_sort_fv/merge_first_in_a umt_pm_sort_fv/merge_second_in_a

[files]
../rtl/umt_pkg.sv
../rtl/umt_assert.svh
../rtl/umt_pm_sort.sv
umt_pm_sort_fv.sv
umt_fv_reset.svh
