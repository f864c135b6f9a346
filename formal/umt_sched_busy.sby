[tasks]
prove
cover

[options]
prove: mode prove
prove: timeout 1800
cover: mode cover
cover: depth 12
cover: timeout 600

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
read_slang -D FORMAL -D UMT_BUILD_SMALL -D UMT_NO_ASSERT -G DESC_COUNT=2 -G CAND_COUNT=2 -G DECODE_COUNT=2 -G CCE_COUNT=16 -G CLASS_COUNT=2 -F files.f --top umt_sched_busy_fv
prep -top umt_sched_busy_fv
# the mutated merge busy reaches no register, no memory and no output port but busy_o
select -assert-none w:u_dut.u_merge.busy_o %ci1 %co* t:$*dff* t:$*latch* t:$mem* %u %u %i
select -assert-none w:u_dut.u_merge.busy_o %ci1 %co* o:* %i
select -assert-min 1 w:u_dut.u_merge.busy_o %ci1 %co* w:busy %i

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
umt_sched_dispatch.sv
umt_sched_close.sv
umt_sched_merge_mutant.sv
umt_sched_mutant.sv
umt_sched_busy_fv.sv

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
../rtl/umt_sched_dispatch.sv
../rtl/umt_sched_close.sv
../mutant/umt_sched_merge_mutant.sv
../mutant/umt_sched_mutant.sv
umt_fv_reset.svh
umt_sched_busy_fv.sv
