[tasks]
list2
list4
cover

[options]
list2: mode prove
list2: depth 7
list2: timeout 120
list4: mode bmc
list4: depth 10
list4: timeout 1800
cover: mode cover
cover: depth 11
cover: timeout 300

[engines]
list2: smtbmc yices
list4: abc bmc3
cover: smtbmc yices

[script]
list2: read_slang -D FORMAL -D UMT_NO_ASSERT -G PATH_COUNT=2 -G METRIC_BITS=6 umt_pkg.sv umt_pm_sort_order.sv umt_pm_sort_merge.sv umt_pm_sort.sv umt_pm_sort_fv.sv --top umt_pm_sort_fv
list4: read_slang -D FORMAL -D UMT_NO_ASSERT -D UMT_FV_FREE_START -G PATH_COUNT=4 -G METRIC_BITS=6 umt_pkg.sv umt_pm_sort_order.sv umt_pm_sort_merge.sv umt_pm_sort.sv umt_pm_sort_fv.sv --top umt_pm_sort_fv
cover: read_slang -D FORMAL -D UMT_NO_ASSERT -G PATH_COUNT=4 -G METRIC_BITS=6 umt_pkg.sv umt_pm_sort_order.sv umt_pm_sort_merge.sv umt_pm_sort.sv umt_pm_sort_fv.sv --top umt_pm_sort_fv
prep -top umt_pm_sort_fv

[files]
../rtl/umt_pkg.sv
../rtl/umt_assert.svh
../rtl/umt_pm_sort_order.sv
../rtl/umt_pm_sort_merge.sv
../rtl/umt_pm_sort.sv
umt_pm_sort_fv.sv
umt_fv_reset.svh
