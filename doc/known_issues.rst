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
   * - Merging of identical pairs
     - The scheduler decodes every valid pair on its own. The merge index on (global
       first CCE, AL, class), the OR of RNTI masks and the owner per RNTI of the
       architecture's section Scheduler are not built, so a candidate shared by two
       search spaces is decoded twice and reported once per descriptor. The class budget
       is enforced. The formal merge property (``make formal``, task ``umt_sched:merge``)
       fails for this reason.
   * - Slot throughput test
     - No test yet runs a full slot of 192 (large) or 40 (small) N = 512 decodes and
       measures the decode time of every one of them and the slot-start overhead, so the
       slot throughput target is not measured.
   * - Coverage and mutation runs
     - ``make coverage`` and ``make mutants`` do not exist yet.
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
   * - Accuracy (``make test BUILD=large TEST=bler_awgn``)
     - Not run through the block at full length, which takes about 15 hours of
       simulation. The reference model alone places the 1% BLER point within 0.05 dB of
       the floating-point reference at AL2, AL4 and AL8. A short run through the block
       matched the model on every record.
   * - False alarms (``make test BUILD=large TEST=noise_only``)
     - Not run through the block at full length (about 2.5 hours). The reference model
       alone gave no false DCI in 20,061 noise decodes, and 601 decodes through the block
       matched the model on every record.
   * - Timing of the whole block
     - ``make synth`` has not completed on either build, so only the units in the unit
       chapters have timing figures. The write enables of the about 17,000 table flops in
       umt_regs depend on ``slot_tick_i``, which arrives late from its port. That path is
       not yet timed.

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
     - Bounded only. No assertion fails up to depth 20, and the task reached its time
       limit at depth 21. At that depth the scheduler has just begun to dispatch.
   * - Scheduler progress
     - Checked only in simulation of the formal wrapper (400,000 cycles), not proved.

Failing tests
-------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Test
     - Reason
   * - reset_mid_traffic, large build, seed 9
     - The test printed PASSED, then the simulator (Verilator 5.052) ended with a
       segmentation fault while it tore the simulation down, so the run counted as failed.
       The main suspect is the slot sequence killed in the middle of an AXI4-Lite write
       whose two channels ran as forked children. The test now cancels the sequence
       instead of killing it, and the driver drives both write channels from one
       process, so no process with live children is killed. With these changes the test
       passes in the small build (seeds 9 to 11). The large build has not been run with
       them, so the entry stays until the test passes there over several seeds.

Weaknesses
----------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Item
     - Reason
   * - Size of umt_nodes
     - About 345,000 cells per engine before placement, most of it in the proposal logic
       and the penalty sums. The large build has four of them.
   * - umt_codecfg has no abort
     - After an abort the engine waits for umt_codecfg to finish (at most 81 cycles)
       before it takes a new job.
   * - umt_sched is above 600 lines of logic
     - The enumeration is split out, the dispatch and the closing are not.
   * - Sorter latency
     - A selection takes 14 cycles against the architecture's estimate of about 12. The
       decode-time targets are met with it.
