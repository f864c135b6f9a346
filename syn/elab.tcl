yosys -import

set top $::env(UMT_TOP)
set defines {}
foreach define $::env(UMT_DEFINES) {
  lappend defines -D $define
}

set blackboxes {}
foreach macro $::env(UMT_MACROS) {
  lappend blackboxes --blackboxed-module $macro
}

# the list decoder arrays unroll past the default limit of 4,000 iterations
read_slang -D SYNTHESIS {*}$defines {*}$blackboxes -I rtl -f $::env(UMT_FILELIST) --top $top \
  --unroll-limit 1000000
hierarchy -check -top $top
yosys proc
flatten
opt_clean

# latches, loops, undriven and multiply driven nets
log -stdout "UMT_ELAB checking $top for latches"
select -assert-none t:\$dlatch t:\$adlatch t:\$dlatchsr t:\$sr t:\$_DLATCH_* t:\$_DLATCHSR_* t:\$_SR_*
log -stdout "UMT_ELAB checking $top for loops, undriven and multiply driven nets"
check -assert

tee -q -o $::env(UMT_ELAB_STAT) stat -json
