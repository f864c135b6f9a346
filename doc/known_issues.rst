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
   * - Mutation runs
     - ``make mutants`` runs the planted faults of the verification chapter (section
       Mutants), where the result of every fault is listed. Every one of the 38 rows has a
       result on the RTL of this revision: 35 kills, m42 proved equivalent by eqy, and two
       survivors waived as equivalent by argument (m01, m32), on which eqy did not
       finish. The 32 rows of the first six draws other than m10 and m17 ran as one
       ``make mutants`` in 39 minutes on two cores of a shared machine. The whole table
       has not run as one ``make mutants``. Eight top-level rows killed by a check of
       their test (m02, m11, m15, m16, m19, m27, m28, m40) ran only with the top-level
       testbench from before a failed assertion ended the test in its FAILED line. CI runs
       a reduced set, the first killed row of each unit testbench, because every fault
       needs its own testbench build.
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
   * - Coverage (``make coverage BUILD=small``)
     - Measured in the small build only: lines 98.2% and branches 97.0% of ``rtl/``, and
       all 67 cover points of the test plan hit, with the CI suite and the seven unit
       testbenches of that revision (verification chapter, section Coverage). The large
       build's coverage has not been run. ``make coverage`` is not part of CI, because
       its instrumented builds and runs took 2,832 s of wall time on two cores, which
       the two-core CI budget cannot hold beside the plain suites.
   * - CI time
     - Two cores met, eight cores not measured on this revision. Clean-clone runs of
       ``.ci/run`` with an empty HOME restricted to two cores (``taskset -c 0,1``, every
       other process kept on the other four cores) passed in 3,311 s (55 minutes) before
       the last testbench changes and in 4,064 s (68 minutes) after them, the second while
       another ``.ci/run`` held the other four cores. The machine has six cores, so no
       eight-core run was possible. The best figure is a clean-clone run on four cores
       (``taskset -c 2-5``), which passed in 3,275 s (55 minutes) beside the second
       two-core run. On eight cores ``.ci/run`` opens four lanes of two jobs, the same two
       jobs that the large build's suite, its longest step, gets on four cores, so the
       eight-core time may not be much shorter than that and whether it stays under 45
       minutes is open. The previous revision, without the screen and crc testbenches
       and with two corner tests fewer in the large suite, passed CI on eight cores in
       2,346 s.
   * - Timing of the whole block
     - Missed: ``make synth`` has not completed on either build after four attempts on
       the small build. The first was killed under machine load, the second was still in
       technology mapping after about 1.5 hours, the third was killed when the machine ran
       out of memory, and the fourth, on the RTL from before the step pipeline and the
       registered read index, had mapped every unit but umt_scl_pe with abc after 2 hours
       50 minutes and was stopped there. The large build, about four times the small one,
       has not been started. So no per-unit cell count, flop count or worst path of the
       block exists, and no path has been fixed from a block timing report. Synthesized
       alone (small build), umt_codecfg, umt_crc, umt_screen, umt_llr_in, umt_ratercv,
       umt_nodes (+156 ps), umt_pm_sort (+384 ps), umt_out (+108 ps) and umt_psum
       (+276 ps) meet 1.74 ns, each by ``make synth-unit UNIT=<unit> BUILD=small``.
       The umt_scl_pe step path now takes a read stage and a calc stage, but
       ``make synth-unit UNIT=umt_scl_core BUILD=small`` was stopped in technology mapping
       after 75 minutes on the shared machine, so the SCL core has no timing figure and
       whether the two stages meet 1.74 ns is open. The path from ``slot_tick_i``, now
       registered at the port, to the write enables of the about 17,000 table flops in
       umt_regs has not been timed either.

Formal
------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Property
     - Status
   * - Sorter survivors are the L smallest and distinct
     - Proved stage by stage only, and two stage proofs are undecided. merge_second and
       merge_last pass. merge_first reached its time limit of 2,400 s again when run alone
       on one core (144 s of Yosys, then abc bmc3 in step 5 for the rest), and a
       level-by-level form of it was stopped after 7 minutes without finishing its first
       checked step. order was not decided either: alone on one core, abc bmc3 and, in a
       copy of the task, smtbmc with yices each reached the time limit of 2,400 s in the
       first checked step (step 3). So the first merge layer and the add and
       reorder stage rest on the simulation and on the pm_sort unit test. The end-to-end
       properties are composed from the stages by argument, because umt_pm_sort takes no
       list size or metric width parameter and an end-to-end BMC at list 8 with 16-bit
       metrics did not finish. The order stage is checked on narrowed metrics only.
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
     - The cover task passes close to its time limit. Run alone on one core it reached all
       five covers in 1,039 s against its limit of 1,200 s, end_with_abort (a SLOT_END with
       both a verdict and an ABORT record) last at step 27. On a machine at a load of 20
       to 30 it reached the limit with end_with_abort unreached.
   * - make formal run time
     - Not measured in full. The six scheduler tasks and the three scheduler simulations
       took 1,885 s one at a time on one core. merge_first and order each run to their
       time limit of 2,400 s, and the sorter tasks and simulation were not run together
       with the rest, so the whole target has not been timed. An earlier
       ``make formal JOBS=2`` ran for one hour on a machine at a load of 20 to 30 and had
       finished five of its eleven tasks, against the 20 minutes aimed for. make formal is
       not part of CI.

Failing tests
-------------

No test is known to fail, so ``dv/tests/known_failures.txt`` is empty. The tests that
were listed here last (reset_mid_traffic, merge_deadline, deadline_in_enum and
ring_read_ahead in the large build, and deadline_in_enum, ring_read_ahead and
reset_mid_traffic_regs in the small build) pass. deadline_mid_decode failed in the large
build in the final clean-clone run of ``.ci/run``, because its earliest deadlines,
placed about as many cycles after the start as the slot has pairs, fell inside the
enumeration that the specification now ends in cycle T + W + 3, where the block raises
ENUM_DEADLINE. The test now takes those offsets from the end of enumeration that the
specification gives and passes in both builds (seed 41), run alone after that clean-clone
run. The tests outside the CI suites (``dv/tests/full_<build>.txt``) have not been run on
this revision.

Weaknesses
----------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Item
     - Reason
   * - Simulator crashes on class queues
     - Verilator 5.052 crashed on five testbench patterns: a slot handle freed while a
       mailbox still held it, a local queue of slot handles destroyed a second time when
       its task returned after a forked process had used it, a foreach loop that read its
       index and queue entries after the body had waited, and member or static queues of
       class handles destroyed at the end of the run (exit code 139 after the TEST line,
       seen in decode_time, reset_mid_traffic and every bler_awgn shard). The testbench
       holds every issued slot to the end of the run, keeps the queues, flags and indices
       of the second and third pattern in class members, and ends the run from a final
       block through a DPI-C call that prints the simulator's summary and exits without
       tearing the model down. The coverage build keeps the normal teardown, because it
       writes its coverage file there. The cause inside Verilator has not been isolated.
   * - Scheduler and CORESET arms no test reaches
     - Five reachable branch arms that ``make coverage BUILD=small`` did not hit are
       driven by no test. An overrun in the cycle in which the previous slot's SLOT_END
       is queued and the hold of the enumeration walker and its two stages while the
       SKIP record queue is full are never driven. A CORESET DURATION of 0 is never written. The
       interface specification gives DURATION as 1 to 3 and does not say what 0 does,
       and the RTL reads it as one symbol. The behaviour of these arms rests on reading
       the RTL.
   * - Sorter latency
     - A selection takes 14 cycles against the architecture's estimate of about 12. The
       decode-time targets are met with it.
