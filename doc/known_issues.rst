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
       listed. The thirteen faults that a top-level test judges and the scheduler fault
       m30 have not been run yet, so the table holds 30 rows with 16 results. The two
       waivers are equivalence arguments (m01, m32) that eqy has not proved. CI runs a
       reduced set, one fault per unit testbench, because every fault needs its own
       testbench build.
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
   * - Timing of the whole block
     - ``make synth`` has not completed on either build (see the synthesis chapter), so
       only the units in the unit chapters have timing figures, and no path of the block
       has been fixed from a timing report. ``slot_tick_i`` is now registered at the port,
       so the write enables of the about 17,000 table flops in umt_regs start at a flop.
       That path, the umt_scl_pe step path (crossbar read, f or g and the stage write in
       one cycle) and the per-unit cell counts have not been measured. Synthesized alone
       (small build), umt_codecfg, umt_crc, umt_screen, umt_llr_in and umt_ratercv meet 1.74 ns, and
       umt_out misses by 104 ps on the path from its ``ring_rd_idx_i`` port to the write
       FIFO count under the 600 ps port delay. That port is driven by a umt_regs flop in
       the block, where the path has not been timed. umt_psum alone misses by 165 ps on
       its combinational decision read (``rd_stage_i`` to ``rd_beta_o``), which in the
       block is part of the untimed umt_scl_pe step path.

Formal
------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Property
     - Status
   * - Sorter survivors are the L smallest and distinct
     - Proved stage by stage only, and two stage proofs are undecided. merge_second and
       merge_last pass. merge_first reached its time limit of 2,400 s in
       ``make formal JOBS=2`` in step 5, and order was not decided after 15 minutes of abc
       bmc3, so the first merge layer and the add and reorder stage rest on the simulation
       and on the pm_sort unit test. The end-to-end properties are composed from the
       stages by argument, because umt_pm_sort takes no list size or metric width parameter
       and an end-to-end BMC at list 8 with 16-bit metrics did not finish. The order stage
       is checked on narrowed metrics only.
   * - Scheduler safety
     - Bounded only, at depth 25 on 2 descriptors, 4 candidates, 4 decodes, 32 CCEs and 2
       classes. That covers the first jobs of a slot (step 16) and their reports but no
       SLOT_END after a deadline, which rests on the simulation of the wrapper.
   * - Scheduler progress
     - Bounded only, at depth 44, which checks the bound for slots closed by a tick up to
       step 19. Longer slots rest on the simulation.
   * - Scheduler merging, whole scheduler
     - Bounded only, at depth 18, which checks the first job of a slot and no later one.
       Later jobs rest on the simulation.
   * - Scheduler merging, merge stage alone
     - Bounded only, at depth 8, which checks the pairs taken in the first five steps.
   * - Scheduler covers
     - The cover task reaches its time limit of 1,200 s. Four of its five covers are
       reached by step 19, and end_with_abort (a SLOT_END with both a verdict and an ABORT
       record) is not.
   * - make formal run time
     - Not measured in full. ``make formal JOBS=2`` ran for one hour on a machine at a load
       of 20 to 30 and had finished five of its eleven tasks, against the 20 minutes aimed
       for. Yosys alone takes up to 25 minutes per sorter stage task under that load. make
       formal is not part of CI.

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
     - The interface specification (section Scheduling) now stops the enumeration at a
       deadline that comes before its end: the pairs enumerated keep their outcome (every
       decode of the slot is aborted at stage 0), the rest get no record, and SLOT_END
       and ERR_STATUS carry ENUM_DEADLINE. The block does this, but the test and the
       reference model still expect an ABORT record for every pair of the slot, so the
       test fails at the first deadline (one cycle after the start). The case needs two
       ticks closer together than the enumeration of the slot, or the enumeration held
       back by a full SKIP store.
   * - merge_deadline, both builds
     - The test expects a SLOT_END for each of its four slots, but the firmware hold
       during the last slot's period keeps the second slot writing its ABORT records at
       the last slot's tick. The interface specification (section Record order) makes
       the last slot an overrun, with no records and the overrun counted in the second
       slot's SLOT_END, and the block does exactly that in the small build with seeds 44
       to 48. The scoreboard's model expects no overrun there and the test reports the
       last slot as never closed. Register reads added after the drain, on a copy of the
       testbench, found the block idle (TABLE_STATUS busy 0, OVERRUN_COUNT 1, the ring
       empty), so the block does not hang. The run also ends with a simulator segmentation fault after its TEST line.
       The large build has not been run.

Weaknesses
----------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Item
     - Reason
   * - Read index ahead of the write index
     - The interface specification (section Ring) counts a read index ahead of the write
       index as a firmware error after which nothing is issued. umt_out stops only when
       the read index is more than one ring size behind the issue index, so a read index
       between the write and issue indices lets it go on issuing. Found by reading the
       RTL, not by a test.
   * - Overlapping cells in the merge index
     - Firmware must keep cells apart. When two cells overlap, a pair can find its merge
       index entry held by a decode of the other cell. It is then decoded on its own and
       the entry stays with the first cell, so each later pair of the second cell with the
       same merge key is decoded again instead of merged. Two cells are never merged.
       Found by reading the RTL. No test has overlapping cells.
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
