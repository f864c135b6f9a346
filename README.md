# Umtata-SCL

Umtata-SCL is a 5G NR PDCCH blind decoder for a carrier-aggregation handset modem. It takes
the demodulator's CCE-ordered LLRs, enumerates each slot's search-space candidates, decodes
every (CCE set, DCI size) pair with a CRC-aided list-8 polar SCL decoder with fast nodes,
checks the CRC against up to 16 RNTIs in one pass, screens false alarms, and writes DCI
records into a memory ring over AXI4. It targets ASAP7 at 575 MHz (1.74 ns) on one clock.

Release 1.0 is in preparation. It will hold the RTL of both builds, the testbench and
reference model, the proofs, the synthesis and layout scripts and the specification in
`doc/`. Every unit is built and no test is known to fail. Still open are the layout of most
units and the release runs (`make test-full` and `make synth` of both builds, `make
coverage BUILD=large`, `make formal`, `make mutants`, the gate-level checks and the two long
accuracy runs), which have not been made on the final revision. The Known issues
chapter gives the state of each item.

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

| Parameter | large | small |
|---|---|---|
| Engines | 4 | 1 |
| Cells | 8 | 2 |
| PEs per path | 64 | 32 |
| Descriptors, candidates, decodes per slot | 32, 256, 256 | 8, 64, 64 |
| List size | 8 | 8 |

## Building and testing

```
make lint BUILD=large
make elab BUILD=large
make test BUILD=small SEED=11 TEST=blind_slot
make test BUILD=large                      # CI suite of the build and the unit testbenches
make test-full BUILD=large                 # the CI suite and the tests kept out of it
make unit UNIT=pm_sort BUILD=large
make coverage BUILD=small                  # small CI suite on the instrumented testbench, judged
make test BUILD=large TEST=bler_awgn       # BLER per Es/N0 beside the floating-point reference
make test BUILD=large TEST=noise_only      # 20,000 pure-noise decodes; prints every false DCI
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
million cells, from one configuration and one constraint file. A unit too large for one
run (about 45,000 cells) is divided into its submodules and a glue run. Two entries run at
a reduced size: the glue of the PE array with four path slices instead of eight, and the
whole sorter at list 4 in place of its glue at list 8, which is 37 cells behind 8,514 pins.
The glue of umt_top is not laid out, because it is 18 cells of logic and about 4,000
buffers between its units behind 7,662 pins, and no parameter brings the block under the
run limit. Its paths are timed in `make synth` (layout chapter, sections Run size and Glue
runs).

`.ci/run` installs what the checks need, apt packages included, and passes with an empty
HOME. It runs lint of both builds, elab of both builds, the CI suite of the large build,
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

## Results

No figure below was measured on the release revision, whose runs are still to be made.
"This revision" is the one of this README. "Pre-release" is the RTL before the layout
fixes of umt_scl_core_beta and the register tables, which also changed the sorter's
merges and the register unit. Synthesis, elaboration of that tree, formal, the accuracy
runs and the gate-level checks ran before the PE array took its number of path slices as a
parameter, whose default leaves the design as it was. "Earlier" is the revision before
the last timing changes of the pre-release RTL.

| Figure | Result | Target | Measured by | Tree |
|---|---|---|---|---|
| Slot throughput and decode time, large, 192 decodes of N = 512, A = 140 (96 AL4, 64 AL8, 32 AL16) | last verdict at cycle 57,309, 48 decodes per engine, none aborted; decode time 1,228 cycles worst alone and in the full slot (AL4 1,199, AL8 and AL16 1,228) | 71,875 cycles; 1,400 cycles | `make test BUILD=large` (slot_throughput seed 31, decode_time seed 1, CI suite) | this revision |
| Slot throughput and decode time, small, 40 such decodes (20 AL4, 12 AL8, 8 AL16) | last verdict at cycle 48,193; decode time 1,248 cycles worst alone and in the full slot (AL4 1,219, AL8 and AL16 1,248) | 71,875 cycles; 1,700 cycles | `make coverage BUILD=small` (slot_throughput seed 31, decode_time seed 1, CI step) | this revision |
| False DCIs in noise-only decodes against 16 RNTIs, large | 0 in 20,028 (Gaussian at eight levels, all-zero, random-sign saturated, all +127, all -127), no CRC match rejected by the screen, every record matching the model, 481 s in 3 shards | at most 2, none from all-zero or saturated input | `make test BUILD=large TEST=noise_only SHARDS=3` | pre-release |
| BLER at 1%, QPSK over AWGN, 2,000 frames per point, large | -0.92, -2.97 and -4.29 dB at AL2, AL4 and AL8 against the reference's -0.88, -3.02 and -4.28 dB, 42,000 frames, every record matching the model, no wrong payload and no ABORT, 1,273 s in 5 shards | within 0.25 dB of the reference | `make test BUILD=large TEST=bler_awgn SHARDS=5` | pre-release |
| Synthesis, small, slow corner, 1.74 ns, before placement | 998,423 cells, 158,371 um2, 117,536 flops, 20 RAM macros; worst setup slack +249.5 ps, no failing endpoint, no register path under 150 ps; 52 min 39 s, 3.2 GB | met with 150 ps to spare | `make synth BUILD=small` | pre-release |
| Synthesis, large, same | 4,618,589 cells, 609,885 um2, 465,186 flops, 40 RAM macros; worst setup slack +224.1 ps, no failing endpoint, no register path under 150 ps; 55 min 38 s, 4.0 GB | met with 150 ps to spare | `make synth BUILD=large` | pre-release |
| Layout, small, unit by unit | every one of the 32 entries has a run on this revision's RTL, and 23 pass (routed, no DRC violation, no negative setup or hold slack at either corner); umt_regs_tables, umt_llr_in, umt_crc_paths and umt_sched miss after two runs, umt_scl_pe_chan (-10.7 ps) and umt_sched_merge (-27.3 ps) fail setup between two ports after one run, umt_engine stopped in hold repair, umt_scl_pe and umt_scl_core were killed for memory in detailed route; umt_top is not laid out | every unit routed, no DRC violation, no negative slack at either corner | `make pnr BUILD=small UNIT=<run>` (layout chapter, section Results) | this revision |
| Gate-level checks, whole small netlist (998,423 cells) | every control output known in reset and for 200 cycles after it (441 s, 10.1 GB); merge_sizes passed (4,831 s from nothing, 3.5 GB) | known; pass | `make gate-reset BUILD=small`, `make gate-test BUILD=small` | pre-release |
| Coverage, small, CI suite and nine unit testbenches | lines 98.2% (3,727 of 3,797), branches 97.3% (1,421 of 1,460) of `rtl/`, 122 of 122 test plan cover points, 53 runs passed | 90%, 90%, all | `make coverage BUILD=small` (CI step) | this revision |
| Coverage, large, CI suite, full list and nine unit testbenches | lines 98.1% (3,666 of 3,736), branches 97.0% (1,400 of 1,444) of `rtl/`, 117 of 117 test plan cover points, 54 runs passed, 4,678 s with two jobs | 90%, 90%, all | `make coverage BUILD=large JOBS=2` | pre-release |
| Formal | every task passed: sorter proved at list 2 and 4, five scheduler safety properties and the walker hold proved, the rest bounded at the depths of the formal chapter; 1,124 s with two jobs. The CI subset passed in 256 s within CI | pass | `make formal FORMAL_JOBS=2 JOBS=2`, `make formal-ci` | pre-release |
| Mutants, 38 rows | 35 killed, m42 proved equivalent, m01 and m32 survived and are waived as equivalent; 1 h 44 min with three jobs, with m25 and m41 to m44 run again later on their moved lines | all killed, at most two waived | `make mutants MUTANT_JOBS=3` | earlier |
| Elaboration | large 593,683 cells, 61,515 flop cells, 40 RAM macros; small 144,021 cells, 15,420 flop cells, 20 RAM macros; no latch, loop, undriven or multiply driven net | clean | `make elab BUILD=large`, `make elab BUILD=small` (CI steps) | this revision |
| CI, clean clone, empty HOME, two cores | passed, 82 runs, 2,726 s (45 minutes) pinned to two cores (`taskset -c 0,1`) while layout runs used the other six; eight cores not measured on this revision | 90 minutes on two cores; the requirements aim at half an hour | `.ci/run` | this revision |

The per-unit layout figures are in the layout chapter (section Results), the unit netlist
checks in its section Gate-level checks, and the simulation speeds in the verification
chapter (section Simulation speed).

## Documents

The specification is in `doc/` as reStructuredText. The Interface specification gives the
ports, registers, tables, records and timing. The Decoding algorithm, Microarchitecture and
unit chapters describe the design, and the chapters Verification, Formal verification,
Synthesis and timing, and Layout describe how it was checked. Known issues lists what is
missed, not measured or not built, and Design review maps each finding of the plan's review
to the test or run that covers it.
