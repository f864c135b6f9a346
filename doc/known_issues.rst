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
     - The test prints PASSED, then the simulator (Verilator 5.052) ends with a
       segmentation fault while it tears the simulation down, so the run counts as failed.
       The cause lies in the simulator's shutdown of the testbench's background processes
       and has not been isolated.
   * - blind_slot, small build, seed 11
     - The scheduler merges identical pairs, but the reference model does not merge them
       yet (its merging switch is off). Slots with identical pairs then count fewer
       decodes than the model, and SLOT_END disagrees. The DCI records agree (47 of 48
       sent DCIs found, as before merging). Other tests whose slots hold identical pairs
       will fail the same way until the model merges. With the model's merging switched
       on and MERGED counted in its SLOT_END, blind_slot (seed 11), css_uss (seed 6),
       overrun (seed 27) and ring_full (seed 25) pass in the small build.
   * - Scheduler unit testbench (sched), small and large builds, seed 1
     - The testbench's reference does not merge pairs and expects a zero descriptor mask
       in every job, so it disagrees on jobs, ABORT records and SLOT_END counts wherever
       the scheduler merges or fills in the descriptor mask.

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
   * - Overlapping cells in the merge index
     - Firmware must keep cells apart. When two cells overlap, a pair can find its merge
       index entry held by a decode of the other cell. It is then decoded on its own and
       takes the entry over, so a later pair of the first cell with the same merge key is
       decoded a second time. Two cells are never merged.
   * - Sorter latency
     - A selection takes 14 cycles against the architecture's estimate of about 12. The
       decode-time targets are met with it.
