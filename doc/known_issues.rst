Known issues
============

Each entry is a feature not yet built, a missed or unmeasured target, a failing test or a
weakness found by reasoning, with its reason. Tests listed here still run, and their
failure is reported apart from the others.

Features not yet built
----------------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Item
     - Reason
   * - Coverage and mutation runs
     - ``make coverage`` does not exist yet. ``make mutants`` runs the planted faults of
       the verification chapter (section Mutants), where the result of every fault is
       listed. The table holds 34 rows, 17 of them control. Nine rows have not been run
       (the top-level rows m10, m16, m17, m18, m19, m27, m28, m38 and m40), because
       each needs a testbench build of 2 to 60 minutes on a shared machine, depending on
       its load, so 25 rows have results: 23 kills and two waivers. The two survivors
       (m01, m32) are waived as equivalent by argument, because eqy did not finish on
       either. The whole table has never run as one ``make mutants``, so its
       wall time is not measured. CI runs a reduced set, one fault per unit testbench,
       because every fault needs its own testbench build.
   * - Layout
     - ``make pnr BUILD=small`` has not been run on the block, and the gate-level check of
       the synthesized netlist from X has not been run.

Targets not measured in full
----------------------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Target
     - Status
   * - Accuracy (``make test BUILD=large TEST=bler_awgn SHARDS=5``)
     - Not measured in full. In the one full-length run, three of the five shards ended
       in a Verilator 5.052 segmentation fault (in the testbench's slot mailbox, the same
       place as the decode_time crash under Weaknesses), so the run failed. The two
       shards that finished (763 s wall time) matched the model on every record. Merged
       alone, they give 800 to 848 frames per point, short of the 2,000 required, and 1%
       points 0.08 dB behind the reference at AL2 and AL4 and 0.08 dB ahead of it at AL8.
       The reference model alone places the 1% BLER point within 0.05 dB of the
       floating-point reference at AL2, AL4 and AL8.
   * - CI time on a two-core machine
     - Not measured. A clean-clone run of ``.ci/run`` on eight cores took 44 minutes, with
       the large suite the longest step. In that run every test passed apart from the
       known failures, and the mutant step failed on rows whose lines the node redesign
       had removed, which have since left the table (``make mutants MUTANT_SET=ci`` then
       passed on its own). The two-core time has not been measured with ``taskset``, so the
       split between the CI suite and ``make test-full`` rests on per-test wall times
       only.
   * - Decode time and slot throughput, large build
     - Not measured since the SCL core step pipeline was added, because the large
       testbench could not be built on the shared machine. The pipeline adds one cycle
       per selection, which the small build confirms (1,214 to 1,248 cycles worst,
       ``make test BUILD=small TEST=decode_time``). Before it the large build gave 1,194
       cycles worst (``make test BUILD=large TEST=decode_time``), so about 1,228 cycles
       are expected against the target of 1,400. The SCL core unit testbench of the large
       build has not been run either.
   * - Timing of the whole block
     - ``make synth`` has not completed on either build (see the synthesis chapter), so
       only the units in the unit chapters have timing figures, and no path of the block
       has been fixed from a timing report. ``slot_tick_i`` is now registered at the port,
       so the write enables of the about 17,000 table flops in umt_regs start at a flop.
       That path and the per-unit cell counts of the block have not been measured.
       Synthesized alone (small build), umt_codecfg, umt_crc, umt_screen, umt_llr_in,
       umt_ratercv, umt_out (+108 ps, ``make synth-unit UNIT=umt_out BUILD=small``) and
       umt_psum (+276 ps, ``make synth-unit UNIT=umt_psum BUILD=small``) meet 1.74 ns.
       The umt_scl_pe step path (crossbar read, f or g and the stage write) now takes a
       read stage and a calc stage, but ``make synth-unit UNIT=umt_scl_core BUILD=small``
       was stopped in technology mapping after 75 minutes on the shared machine, so the
       SCL core, and with it the step path, has no timing figure. Whether the two stages
       meet 1.74 ns is therefore open.

Formal
------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Property
     - Status
   * - Sorter survivors are the L smallest and distinct
     - Undecided. Every end-to-end sorter task reached its time limit at the first cycle
       with valid survivors. Only the add and reorder stage passes (bounded, depth 4). The
       property rests on the pm_sort unit test and the assertions in the design.
   * - Scheduler safety
     - Bounded only. No assertion fails up to depth 16 of the merged design, and the task
       reached its time limit at depth 17, before the first job of a slot.
   * - Scheduler progress
     - Bounded only, at depth 16 of the merged design, which is far short of its bound
       of 64 cycles after a tick. Progress rests on the simulation of the formal wrapper.
   * - Scheduler merging, whole scheduler
     - Undecided. The merge task reached its time limit at depth 17, and the first job
       of a slot is offered at about step 27, so no job has been checked by the tool.
   * - Scheduler merging, merge stage alone
     - Bounded only, at depth 5 of the merge stage wrapper: the pairs taken in the first
       three steps are checked, which includes a pair that hits the decode created by the pair just before it. Longer sequences
       rest on the simulation of the wrapper.

Failing tests
-------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Test
     - Reason
   * - reset_mid_traffic, large build, seed 9
     - The simulator (Verilator 5.052) ends with a segmentation fault and the log has no
       TEST line. The slot sequence is now cancelled rather than killed at the reset, and
       the AXI4-Lite driver drives both write channels from one process, which made the
       test pass in the small build (seeds 9 to 11) but not in the large build. The cause
       has not been isolated.
   * - reset_mid_traffic_regs, small build, seed 29
     - The scoreboard sees a SLOT_END of slot 0 with the NO_TABLES flag for a slot that
       the test did not issue, after a reset in the middle of a record burst. Seed 30 and
       the large build with seed 29 pass. The failure appeared when ``slot_tick_i`` was
       registered at the port, which moves the cycle from which a tick sees a register
       write, and it has not been traced to the test's slot bookkeeping or the design.
   * - deadline_in_enum, both builds
     - A deadline that arrives while the slot's pairs are still being enumerated closes
       the slot with a SLOT_END that counts no pair, no decode and no abort, and the
       slot's pairs get no SKIP or ABORT record. The interface specification does not
       give this case a separate outcome, so the test expects every pair to be accounted
       for by an ABORT record of stage 0, as for a decode never dispatched. The case needs
       two ticks closer together than the enumeration of the slot (up to 2 x NUM_CAND
       cycles), which the specification's slot spacing of 71,875 cycles never gives.
   * - merge_deadline, both builds
     - The simulator (Verilator 5.052) ends with a segmentation fault before the test's
       verdict, in the small build and in the large build. Holding the slot list in the
       class and running the slots without a forked process did not change it. In a
       probe on a copy of the testbench that held every issued slot to the end of the
       run, the small build reached a verdict (seed 44): the fourth slot never closed.
       Whether that is a scheduler hang under the deadline with merged decodes and a full
       ring, or an expectation of the test, has not been traced, so it is listed as a
       possible hang of the block.

Weaknesses
----------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Item
     - Reason
   * - Overlapping cells in the merge index
     - Firmware must keep cells apart. When two cells overlap, a pair can find its merge
       index entry held by a decode of the other cell. It is then decoded on its own and
       takes the entry over, so a later pair of the first cell with the same merge key is
       decoded a second time. Two cells are never merged.
   * - Simulator crashes on class queues
     - Verilator 5.052 crashed when a task that had suspended returned and freed a local
       queue of slot handles, and when decode_time ran the throughput slot after its
       isolated cases. The testbench avoids both patterns (blind_slot builds its slots in
       a function and runs them in a task that takes them as an argument, and the full-slot
       decode times are taken by slot_throughput alone), and the crashes listed under
       failing tests may have the same cause.
   * - Sorter latency
     - A selection takes 14 cycles against the architecture's estimate of about 12. The
       decode-time targets are met with it.
