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
   * - Slot throughput (``make test BUILD=large TEST=slot_throughput``, and small)
     - Not measured. The test and its suite entries are built from the specification's
       figures (192 and 40 decodes of N = 512, A = 140 within 71,875 cycles) and have been
       verilated, but the testbench has not yet been simulated with them, so neither the
       last-verdict cycle nor the slot-start overhead has a figure.
   * - Decode time in a full slot (``make test TEST=decode_time``)
     - Not measured. decode_time now also times every decode of the throughput slot, and
       that part has not yet been simulated. The figures of isolated decodes stand.
   * - Accuracy (``make test BUILD=large TEST=bler_awgn SHARDS=4``)
     - Not run through the block at full length, and the wall time of a sharded run with
       early ticks has not been measured. The reference model alone places the 1% BLER
       point within 0.05 dB of the floating-point reference at AL2, AL4 and AL8. A short
       run through the block matched the model on every record. The suite's
       bler_awgn_short has not yet been simulated.
   * - False alarms (``make test BUILD=large TEST=noise_only SHARDS=4``)
     - Not run through the block at full length, and the wall time of a sharded run has
       not been measured. The reference model alone gave no false DCI in 20,061 noise
       decodes, and 601 decodes through the block matched the model on every record. The
       suites' noise_only_short has not yet been simulated.
   * - Decode time through the block, large build
     - ``make test BUILD=large TEST=decode_time`` has not been run since the node unit
       was shared by the paths. The SCL core unit testbench gives 1,154 cycles from the
       first channel write to done (about 1,209 with the verdict) against 1,400.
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
     - The test printed PASSED, then the simulator (Verilator 5.052) ended with a
       segmentation fault while it tore the simulation down, so the run counted as failed.
       The main suspect is the slot sequence killed in the middle of an AXI4-Lite write
       whose two channels ran as forked children. The test now cancels the sequence
       instead of killing it, and the driver drives both write channels from one
       process, so no process with live children is killed. With these changes the test
       passes in the small build (seeds 9 to 11). The large build has not been run with
       them, so the entry stays until the test passes there over several seeds.
   * - deadline_in_enum, both builds
     - A deadline that arrives while the slot's pairs are still being enumerated closes
       the slot with a SLOT_END that counts no pair, no decode and no abort, and the
       slot's pairs get no SKIP or ABORT record. The interface specification does not
       give this case a separate outcome, so the test expects every pair to be accounted
       for by an ABORT record of stage 0, as for a decode never dispatched. The case needs
       two ticks closer together than the enumeration of the slot (up to 2 x NUM_CAND
       cycles), which the specification's slot spacing of 71,875 cycles never gives.
   * - merge_deadline, both builds
     - In the small build (seed 44) the simulator (Verilator 5.052) ends with a
       segmentation fault within seconds, in the copy of the test's slot list that it
       passes to its record check after the drain. Holding the list in the class and
       running the slots without a forked process did not change it, and the cause has
       not been isolated, so the test gives no verdict on the block. It has not been run
       in the large build.

Weaknesses
----------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Item
     - Reason
   * - Merge tests in the large build
     - shared_candidate, merge_cinit, merge_sizes, merge_deadline and merge_list_full,
       and blind_slot with the regenerated cases, have not yet been run in the large
       build.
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
