Design review
=============

The plan was reviewed before design work by reviewers who had no part in it and had only
the requirements and the plan. Each row is a fault shown with a concrete case, the fix now
in the specification, and the test or run that covers it. A test is named as it stands in
a suite file (``dv/tests/suite_<build>.txt``, ``dv/tests/full_<build>.txt`` or
``dv/unit/units.txt``), and a run by its make target.

Plan review
-----------

.. list-table::
   :header-rows: 1
   :widths: 4 40 8 30 18

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 1
     - Candidate LLRs were taken as its CCEs end to end. Scrambled candidates and every
       multi-symbol or interleaved CORESET failed the CRC.
     - high
     - CORESET registers per cell copied with the bank, REG-word banks, REG gather in
       mapping order, Gold descrambling from the descriptor's c_init, c_init in the merge
       key.
     - ``ratercv`` unit testbench (directed 1, 2 and 3-symbol CORESETs, interleaved and
       not, then random shapes, each with a random c_init); ``coreset_shapes`` and
       ``css_uss``, which require every DCI sent to be reported with its payload;
       ``merge_cinit`` (same pair and size, different c_init, never merged)
   * - 2
     - Puncturing at AL4 with A = 140 left index 127 as an information bit, because the
       pre-freeze of TS 38.212 clause 5.4.1.1 was missing. AL2 A = 39 to 70 and AL1
       A = 15 to 23 failed the same way.
     - high
     - umt_codecfg freezes the indices below ceil(3N/4 - E/2) or ceil(9N/16 - E/4).
     - ``codecfg`` unit testbench against the frozen set of every valid A and AL, built
       by the table generator from py3gpp's reliability sequence and sub-block pattern
       and checked against py3gpp's information sets in repetition only;
       ``punct_sizes`` (both sides of every pre-freeze step, derived in the test) and
       ``blind_slot``
   * - 3
     - A commit written in the tick's cycle stayed armed and applied slot n's tables to
       slot n+1's LLRs.
     - high
     - The commit names its slot and is judged against the slot counter. Records carry
       the hardware slot number.
     - ``commit_races`` and ``tables_rewrite_drain``
   * - 4
     - SKIP records of slot n overtook the SLOT_END of slot n-1 while an engine still held
       a slot n-1 DCI, so records went out of order or the block hung.
     - high
     - Fixed closing order per slot. SLOT_END only after every decode reported done or
       aborted. The record path admits a slot's engine records only while that slot is
       the oldest open one.
     - ``sched`` unit testbench (deadline mid-decode, two closing slots, record
       backpressure); ``deadline_mid_decode`` (deadline under output stall with the next
       slot's SKIP records and decodes waiting) and ``merge_deadline``; end_order and
       end_after_reports in the scheduler safety task of ``make formal`` (bounded at
       depth 28, formal chapter);
       ordering checker on every top-level test
   * - 5
     - The ring-full test used the write index, so a record in flight could overwrite an
       unread one.
     - high
     - Issue only while the issue index is less than one ring size ahead of the read
       index.
     - ``ring_full`` (slow write responses and slow firmware reads) and
       ``ring_read_ahead`` (records in flight with the write responses held)
   * - 6
     - The screen rejected saturated input, so a strong genuine DCI became DTX.
     - high
     - Saturation is reported, not rejected. A sign-balance test rejects all +127 and all
       -127 input, and saturated noise fails the metric test.
     - ``clipped``, which requires every DCI sent to be reported with its payload, and
       ``noise_only_short``, whose first slot holds all-zero, all +127, all -127 and
       random-sign saturated input and which fails when any of them was not decoded;
       ``make test BUILD=large TEST=noise_only SHARDS=3`` (no false DCI in 20,028
       decodes)
   * - 7
     - Decode time was measured on an isolated decode only. In a full slot the next job's
       channel bank was written a decode early and the time reached about 1,635 cycles.
     - high
     - The y buffer holds recovered LLRs, which are written into the channel bank only
       when the decode stage frees.
     - ``decode_time`` (every decode of the throughput slot as well as the isolated
       cases) and ``slot_throughput``
   * - 8
     - Two compare levels per cycle on 16-bit metric keys do not fit 1.74 ns, and one level
       per cycle made a split cost about 12 cycles, about 1,815 cycles in all.
     - high
     - Rate-1 and SPC nodes are decided in one selection from per-path 8 best children of
       13 flip patterns, then bitonic merges at one level per cycle.
     - ``make synth BUILD=large`` and ``make synth BUILD=small``, with no register path
       under 150 ps in umt_pm_sort or umt_nodes (synthesis chapter); ``make synth-unit
       UNIT=umt_pm_sort BUILD=small`` on revision 4072f8b, before the merges gained the
       survivors' parent and rank outputs, and ``make synth-unit UNIT=umt_nodes
       BUILD=large`` on revision a8deeac, whose node RTL is unchanged (sorter and fast
       node chapters); ``decode_time`` at AL4, AL8 and AL16; ``bler_awgn_short`` checks
       AWGN decodes against the model. The BLER figures come from ``make test BUILD=large
       TEST=bler_awgn SHARDS=3``, which is in no suite.
   * - 9
     - The split count was about 124, not 70, and the per-node ordering was not budgeted.
     - medium
     - Budget recounted from the node classes including the ordering.
     - node-visit count printed by the ``scl_core`` unit testbench
       (``make unit UNIT=scl_core``), given beside the measured decode time in the SCL
       core chapter (section Node visits)
   * - 10
     - Four engines starting AL16 setups together reached about 470 cycles of setup, and a
       512 x 10-bit y buffer was over the macro threshold.
     - medium
     - Setup stated as up to 4 x 96 contended REG reads. The y buffer is two 256-entry
       flop arrays.
     - ``slot_throughput`` (first dispatch after the tick and the last verdict of a full
       slot)
   * - 11
     - CRC tables built in setup were still needed two stages later and could be
       overwritten.
     - medium
     - Each stage owns its tables. umt_crc keeps no per-job table. It samples K and the
       survivors at ``start_i``, walks the constant pattern and CRC column tables in the
       verdict stage, and holds its results until the next ``start_i``.
     - ``crc`` unit testbench (another K and new survivors driven while the results are
       held and the payloads read); ``held_verdict`` and ``held_verdict_high`` (a
       verdict held by the record writer while its engine takes a decode of another K
       through setup, at AL1, AL2 and AL4 and at AL8 and AL16)
   * - 12
     - A merged decode reported only the descriptor that created it.
     - medium
     - Per RNTI, the lowest descriptor that asked for it, with a flag for more than one.
     - ``shared_candidate`` (overlapping and disjoint RNTI sets over several slots,
       owner and FLAG checked), ``merge_sizes`` and ``merge_list_full``; ``sched`` unit
       testbench with random shared tables
   * - 13
     - A reset or disable in mid-block left llr_in unable to find the next block.
     - medium
     - Start-of-block bit in tuser. Beats are discarded until the next start-of-block.
     - ``stream_framing`` (disable in mid-block, then a block in the first cycle after
       enable) and ``reset_mid_traffic_regs`` (reset with a block open, then a block in the
       first cycle after enable). ``reset_mid_traffic`` aims its reset at a stream beat
       only with a seed of 1 modulo 3, and both suites run it with seed 9, which aims at a
       record burst in flight.
   * - 14
     - Overrun slots under a full ring each needed a SLOT_END record, so records grew
       without bound.
     - medium
     - Overrun slots are counted in the next SLOT_END.
     - ``overrun`` and ``overrun_at_close``
   * - 15
     - After a write error firmware could read a stale record from the previous lap.
     - medium
     - Running sequence number in every record, first failing index captured.
     - ``write_error``

Second review
-------------

.. list-table::
   :header-rows: 1
   :widths: 4 40 8 30 18

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 16
     - With a 64-record ring and both indices 0, the 64th record wraps the write index to
       0, so a full ring looked empty.
     - high
     - Indices count modulo twice the ring size with a wrap bit. Equal means empty, a
       difference of one ring size means full.
     - ``ring_full``
   * - 17
     - Tables written for slot n+1 while slot n fills, as firmware naturally does, were
       discarded as late, and every grant was lost.
     - high
     - A pending table copy. A commit for the next slot moves the shadow into it at the
       next tick, and it becomes active one tick later.
     - ``commit_races``
   * - 18
     - A commit written just after its tick stayed armed until the next tick, so every
       table write for the following slot was refused and that slot was lost as well.
     - high
     - The commit is checked when written. A commit that cannot apply is refused at once
       with SLVERR and leaves the tables writable.
     - ``commit_races``
   * - 19
     - A tick between two CORESET register writes copied a mixture of old and new
       settings, so two cells wrote the same CCEs without an error.
     - high
     - CORESET registers are shadowed and copied as a complete set under their own
       commit, named by the first slot they apply to.
     - ``coreset_commit``

PBCH decode mode review
-----------------------

The PBCH decode mode changes the architecture, so its plan was reviewed in the same way
before design work. pbch_basic, pbch_mixed, pbch_errors and pbch_deadline run in the CI
suites of both builds, pbch_two_ssb and pbch_hypotheses in the small build's CI suite and
the large build's full list, and decode_time and slot_throughput measure eight PBCH
decodes in both CI suites. pbch_noise and bler_pbch run outside CI, unsharded, and have
passed in both builds (verification chapter, section Accuracy and false-alarm tests).

.. list-table::
   :header-rows: 1
   :widths: 4 40 8 30 18

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - P1
     - A PBCH descriptor with RNTI_SET 0 and an empty RNTI_SET[0]. Validating it "as for any
       pair" skipped every PBCH pair with EMPTY_SET, or judged it by a field the plan
       called ignored, so the model and the RTL could disagree on every PBCH pair.
     - high
     - The PBCH checks are listed exactly and in order (CELL_OVERLAP, CELL_MODE,
       CCE_RANGE, ALIGN, CCE_MISSING, CLASS_BUDGET, LIST_FULL). AL_INVALID, A_RANGE,
       K_GT_E and EMPTY_SET never apply, the RNTI mask is empty, and a PBCH SKIP names
       the candidate and v.
     - ``pbch_mixed`` (PBCH descriptors with random RNTI_SET, SIZE0, SIZE1 and TWO_SIZES
       and empty RNTI sets decode normally); ``pbch_errors`` (each PBCH skip reason
       forced, CELL_MODE both ways, V_MASK 0); ``pbch_basic`` (v 0 to 7, payloads
       against the encoder input); every record compared with the model
   * - P2
     - PBCH decode time was counted from job acceptance while the PDCCH figure is
       counted from the first recovered LLR, so every PBCH decode missed by its setup
       (about 85 cycles), and by a whole decode in a full slot.
     - medium
     - Counted as for the PDCCH, from the first recovered LLR to the verdict, against
       1,400 cycles (large) and 1,700 cycles (small).
     - ``decode_time``, which measures every PBCH decode of ``slot_throughput`` with
       eight PBCH decodes
   * - P3
     - At 120 kHz two SSBs of one cell fall in one slot, and with the PBCH fixed at CCE
       0 the second block overwrote the first. An unknown v took eight descriptors, all
       of the small build's, and eight PBCH decodes dispatched before AL4 pushed PDCCH
       decodes past the deadline.
     - medium
     - PBCHs are placed by candidate entries (FIRST_CCE a multiple of 8) in one PBCH
       cell. An 8-bit V_MASK per descriptor gives one pair per hypothesis. PBCH decodes
       are dispatched after every PDCCH list.
     - ``pbch_two_ssb`` (two PBCHs in one block, each decoded with its own v);
       ``pbch_hypotheses`` (V_MASK with all eight bits); ``slot_throughput`` with 192
       (large) or 40 (small) PDCCH decodes and eight PBCH decodes, none aborted;
       ``pbch_deadline`` (a deadline that aborts the PBCH decodes while the PDCCH
       decodes complete)
   * - P4
     - With mode and v in the merge key, two PDCCH descriptors that differed only in an
       unused v field decoded one candidate twice, reported its DCI twice and spent
       classes toward CLASS_BUDGET.
     - medium
     - V_MASK is reserved and ignored for a PDCCH descriptor, whose pairs have v = 0.
       The merge key is mode, cell, FIRST_CCE, AL, A, CINIT and v.
     - ``pbch_mixed`` (a PDCCH candidate shared by descriptors with random V_MASK bits
       gives one decode and one DCI per RNTI); ``pbch_hypotheses`` (identical PBCH
       hypotheses in two descriptors merge into one decode)
   * - P5
     - A noise PBCH decode with a negative metric margin got a reliability figure of 205
       or 255 from the DCI formula, which has no lower clamp, and the metric width was
       open (16 or 20 bits).
     - low
     - The reliability figure and the payload are 0 unless the result is decoded. The
       metric is 20 bits, as in DTX.
     - ``pbch_noise`` (``make test BUILD=large TEST=pbch_noise`` and ``BUILD=small``, the
       generator's 2,000 Gaussian noise PBCH decodes and 160 of all-zero, saturated, all
       +127, all -127 and all -128 cells, all eight hypotheses, no decoded record, every
       record compared with the model); ``pbch_errors`` and
       ``pbch_hypotheses`` (CRC-failed records compared with the model)

Where the tests run
-------------------

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Where it runs
     - Tests and runs named above
   * - CI suites of both builds
     - blind_slot, merge_cinit, tables_rewrite_drain, deadline_mid_decode,
       merge_deadline, merge_sizes, merge_list_full, shared_candidate, ring_full,
       ring_read_ahead, write_error, reset_mid_traffic, decode_time, slot_throughput and
       noise_only_short
   * - CI suite of the large build
     - bler_awgn_short
   * - CI suite of the small build, and the large build's full list (``make test-full
       BUILD=large``)
     - css_uss, punct_sizes, overrun_at_close, coreset_shapes, clipped, commit_races,
       coreset_commit, stream_framing, overrun, reset_mid_traffic_regs, held_verdict and
       held_verdict_high
   * - Unit testbenches in the CI runs of both builds
     - sched and scl_core
   * - Unit testbenches in the small build's CI run, and in ``make test-full`` of both
       builds
     - ratercv, codecfg and crc
   * - CI suites of both builds, for the PBCH rows
     - pbch_basic, pbch_mixed, pbch_errors, pbch_deadline, decode_time and
       slot_throughput; pbch_two_ssb and pbch_hypotheses in the small build, and in the
       large build's full list
   * - Long runs outside CI
     - ``make test BUILD=large TEST=noise_only SHARDS=3`` and ``make test BUILD=large
       TEST=bler_awgn SHARDS=3``; pbch_noise and bler_pbch in both builds, unsharded
   * - Other runs outside CI
     - ``make formal``, ``make synth`` of both builds and ``make synth-unit``

Every test of the CI suites and unit testbenches named above passed in the clean-clone CI
run (``.ci/run``) of revision ebea6f9, which takes the small build's CI suite and its unit
testbenches through ``make coverage BUILD=small`` and the large build's through ``make
test BUILD=large``. On revision e20f7df, which holds the RTL of the PBCH mode and the
ENUM_BUDGET mend of umt_sched, ``make test-full BUILD=small`` passed all 71 runs and
``make test-full BUILD=large`` all 62. ``make coverage BUILD=large`` on revision 3312f7a,
which runs the large build's full list with its CI suite on the RTL of revision a205319
but for one design assertion, passed all 61 runs. ``make synth`` of both builds passed on
revision bd4a82a and ``make formal`` on revision ff179e8, both with the RTL of e20f7df.
The long runs (noise_only, bler_awgn, pbch_noise and bler_pbch) passed on the RTL of
revision a205319. The runs of ``make synth-unit`` were made on earlier trees, as the rows
say.
