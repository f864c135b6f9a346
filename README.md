# Umtata-SCL

Umtata-SCL is a 5G NR PDCCH blind decoder for a carrier-aggregation handset modem. It takes
the demodulator's CCE-ordered LLRs, enumerates each slot's search-space candidates, decodes
every (CCE set, DCI size) pair with a CRC-aided list-8 polar SCL decoder with fast nodes,
checks the CRC against up to 16 RNTIs in one pass, screens false alarms, and writes DCI
records into a memory ring over AXI4. It targets ASAP7 at 575 MHz.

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

## Builds

| Parameter | large | small |
|---|---|---|
| Engines | 4 | 1 |
| Cells | 8 | 2 |
| PEs per path | 64 | 32 |
| Descriptors, candidates, decodes per slot | 32, 256, 256 | 8, 64, 64 |
| List size | 8 | 8 |

## Using it

```
make lint BUILD=large
make elab BUILD=large
make test BUILD=small SEED=11 TEST=blind_slot
make test BUILD=large                      # the CI suite of the build
make test-full BUILD=large                 # the CI suite and the tests moved out of it
make mutants                               # planted faults, verification chapter
make unit UNIT=pm_sort BUILD=large
make synth-unit UNIT=umt_pm_sort
make synth BUILD=small                     # whole block, figures per unit and worst paths
make synth-report BUILD=small              # the same figures from the last run's reports
make formal                                # sorter and scheduler proofs, small build
make test BUILD=large TEST=slot_throughput
make test BUILD=large TEST=noise_only SHARDS=4   # long; outside the suite
make test BUILD=large TEST=bler_awgn SHARDS=4    # long; outside the suite
```

`SHARDS=N` splits a long accuracy run over N simulations and judges their merged counts.

`.ci/run` installs what the checks need, apt packages included, and runs lint for both
builds. It then runs elab and the CI suite of each build, the command
`make test BUILD=small SEED=11 TEST=blind_slot`, and a reduced set of mutants, the first
row of each unit whose test is a unit testbench (`make mutants MUTANT_SET=ci`), in two
lanes that share the cores (four lanes
from eight cores up). The CI suite of the large build (`dv/tests/suite_large.txt`) keeps
the decode, ordering, ring and reset tests, and the small build runs every test, with
blind_slot seed 11 taken by the README command. `make test-full BUILD=<build>` runs the
CI suite together with `dv/tests/full_<build>.txt`, so no test leaves the project. The
other mutants need a testbench build each and run only through `make mutants`, which
is outside CI.

The specification is in `doc/`: the interface (ports, registers, tables, records, timing),
the decoding algorithm, the microarchitecture, a chapter per unit and the synthesis flow and
results (`doc/synthesis.rst`). Software sees the block through `sw/umt_regs.h`.

## Test vectors

`dv/scripts/gen_vectors.py` writes the vector files in `dv/tests/cases/` with py3gpp and
NumPy. py3gpp 0.6.0 has no list decoder, its rate matching covers repetition only and its
encoder ignores the rate-matching frozen positions, so the script implements the puncturing
and shortening encoder and the floating-point list-8 reference decoder itself, checked
against py3gpp's encoder and Gold sequence where they apply.

## Measured results

| Figure | Result | Target | Measured by |
|---|---|---|---|
| Decode time, N = 512, A = 140, AL4 to AL16, large | 937 cycles worst | 1,400 | `make test BUILD=large TEST=decode_time` |
| Decode time, same, small | 959 cycles worst | 1,700 | `make test BUILD=small TEST=decode_time` |
| Simulation speed, small, whole test run | 217,000 cycles in 29.0 s wall, 12.5 s CPU (7,480 cycles/s wall, 17,400 per CPU second) on a heavily loaded shared machine | | `make test BUILD=small TEST=decode_time` |
| Simulation speed, large, same | 217,000 cycles in 41.7 s wall, 41.5 s CPU (5,220 cycles/s wall, 5,240 per CPU second) | | `make test BUILD=large TEST=decode_time` |
| SCL core alone, N = 512, K = 164, first LLR to done | 876 to 897 (large), 898 to 919 (small) | | `make unit UNIT=scl_core` |
| Path-metric sorter, slow corner, 1.74 ns, before placement | +384 ps worst slack | met | `make synth-unit UNIT=umt_pm_sort` |
| Elaboration, large | 775,923 cells, 70,691 flops, 24 RAM macros, no latch, loop, undriven or multiply driven net | clean | `make elab BUILD=large` |
| Elaboration, small | 185,625 cells, 17,410 flops, 14 RAM macros, no latch, loop, undriven or multiply driven net | clean | `make elab BUILD=small` |

| Slot throughput, 192 (large) and 40 (small) decodes of N = 512 | not measured | 71,875 cycles | `make test BUILD=large TEST=slot_throughput` |
| Decode time in a full slot, per AL | not measured | 1,400 (large), 1,700 (small) | `make test TEST=decode_time` |
| BLER at 1%, AL2, AL4, AL8, 2,000 frames per point | not measured through the block | within 0.25 dB of the reference | `make test BUILD=large TEST=bler_awgn SHARDS=4` |
| False DCIs in 20,000 noise-only decodes, 16 RNTIs | not measured through the block | at most 2, none from all-zero or saturated input | `make test BUILD=large TEST=noise_only SHARDS=4` |

Not measured yet: the four rows above, synthesis and timing of the whole block, and layout. The
known-issues list gives the status of each.

## Status

Every unit described in the specification is built except the merging of identical
(candidate, size) pairs in the scheduler, so a candidate shared by two search spaces is
decoded once per descriptor. `doc/known_issues.rst` lists this and every other open
item. `doc/design_review.rst` maps each design-review finding to the test that covers it.
