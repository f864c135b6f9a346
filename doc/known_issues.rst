Known issues
============

Each entry is a feature not yet built, a missed or unmeasured target, a failing test or a
weakness found by reasoning, with its reason. Tests listed here still run, and their
failure is reported apart from the others. A release carries no known data corruption or
hang, so every entry also says why it is neither.

The figures below were measured on the pre-release RTL, before the layout fixes of
umt_scl_core_beta and umt_regs_tables, or on the earlier trees that the entries name. None
was measured on the release revision.

Features not yet built
----------------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Item
     - Reason
   * - Layout
     - ``make pnr BUILD=small`` has laid out eleven units of its list (layout chapter,
       section Results), so ``make pnr`` over the whole list still fails. Nine pass,
       routed with no DRC violation and no negative slack at either corner: umt_screen,
       umt_out, umt_scl_ctrl, umt_engine_verdict, umt_pm_sort_merge,
       umt_pm_sort_merge_normalize, umt_psum_group, umt_regs_desc and umt_regs_cand.
       umt_scl_ctrl passes in its fourth run, after the controller registered the node
       class. umt_regs_tables fails setup at WC by -15.5 ps in its first run (below),
       and umt_scl_core_beta by -1.4 ps (TNS -1.6 ps) in its first run, on two paths
       from ``read_parent_i`` to ``read_beta_o`` between two ports, which have +201.4 ps
       in its synthesis alone. umt_codecfg was stopped in detailed route after 2 h 20 min
       with 1,752 router violations left at 10 GB, and umt_llr_in was killed for memory
       in detailed route at 10.5 GB, both in their first runs with the earlier pin
       placement. umt_codecfg's entry now carries the settings of the layout chapter's
       section Settings per run, tried up to global route only. umt_llr_in misses after
       two runs (below). The glue of umt_pm_sort was killed for memory in detailed route
       at 13.7 GB in its first run (37 cells and 8,514 pins at 0.18% utilization). The
       glue of the PE array runs at four path slices (layout chapter, section Glue
       runs). umt_scl_pe_chan, which has not run, has +102 ps from ``n_log2_i`` to
       ``read_b_o`` between two ports in ``make synth-unit UNIT=umt_scl_pe_chan
       BUILD=small`` (SCL core chapter), less than the 150 ps margin. The other entries
       have no run with figures, for lack of machine time. The misses are in the timing
       and routing of unit runs, whose ports are constrained with 600 ps at each end,
       while whole-block synthesis has no register path under 150 ps. They change no
       logic, so they are neither a data corruption nor a hang of the design, and the
       release needs ``make pnr`` to pass before a layout is handed over.
   * - Layout of umt_llr_in
     - Misses after two runs. The first was killed for memory in detailed route at
       10.5 GB. The second, on a die of 65% utilization with the eight RAM macros in
       facing pairs, had -32.8 ps of setup slack at WC after the repair that follows
       global route, on input paths that carry hold buffers, and left 5,203 router
       violations after its first detailed-route pass (45 minutes, 10.3 GB), when it was
       stopped. Best figures: -32.8 ps after global route and 5,203 violations after one
       pass. The inputs' hold buffers come from the 50 ps minimum input delay of every
       unit run (weakness Hold at unit ports). Like the other layout entries, this is a
       physical sign-off item and neither a data corruption nor a hang.
   * - Layout of umt_regs_tables
     - Routed with no DRC violation and hold met, but setup at WC fails by -15.5 ps (TNS
       -137.1 ps) on paths from ``rd_index_i`` to ``rd_data_o``, which run between two
       ports of the glue run and get about 540 ps between the port delays. ``make
       synth-unit UNIT=umt_regs_tables BUILD=large`` gives the same path -91.7 ps. In the
       block they run from the address register of the AXI4-Lite slave to its read data
       register, and whole-block synthesis passes. A fix would register the decoded read
       window inside umt_regs_tables, loaded with the address register. The decode of the
       AR address would then sit between a port of umt_regs and the pins of the cut-out
       tables, which the umt_regs glue run would have to meet in its turn. Not run again.
       The path is a register read of firmware, and the miss is one of unit-run timing,
       so it is neither a data corruption nor a hang of the design.

Targets not met or not measured in full
---------------------------------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Target
     - Status
   * - Coverage of the large build
     - Measured once, not met in full. ``make coverage BUILD=large`` ran on the revision
       before the last SCL core and scheduler timing changes (which moved no coverage
       exclusion) in 2 h 1 min with two jobs: lines 97.2% (3,525 of 3,628), branches
       95.4% (1,338 of 1,402), 112 of 116 test plan cover points and 20 of 25 design
       cover points, with 40 of its 41 runs passing. bler_awgn_short failed because the
       target did not build the frames of that test, so its coverage is not in the
       figures. The target now builds them, which was not run again. The four test plan
       points that were not hit (cover_axil_read_error, cover_reset_slot_closing,
       cover_reset_stream_beat and cover_stream_stall) are hit in the small build, whose
       CI suite then held ten tests that the large suite did not run (regs_access,
       reset_mid_traffic_regs and stream_framing among them, eleven with
       early_close_tick now), so the target fails on them. The small build meets its
       target in CI (verification chapter, section Coverage). This is a gap in the
       measurement, not a fault: bler_awgn_short passes in the large build's CI suite,
       and the logic behind the four points is the same in both builds, so it is neither
       a data corruption nor a hang.
   * - CI time
     - Missed. The requirements aim CI at half an hour once every unit runs at the top
       level. A clean clone of the pre-release RTL and testbench with an empty HOME passed
       ``.ci/run`` on eight cores in 4,104 s (68 minutes, 95 tests), while the machine
       also ran two layout runs, ``make coverage BUILD=large`` and other builds, which
       also misses the 45 minutes that the verification chapter gives for eight cores.
       Two cores were not measured on that tree. The last two-core measurement, 4,064 s,
       was made before the coverage and formal steps were added. From the step times of
       an earlier tree the two-core run is estimated at 75 to 85 minutes, which has not
       been checked. The time of the checks changes nothing in the design, so it is
       neither a data corruption nor a hang.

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
       simulation and the pm_sort unit test. This is a gap in the proof and not a known
       fault. Both pass, and a wrong survivor would change a decoded payload or metric,
       which every top-level test compares with the model, so no data corruption or hang
       is known.
   * - Scheduler safety
     - Five properties are proved by abc pdr (no dispatch at a tick, one offer, dispatch
       in range, record type, record order). The other six are bounded at depth 28 on
       the reduced instance, which covers one slot through a deadline abort, its ABORT
       record and SLOT_END and the next slot's first dispatch (steps 1 to 26). A slot
       whose job completes is checked through its SLOT_END only. Larger sizes and longer
       slots rest on the simulation, in which the ordering checker of every top-level
       test and the scoreboard check every record, and no failure is known, so this is
       neither a known data corruption nor a hang.
   * - Scheduler progress
     - Bounded at depth 44 with ``END_BOUND`` 24. This checks slots whose deadline tick
       comes by step 17, after their first dispatch. Longer slots rest on the simulation.
       The scheduler wrapper simulation runs 400,000 cycles with end_in_time and passes,
       and the cycle watchdog of every test fails a run that stops making progress, so no
       hang is known.
   * - Scheduler merging over a whole slot
     - Undecided after two attempts. abc bmc3 and smtbmc with bitwuzla at depth 32 were
       each stopped in step 19, where solver time grew about fourfold per step. The best
       result is bounded at depth 19, the first job of the first slot. Later jobs and the
       next slot rest on the merge simulation and the merge stage task (bounded at depth
       8). A duplicate or missing report would differ from the model's records, which
       every top-level test compares, and the scheduler unit testbench checks merges of
       random shared tables, so no data corruption is known.
   * - CRC match
     - Whether a DCI record is written only on a CRC match is decided in the engine,
       which the scheduler wrapper models, so the scheduler proofs do not check it. It
       rests on the simulation against the model, which compares every record, and on
       ``make test BUILD=large TEST=noise_only SHARDS=3``, which gave no false DCI and no
       CRC match in 20,028 decodes, so no data corruption is known.
   * - make formal run time
     - ``make formal FORMAL_JOBS=2 JOBS=2`` passed with every task, the three hold tasks
       included, in 1,124 s from an empty build folder at a load of about 11 from other
       builds (formal chapter, section Run time). It stays outside CI, whose time is
       already missed, and CI runs ``make formal-ci``. This concerns when the proofs run,
       not what they find, so it is neither a data corruption nor a hang.
   * - stall_cover time limit
     - stall_cover took 407 s of its 600 s time limit in that run, the least margin of any
       task (hold_cover 379 s of 900 s, safety 432 s of 2,700 s). On a busier machine it
       can time out, which fails ``make formal`` although the cover is reached. A time-out
       is a failure of the check, not of the design, so it is neither a data corruption
       nor a hang.

Failing tests
-------------

No test is known to fail, so ``dv/tests/known_failures.txt`` is empty. cell_overlap
was listed there while the overlapping-cells rule had a model and test but no RTL, and
passes in both builds with it. Every test outside the CI suites
(``dv/tests/full_<build>.txt``) passed on the pre-release RTL with its listed seed, each
run alone with ``make test``: blind_slot in the small build, and coreset_shapes, clipped,
regs_access, commit_races, coreset_commit, stream_framing, overrun, reset_alone_regs,
reset_mid_traffic_regs, irq and early_close_tick in the large build (verification
chapter, section Continuous integration), and held_verdict in the large build with seeds
54, 1 and 2 (verification chapter, section Held verdict). ``make test-full`` was not run
as one command. The long runs ``make test BUILD=large TEST=noise_only SHARDS=3`` and
``make test BUILD=large TEST=bler_awgn SHARDS=5`` also passed on the pre-release RTL
(verification chapter, section Accuracy and false-alarm tests).

Weaknesses
----------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Item
     - Reason
   * - Hold of the enumeration walker
     - The hold arms of the walker and of its two stages are unreachable, so no test can
       cover them. The formal task hold_prove proves by k-induction, on a reduced
       scheduler instance (4 descriptors, 4 candidates, 2 decodes, ticks free), that the
       skip store never stalls while the walker has a pair to pick or a stage holds one.
       stall_cover shows the store reaching its stall level, and one below it with a pair
       in stage 2, after the slot's last pair has left the walker. The arms stay in the
       RTL as a guard and count as missed lines in the coverage figures. The build sizes
       rest on the counting argument of the scheduler chapter and on the assertion in the
       scheduler wrapper simulation. The overrun in the closing cycle and a DURATION of 0
       are tested by overrun_at_close and coreset_duration0. A hold would only keep the
       pair in its stage until the store has room, and the counting argument keeps it
       from being taken at every build size, so it is neither a data corruption nor a
       hang.
   * - Reach of the gate-level checks
     - ``make gate-test BUILD=small`` (merge_sizes, seed 1) and ``make gate-reset
       BUILD=small`` passed on the whole netlist of the pre-release ``make synth
       BUILD=small`` (998,423 cells). The reset check needs about 10 GB. Only merge_sizes
       has run on a netlist. Tests that judge decode times or verdict timing cannot run
       there, because those probes read zero in the gate build. The SCL core testbench
       (``GATE_BENCH=scl_core``) has run only on an earlier netlist of the SCL core, where
       it passed. The parts run as separate Verilator models joined through their
       wrappers. The Verilator checks use the project's own flip-flop, latch and
       clock-gate models (``dv/gate/umt_gate_cells.sv``), because Verilator 5.052
       evaluates the PDK's UDP flip-flops so that a flop can take the new value of the
       flop before it on the same edge, which failed merge_sizes and the umt_codecfg
       lockstep with a netlist that matches its RTL (layout chapter, sections Cell models
       and Unit netlist against its RTL). The entry limits the evidence for the netlist,
       not the function of the design, which the RTL tests cover, and no check has found
       a netlist that differs from its RTL, so it is neither a data corruption nor a
       hang.
   * - Hold at unit ports
     - Every registered input of a unit laid out alone needs hold buffers behind the
       clock tree, because the block's minimum input delay is 50 ps (umt_screen: 2,872
       buffers, 13.6% more area). The buffer limit of hold repair was raised for the
       unit runs. The port delays were not changed. The cost is area and, at umt_llr_in,
       setup slack, which the layout entries above carry. It changes no logic, so it is
       neither a data corruption nor a hang.
   * - CRC tables of a held verdict
     - held_verdict stalls the write port until a verdict waits for the writer while its
       engine takes a decode of another K through setup, in one slot each at AL1, AL2
       and AL4, and cover_held_verdict_other_k records it (verification chapter, section
       Held verdict). Its held verdicts are those of decodes at AL1 to AL4, so a held
       verdict at AL8 or AL16 is still met only at random. The test passes in the small
       build with seeds 1 to 5 and 54, and in the large build, where it is in the full
       list, with seeds 54, 1 and 2. CI's coverage step hit its cover point. umt_crc
       samples K and the survivors at ``start_i`` and holds its results until the next
       ``start_i`` whatever the aggregation level, and the crc unit testbench drives
       another K while the results are held, so a held verdict at AL8 or AL16 takes the
       same path as at AL1 to AL4 and is not a known data corruption or hang.
