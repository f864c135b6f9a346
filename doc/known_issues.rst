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
   * - Layout
     - @LAYOUT@
   * - Gate-level checks
     - @GATE@

Targets not met or not measured in full
---------------------------------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Target
     - Status
   * - Slack of 150 ps on every path at 1.74 ns
     - Missed in both builds, with no failing endpoint. In ``make synth BUILD=small`` one
       path has less: ``slot_tick_q`` to the engine's ``abort_i`` at +117.6 ps, which ends
       at the setup check of the engine's timing model (synthesis chapter, section
       Worst paths). Before placement the engine's abort input drives the job registers
       of every stage through one unbuffered net. In ``make synth BUILD=large``, run on the
       RTL before the partial-sum, sorter and register-table splits, 1,763 register paths
       have less than 150 ps: the same abort path at +51.4 ps, and the path from the
       umt_scl_ctrl node register into the umt_psum left partial sums and info bits at
       +116.5 ps with a logic depth of 35. The second path is +287.6 ps in the small build
       after the umt_psum split. @LARGE2@ No RTL change was made for
       these paths in this revision. The abort path needs either a registered abort per
       engine stage, which moves the abort by one cycle against the interface
       specification's deadline rule, or a check after placement with the abort net
       buffered.
   * - Unit port paths synthesized alone
     - ``make synth-unit UNIT=umt_scl_pe_chan BUILD=small`` has +102 ps from
       ``n_log2_i`` to ``read_b_o``, and ``make synth-unit UNIT=umt_regs_tables
       BUILD=large`` -91.7 ps from ``rd_index_i`` to ``rd_data_o``. Both paths run
       between two ports of the unit, which a run alone constrains with 600 ps at each
       end. In the block they run between registers of the parent, and the block runs
       above show no such path under 150 ps. They matter for the unit-by-unit layout,
       which constrains each unit's ports the same way.
   * - Coverage of the large build
     - Not measured. ``make coverage BUILD=large`` was started once on an earlier tree
       and stopped after 75 minutes, when it had finished 4 of its 32 runs under a machine
       load of 20 to 30, to free the cores for CI. The small build is measured in CI
       (verification chapter, section Coverage).
   * - CI time
     - @CITIME@

Formal
------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Property
     - Status
   * - Sorter survivors are the L smallest and distinct
     - Proved end to end at list 2 (k-induction, length 7) and list 4 (bounded check
       from any state, depth 10, complete by the argument in the formal chapter), with
       6-bit metrics. The list-8 instance with 16-bit metrics is not proved. Two bounded
       checks at list 8, with 4-bit and 2-bit metrics, each reached their 2,400 s limit
       in step 15, the first checked step. That instance rests on the list-8 wrapper
       simulation and the pm_sort unit test.
   * - Scheduler safety
     - Five properties are proved by abc pdr (no dispatch at a tick, one offer, dispatch
       in range, record type, record order). The other six are bounded at depth 28 on
       the reduced instance, which covers one slot through a deadline abort, its ABORT
       record and SLOT_END and the next slot's first dispatch (steps 1 to 26). A slot
       whose job completes is checked through its SLOT_END only. Larger sizes and longer
       slots rest on the simulation.
   * - Scheduler progress
     - Bounded at depth 44 with ``END_BOUND`` 24. This checks slots whose deadline tick
       comes by step 17, after their first dispatch. Longer slots rest on the simulation.
   * - Scheduler merging over a whole slot
     - Undecided after two attempts: abc bmc3 and smtbmc with bitwuzla at depth 32 were
       each stopped in step 19, where solver time grew about fourfold per step. The best
       result is bounded at depth 19, the first job of the first slot. Later jobs and the
       next slot rest on the merge simulation and the merge stage task (bounded at depth
       8).
   * - CRC match
     - Whether a DCI record is written only on a CRC match is decided in the engine,
       which the scheduler wrapper models, so the scheduler proofs do not check it. It
       rests on the simulation against the model.
   * - make formal run time
     - ``make formal FORMAL_JOBS=2`` passed in 1,386 s on this revision, beside CI and
       two synthesis runs, so it stays outside CI. CI runs ``make formal-ci``.

Failing tests
-------------

No test is known to fail, so ``dv/tests/known_failures.txt`` is empty. cell_overlap
was listed there while the overlapping-cells rule had a model and test but no RTL, and
passes in both builds with it. The tests outside the CI suites
(``dv/tests/full_<build>.txt``) have not been run on this revision.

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
       tearing the model down. The coverage build writes its coverage file from a final
       block of its coverage module and then exits the same way. The cause inside
       Verilator has not been isolated.
   * - Hold of the enumeration walker
     - skip_store_full fills the SKIP record store to its two-slot limit behind a
       stalled write port, but no pair was seen held. By the scheduler chapter the store
       reaches its stall level only after the last pair has left the walker, so the
       walker's hold and the hold of its two stages may be unreachable. The overrun in
       the closing cycle and a DURATION of 0 are tested by overrun_at_close and
       coreset_duration0.
   * - Gate-level mismatch with the umt_codecfg netlist
     - ``make gate-test BUILD=small GATE_UNITS="umt_screen umt_codecfg"``, with the
       synthesized netlists of those two units and the rest in RTL, failed merge_sizes
       at cycle 31,088 on the SCL core assertion info_count_is_k (the frozen mask and K
       of umt_codecfg disagree). The same test passes on the RTL. Whether the netlist or
       the simulation of the cell models is at fault has not been found.
   * - Hold at unit ports
     - Every registered input of a unit laid out alone needs hold buffers behind the
       clock tree, because the block's minimum input delay is 50 ps (umt_screen: 2,872
       buffers, 13.6% more area). The buffer limit of hold repair was raised for the
       unit runs. The port delays were not changed.
   * - Sorter latency
     - A selection takes 14 cycles against the architecture's estimate of about 12. The
       decode-time targets are met with it.
