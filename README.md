# Umtata-SCL

Umtata-SCL is a 5G NR PDCCH blind decoder for a carrier-aggregation handset modem, which
also decodes the PBCH on the same engines. It takes
the demodulator's CCE-ordered LLRs, enumerates each slot's search-space candidates, decodes
every (CCE set, DCI size) pair with a CRC-aided list-8 polar SCL decoder with fast nodes,
checks the CRC against up to 16 RNTIs in one pass, screens false alarms, and writes DCI
records into a memory ring over AXI4. It targets ASAP7 at 575 MHz (1.74 ns) on one clock.

Release 1.1 adds the PBCH decode mode (interface specification, section PBCH decoding) to
the PDCCH decoder of release 1.0. It has not closed, because every entry of `make pnr
BUILD=small` runs again under the present constraints, where 23 of its 33 entries pass,
umt_sched and umt_scl_pe_xbar missed twice, two failed their first runs, the detailed
route of umt_psum was killed for memory and 5 have not run. The Known issues chapter
lists what is missed, not measured or not built.

```
              AXI4-Lite                                   slot_tick_i
                  |                                            |
             +----v-----+  tables, CORESETs, status    +-------v------+
             | umt_regs |----------------------------->|  umt_sched   |--- SKIP, ABORT,
             +----------+                              +--+--------^--+    SLOT_END
  AXI4-Stream     | CORESETs         CCE flags            | jobs   | reports    |
  LLRs      +-----v------+  ------------------------->    v        |            |
  --------->| umt_llr_in |  REG reads  +------------------------------------+   |
            | two banks  |<----------->| umt_engine x NUM_ENGINES           |   |
            +------------+             | ratercv > codecfg > SCL core >     |   |
                                       | crc > screen > record FIFO         |   |
                                       +-----------------+------------------+   |
                                                         | DCI, DTX             |
                                                    +----v----+<----------------+
                                                    | umt_out |---> AXI4 ring writer
                                                    +---------+
```

## Features

- CA-SCL polar decoding at list 8 up to N = 512, with 8-bit channel and 10-bit internal LLRs,
  lazy copy and rate-0, rate-1, repetition and SPC nodes.
- Rate recovery for E up to 2,048: Gold-sequence descrambling, REG gather for interleaved and
  non-interleaved CORESETs of 1 to 3 symbols, sub-block deinterleaving, repetition combining,
  shortening and puncturing.
- CRC-24 through the input-bit deinterleaver, unmasked with every RNTI of the candidate's set
  (up to 16) in one pass.
- A scheduler that merges identical candidates across search spaces, dispatches highest
  aggregation level first, aborts at the slot deadline and closes each slot in a fixed record
  order.
- A false-alarm screen on the best-path metric scaled by E and on LLR quality, with DTX
  records and a reliability figure on every DCI.
- AXI4-Lite registers with shadowed search-space, RNTI and CORESET tables that commit at a
  named slot boundary, and error and abort status. Software sees them through
  `sw/umt_regs.h`.
- A 128-bit AXI4-Stream input into ping-pong banks of 256 CCEs, and a 128-bit AXI4 ring
  writer whose backpressure stalls the engines and never drops a record.
- A PBCH decode mode (TS 38.212 clause 7.1), new in release 1.1: PBCH cells and
  descriptors whose 8-bit hypothesis mask gives one decode per SSB index hypothesis v, the
  Gold sequence started at bit 864 v, CRC-24C without RNTI, and one PBCH record per decode
  with the payload a' of clause 7.1.3. PBCH decodes are dispatched after the slot's PDCCH
  decodes.

| Parameter | large | small |
|---|---|---|
| Engines | 4 | 1 |
| Cells | 8 | 2 |
| PEs per path | 64 | 32 |
| Descriptors, candidates, decodes per slot | 32, 256, 256 | 8, 64, 64 |
| List size | 8 | 8 |

## Building and testing

```
make check-header                          # sw/umt_regs.h against the interface specification
make lint BUILD=large
make elab BUILD=large
make test BUILD=small SEED=11 TEST=blind_slot
make test BUILD=large                      # CI suite of the build and the unit testbenches
make test-full BUILD=large                 # the CI suite and the tests kept out of it
make unit UNIT=pm_sort BUILD=large
make coverage BUILD=small                  # small CI suite on the instrumented testbench, judged
make test BUILD=large TEST=bler_awgn       # BLER per Es/N0 beside the floating-point reference
make test BUILD=large TEST=noise_only      # 20,000 pure-noise decodes; prints every false DCI
make test BUILD=large TEST=bler_pbch       # PBCH BLER per Es/N0 beside the floating-point reference
make test BUILD=large TEST=pbch_noise      # 2,000 noise-only PBCH decodes; no decoded record allowed
make formal                                # sorter and scheduler proofs, small build
make mutants                               # the whole mutant table
make synth BUILD=large                     # whole block in parts, SYNTH_JOBS at a time
make synth-unit UNIT=umt_engine_verdict UNIT_PARTS=umt_crc
make pnr BUILD=small                       # layout unit by unit
make pnr BUILD=small UNIT=umt_screen       # one entry of the unit list
make gate-reset BUILD=small                # synthesized netlist from X in Icarus
make gate-test BUILD=small                 # one top-level test on the synthesized netlist
```

`SHARDS=N` splits the two long accuracy runs over N simulations and judges their merged
counts. `make pnr` lays out the small build unit by unit, because the block has about a
million cells, from one configuration and one constraint file. A run must stay below about
45,000 cells, and layout adds cells, so a unit with more than about 35,000 cells after
synthesis is divided into its submodules. Its own logic is then a glue run or, where that
glue would be bound by its pins, a hierarchical run that places the submodules' own
layouts as hard macros from their abstracts. Every entry runs at full size, and the sorter
and the PE array are hierarchical runs. umt_top is a glue run with its five units cut out,
because the platform's seven metal layers give a hierarchy three levels and a hierarchical
umt_top would need two more. The paths between its units are timed in `make synth` (layout
chapter, section Hierarchical runs), for setup and recovery and, before hold repair, for
hold and removal at both corners. In the layout, hold between units rests on the minimum
delays of the runs and on a bound of 30 ps between the clock arrivals of the units, which
no run checks (Known issues).

`.ci/run` installs what the checks need, apt packages included, and passes with an empty
HOME. It runs the header check (`make check-header`, which compares `sw/umt_regs.h` with
the interface specification), lint of both builds, elab of both builds, the CI suite of the large build,
`make coverage BUILD=small` (the small build's CI suite, judged as `make test` judges it,
and failing below 90% of lines or branches of `rtl/` or on an unhit cover point), the
blind_slot command above, `make formal-ci` and `make mutants MUTANT_SET=ci`. The large
build's CI suite keeps the tests that depend on four engines or on the large build's sizes,
with the sched, nodes and scl_core unit testbenches, and the small build runs every test
but bler_awgn_short and all nine unit testbenches. The tests kept out of the CI suites are
listed in `dv/tests/full_<build>.txt`, and `make coverage BUILD=large` runs them with the
large CI suite. The whole mutant table,
`make coverage BUILD=large`, the rest of `make formal`, synthesis, layout, the gate-level
checks and the long accuracy runs are outside CI (verification chapter, section Continuous
integration).

## Test vectors

`dv/scripts/gen_vectors.py` writes the vector files in `dv/tests/cases/` with py3gpp and
NumPy. py3gpp 0.6.0 has no list decoder, its rate matching covers repetition only and its
encoder ignores the rate-matching frozen positions, so the script implements the puncturing
and shortening encoder and the floating-point list-8 reference decoder itself, checked
against py3gpp's encoder and Gold sequence where they apply.

PBCH frames start from a random 32-bit a' of TS 38.212 clause 7.1.3. py3gpp covers the
PBCH's CRC attachment, polar encoding, rate matching by repetition, its scrambling
sequence from bit 864 v and the scrambled QPSK symbols, and the script checks its own
version of each of these steps against py3gpp. py3gpp does not cover the list-8
reference decoding of the PBCH (its `nrBCHDecode` is a successive-cancellation decoder),
the AWGN channel, the LLRs and their quantization, or the placement of the PBCHs in the
stream of a PBCH cell, which the script does itself in NumPy.

## Results

"Release 1.0" figures were measured on clean clones with the RTL of release 1.0 (revision
cdd208e), and so predate the registered feedthroughs and the PBCH mode. "CI" figures come
from `.ci/run` on a clean clone of revision ebea6f9, made with an empty HOME. Revision
a205319 holds the RTL of both release 1.1 features. Revision ff179e8 holds the ENUM_BUDGET
mend of umt_sched, the only change of the RTL since then but for a design assertion of
umt_llr_in, which synthesis does not read.

| Figure | Result | Target | Measured by | Tree |
|---|---|---|---|---|
| Slot throughput and decode time, large, 192 decodes of N = 512, A = 140 | last verdict at cycle 57,309, 48 decodes per engine, none aborted; decode time 1,228 cycles worst | 71,875 cycles; 1,400 cycles | `make test BUILD=large` (slot_throughput, decode_time) | CI |
| Slot throughput and decode time, small, 40 such decodes | last verdict at cycle 48,193; decode time 1,248 cycles worst | 71,875 cycles; 1,700 cycles | `make coverage BUILD=small` (slot_throughput, decode_time) | CI |
| Throughput with PBCH, large, 192 such decodes and eight PBCH decodes | last verdict at cycle 58,512, 50 decodes per engine, none aborted; PBCH decode time 675 cycles worst, PDCCH 1,228 | none aborted within 71,875 cycles; 1,400 cycles | `make test BUILD=large` (slot_throughput, decode_time) | CI |
| Throughput with PBCH, small, 40 such decodes and eight PBCH decodes | last verdict at cycle 54,047, none aborted; PBCH decode time 693 cycles worst, PDCCH 1,248 | none aborted within 71,875 cycles; 1,700 cycles | `make coverage BUILD=small` (slot_throughput, decode_time) | CI |
| PBCH BLER at 1%, 2,000 frames per point, large | -7.97 dB against the reference's -8.00 dB | within 0.25 dB of the reference | `make test BUILD=large TEST=bler_pbch` | revision a205319 |
| PBCH BLER at 1%, same, small | -7.97 dB against the reference's -8.00 dB, the frame errors of the large build at every point | within 0.25 dB of the reference | `make test BUILD=small TEST=bler_pbch` | revision a205319 RTL |
| Decoded PBCH records in noise-only PBCH decodes, large and small | 0 in 2,160 decodes with all eight hypotheses in each build, 2,000 of them Gaussian noise and 32 each all zero, saturated, all +127, all -127 and all -128, every record matching the model | none in 2,000, none from all-zero or saturated input | `make test BUILD=large TEST=pbch_noise`, `make test BUILD=small TEST=pbch_noise` | revision a205319 RTL |
| False DCIs in noise-only decodes against 16 RNTIs, large | 0 in 20,028, none from all-zero or saturated input, every record matching the model | at most 2, none from all-zero or saturated input | `make test BUILD=large TEST=noise_only SHARDS=3` | revision a205319 |
| BLER at 1%, QPSK over AWGN, 2,000 frames per point, large | -0.92, -2.97 and -4.29 dB at AL2, AL4 and AL8 against the reference's -0.88, -3.02 and -4.28 dB; 79 frames that the reference decoded were missed | within 0.25 dB of the reference | `make test BUILD=large TEST=bler_awgn SHARDS=3` | revision a205319 RTL |
| Synthesis, small, 1.74 ns, both corners | 1,005,136 cells, 159,597 um2, worst setup and recovery slack +221.7 ps, no register path under 150 ps; hold of the register paths +13.3 ps, removal from `rst_ni` -27.2 ps before the layout adds its reset trees (Known issues) | no negative slack at 1.74 ns at either corner (the 150 ps is the project's margin for the layout) | `make synth BUILD=small` | revision bd4a82a |
| Synthesis, large, same | 4,652,049 cells, 614,964 um2, worst setup and recovery slack +206.3 ps, no register path under 150 ps; hold of the register paths +23.5 ps, removal from `rst_ni` -27.2 ps before layout | no negative slack at 1.74 ns at either corner (the 150 ps is the project's margin for the layout) | `make synth BUILD=large` | revision bd4a82a |
| Layout, small, unit by unit, release 1.0 | 23 of 32 entries routed with no DRC violation and no negative slack at either corner; 9 missed after their runs | every entry passes | `make pnr BUILD=small UNIT=<run>` | release 1.0 |
| Layout, small, unit by unit, with the port clock latency and the registered feedthroughs, earlier constraints | 21 of 33 entries pass; umt_engine and umt_scl_pe_xbar missed twice and are listed with their best figures (a total overflow of 8,352 in global route at 28%, and four router violations at one pair of pins at 12%); umt_psum missed once and its second run was killed for memory; 9 entries have not run yet (Known issues) | every entry passes | `make pnr BUILD=small UNIT=<run>` | revision a205319 RTL |
| Layout, small, unit by unit, present constraints | 23 of 33 entries pass (umt_top, umt_regs, umt_regs_tables, umt_regs_cand, umt_regs_desc, umt_screen, umt_out, umt_engine_verdict, the two sorter merges, umt_scl_core_beta, umt_crc_paths, umt_crc, umt_ratercv, umt_ratercv_ybuf, umt_llr_in, umt_codecfg, umt_scl_pe_lanes, umt_scl_pe_mem, umt_scl_pe_chan, umt_nodes_pattern, umt_pm_sort_order and umt_psum_group); umt_sched and umt_scl_pe_xbar missed twice and are listed with their best figures (a total overflow of 21 in global route at 30%, and -12.4 ps of setup with four router violations at one pair of pins at 12%); umt_nodes and umt_pm_sort failed their first runs in global route; the detailed route of umt_psum was killed for memory at up to 21.7 GB; 5 entries have not run under these constraints (Known issues) | every entry passes | `make pnr BUILD=small UNIT=<run>` | RTL of revision ff179e8, constraints of 7cd41d5 and 0ea194f (same in 2fffd60, 5d9f55e and 5d5033b) |
| Gate-level checks, whole small netlist | control outputs known in reset and for 200 cycles after it; merge_sizes passed, 5 of 5 DCIs found | known; pass | `make gate-reset BUILD=small`, `make gate-test BUILD=small` | revision 3e310c0 |
| Tests of both builds | small 71 of 71 runs passed, large 62 of 62 | all pass | `make test-full BUILD=small`, `make test-full BUILD=large` | revision e20f7df |
| Coverage, large | lines 98.4% (3,857 of 3,921), branches 97.1% (1,462 of 1,506) of `rtl/`, 150 of 150 test plan points; 61 of 61 runs passed | 90%, 90%, all | `make coverage BUILD=large JOBS=2 TEST_SLOTS=2` | revision 3312f7a |
| Coverage, small | lines 98.4% (3,858 of 3,921), branches 97.5% (1,468 of 1,506) of `rtl/`, 150 of 150 test plan points | 90%, 90%, all | `make coverage BUILD=small` | CI |
| Formal | every task passed or ended as expected, 1,003 s with two jobs | pass | `make formal FORMAL_JOBS=2 JOBS=2` | revision ff179e8 |
| Mutants, 50 rows | 46 killed (m56 in its own later run, and the five rows of regs_access again after it changed), m42 and m48 proved equivalent, m01 and m32 waived as equivalent; 45 minutes with two jobs | all killed, at most two waived | `make mutants MUTANT_JOBS=2`, `make mutants MUTANTS=m56`, `make mutants MUTANTS=m48`, `make mutants MUTANTS="m21 m27 m28 m38 m56"`, and m25 again after the ENUM_BUDGET mend moved it (`make mutants MUTANTS=m25`, revision 23bf310) | revision a205319 RTL |
| CI, clean clone, empty HOME | passed, 104 runs, 3,114 s on four cores beside a layout run on the other four (revision 808b5b7, on a machine that ran the layout 2.2 times slower), 1,601 s on the same pinning (revision a3e9a7e); 3,728 s on two cores (revision 0ea194f) | half an hour, the requirements' aim; 120 minutes on two cores, the limit of CI | `.ci/run` | revisions 808b5b7, a3e9a7e and 0ea194f |

The per-unit layout figures are in the layout chapter (section Results), the gate-level
figures in its section Gate-level checks, the coverage of both builds and the CI times in
the verification chapter, and the simulation speeds in its section Simulation speed.

## Documents

The specification is in `doc/` as reStructuredText. The Interface specification gives the
ports, registers, tables, records and timing. The Decoding algorithm, Microarchitecture and
unit chapters describe the design, and the chapters Verification, Formal verification,
Synthesis and timing, and Layout describe how it was checked. Known issues lists what is
missed, not measured or not built, and Design review maps each finding of the plan's review
to the test or run that covers it.
