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
     - ``make coverage`` does not exist yet. ``make mutants`` runs the planted faults of
       the verification chapter (section Mutants), where the result of every fault is
       listed. The thirteen faults that a top-level test judges have not been run
       yet, nor the three scheduler faults, because the scheduler unit test fails on the
       unchanged RTL (small build, seed 1). Fault m24 survived and is not yet proved
       equivalent. CI runs a reduced set,
       one fault per unit testbench, because every fault needs its own testbench build.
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
     - The test prints PASSED, then the simulator (Verilator 5.052) ends with a
       segmentation fault while it tears the simulation down, so the run counts as failed.
       The cause lies in the simulator's shutdown of the testbench's background processes
       and has not been isolated.
   * - enum_budget, both builds
     - A slot with exactly 2 x NUM_CAND (candidate, size) pairs is closed with the
       ENUM_BUDGET flag in its SLOT_END and sets the ENUM_BUDGET error, although every
       pair was enumerated (PAIRS is 2 x NUM_CAND). The interface specification gives the
       flag and the error only to a slot with more pairs than that. A slot with one pair
       more is handled as specified.
   * - deadline_in_enum, both builds
     - A deadline that arrives while the slot's pairs are still being enumerated closes
       the slot with a SLOT_END that counts no pair, no decode and no abort, and the
       slot's pairs get no SKIP or ABORT record. The interface specification does not
       give this case a separate outcome, so the test expects every pair to be accounted
       for by an ABORT record of stage 0, as for a decode never dispatched.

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
   * - Read index ahead of the write index
     - The interface specification (section Ring) counts a read index ahead of the write
       index as a firmware error after which nothing is issued. umt_out stops only when
       the read index is more than one ring size behind the issue index, so a read index
       between the write and issue indices lets it go on issuing. Found by reading the
       RTL, not by a test.
   * - Overlapping cells in the merge index
     - Firmware must keep cells apart. When two cells overlap, a pair can find its merge
       index entry held by a decode of the other cell. It is then decoded on its own and
       takes the entry over, so a later pair of the first cell with the same merge key is
       decoded a second time. Two cells are never merged.
   * - Sorter latency
     - A selection takes 14 cycles against the architecture's estimate of about 12. The
       decode-time targets are met with it.
