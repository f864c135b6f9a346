Known issues
============

Each entry is a feature not yet built, a missed or unmeasured target, a failing test or a
weakness found by reasoning, with its reason. Tests listed here still run, and their
failure is reported apart from the others. A release carries no known data corruption or
hang, so every entry also says why it is neither.

The figures below name the revision they were measured on.

Features not yet built
----------------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Item
     - Reason
   * - Layout
     - ``make pnr BUILD=small`` has not passed over the whole list. The present constraints
       give every port a drive and a load, take minimum delays of 20 ps in and -50 ps out
       with the pins of cut-out units mirrored, and time the release of ``rst_ni`` with a
       budget per level of the layout hierarchy (layout chapter, section Constraints), so
       every entry runs again. Under them 23 of the 33 entries pass (``make pnr
       BUILD=small UNIT=<run>`` on the revisions of layout chapter, section Runs under the
       present constraints): umt_top, umt_regs, umt_regs_tables, umt_regs_cand,
       umt_regs_desc, umt_screen, umt_out, umt_engine_verdict, the two sorter merges,
       umt_scl_core_beta, umt_crc_paths, umt_crc, umt_ratercv, umt_ratercv_ybuf,
       umt_llr_in, umt_codecfg, umt_scl_pe_lanes, umt_scl_pe_mem, umt_scl_pe_chan,
       umt_nodes_pattern, umt_pm_sort_order and umt_psum_group. umt_sched and
       umt_scl_pe_xbar missed twice (below). umt_nodes and umt_pm_sort stopped in global
       route with a total overflow of 124,504 and 320,118 in their first runs, mostly on
       M2 and M3, and their entries now centre the macro at 50% for their second runs.
       The detailed route of umt_psum was killed for memory at up to 21.7 GB before it
       finished (below). The other 5 have not run under these constraints:
       umt_sched_merge, umt_scl_ctrl, umt_scl_pe, umt_scl_core and umt_engine.
       umt_scl_pe and umt_scl_core place the layouts of their macro units and run after
       them in the same work folder. Under the earlier constraints, in the same chapter,
       umt_engine and umt_scl_pe_xbar missed twice (below), umt_psum missed once and its
       second run was killed for memory, and umt_scl_ctrl, umt_scl_pe and umt_scl_core
       never ran. They are misses of unit-run timing and routing and change no logic, so
       they are neither a data corruption nor a hang, and a release needs ``make pnr`` to
       pass before a layout is handed over.
   * - Layout of umt_sched
     - umt_sched, the scheduler's glue with umt_sched_merge cut out, missed in both of its
       runs under the present constraints (``make pnr BUILD=small UNIT=umt_sched`` on
       revisions 7cd41d5 and 555b16d), on the RTL with the ENUM_BUDGET mend. At 30%
       its clock tree step inserted 2,392 hold buffers for the 50 ps of output hold, and
       global route stopped with a total overflow of 21. At 25% it stopped with 244, most of
       them on the pin layers M6 and M4. Best figure: a total overflow of 21 in global route
       at 30%. Under the earlier constraints it passed at 30% with +94.6 ps of setup and
       +13.5 ps of hold (revision a205319). Its paths are timed in ``make synth``, which
       passes, so this is a miss of the unit run's routing and neither a data corruption
       nor a hang.
   * - Layout of umt_engine
     - umt_engine, the glue of the engine with its rate recovery, code configuration, SCL
       core and verdict cut out, missed in both of its runs on the RTL of revision
       a205319. At 28% with its 13,178 pins one track apart its global route stopped
       with a total overflow of 8,352, 6,107 on M7 and 1,499 on M6, at the pins of the die
       edge. At 7% with the pins two tracks apart the die doubled its side, and hold
       repair after the clock tree stopped at the flow's buffer limit after 6,044
       buffers, with 4,258 endpoints violating, because the registers' clock arrivals
       spread far beyond the port reference. Best figure: a total overflow of 8,352 in
       global route at 28%, where the clock tree step met hold with 5,330 buffers. An
       earlier tree's run at 28% had routed to 6 detailed-route violations when it was
       killed for memory (layout chapter, section Results). The engine's paths are timed
       in ``make synth``, which passes, so this is a miss of the unit run's routing and
       neither a data corruption nor a hang.
   * - Layout of umt_scl_pe_xbar
     - umt_scl_pe_xbar, the crossbar of one PE path (5,765 pins and no register), missed
       in both of its runs under the present constraints (``make pnr BUILD=small
       UNIT=umt_scl_pe_xbar``). At 4% with its pins two tracks apart (revision 2fffd60)
       it routed with no violation and failed setup at WC by -151.8 ps from ``ptr_i`` to
       ``b_o``, the pointer's buffer tree crossing a die of 146.5 um within the 540 ps
       that the port delays leave between two ports. At 12% with its pins one track
       apart (revision 5d5033b) the die shrank to 85.4 um, setup failed by -12.4 ps from
       ``ptr_i`` to ``a_o``, and the detailed router left four violations (a short and
       three end-of-line keep-outs on M4) between two neighbouring pins at the left die
       edge. Best figure: -12.4 ps of setup with four router violations at one pair of
       pins, at 12%. Its two runs under the earlier constraints, on the RTL of a205319,
       had missed in the same ways, with four router violations and +5.8 ps at 12% and
       -91.8 ps at 4%. Its paths run from and to registers of the PE array, which ``make
       synth`` times and passes, so this is a miss of the unit run and neither a data
       corruption nor a hang. umt_scl_pe, which places it, has not run.
   * - Layout of umt_psum
     - The detailed route of umt_psum, with its eight umt_psum_group macros in two
       columns, was killed for memory in its first pass in all three tries under the present
       constraints, after a global route with no overflow (``make pnr BUILD=small
       UNIT=umt_psum`` on revision 5d9f55e). With four threads beside another layout run
       the kernel stopped it at 20.9 GB. The same run, continued from global route beside
       a CI run, was stopped at 14.9 GB with two threads and at 21.7 GB with four, half
       way through the pass with 6,217 violations. Its second run under the earlier
       constraints had been stopped at 14.7 GB in the same step. The router needs more
       than 21.7 GB with these settings, so the entry has no layout result on a 24 GB
       machine, and umt_scl_core, which places it, cannot run. umt_psum passed as a glue
       run with its groups cut out at 10.1 GB on an earlier tree (layout chapter, section
       Earlier runs). This is a miss of the layout run and neither a data corruption nor
       a hang.

Targets not met or not measured in full
---------------------------------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Target
     - Status
   * - CI time
     - ``.ci/run`` on a clean clone with an empty HOME passed on two cores in 3,728 s
       (62 minutes, 104 runs, revision 0ea194f), pinned to two cores while two layout
       runs used the other six, on four cores in 1,878 s (31 minutes, revision 6d564d0)
       beside a layout run, and on eight cores in 2,171 s (36 minutes, revision ebea6f9)
       while three layout runs shared the machine. All three are within the 120 minutes
       that CI allows a two-core machine and above the half hour at which the
       requirements aim CI. A run on four cores beside a layout run (revision a3e9a7e)
       took 1,601 s (27 minutes), within the half hour, and the last, under the same
       pinning on a slower machine (revision 808b5b7), took 3,114 s (52 minutes), within
       the 120 minutes and above the half hour. The
       two test suites take most of it (verification chapter, section Continuous
       integration). The time of the checks changes nothing in the design, so it is
       neither a data corruption nor a hang.
   * - PBCH decode mode, closure
     - The mode is built in every unit, and every closure run but the layout has passed.
       On revision bd4a82a, which holds the ENUM_BUDGET mend of umt_sched, ``make synth``
       of both builds has no register path under 150 ps (+221.7 ps small, +206.3 ps
       large). The gate-level checks pass on the identical small netlist of revision
       3e310c0 (synthesis chapter, section Results, and layout chapter, section
       Gate-level checks). ``make test-full`` of both builds (71 of 71 small runs, 62 of
       62 large runs), the whole ``make formal`` and the mutant row of the changed file
       passed on the same RTL. The accuracy runs, pbch_noise and bler_pbch in both builds
       passed on the RTL of revision a205319, and ``make coverage BUILD=large`` on revision
       3312f7a, whose RTL differs from it in one design assertion of umt_llr_in. They were
       not repeated after the mend, which changes only when the scheduler raises an error.
       ``make mutants`` with twelve new rows left m48 as a survivor, which is proved
       equivalent at the ports of umt_sched (verification chapter, section Mutants). The
       layout runs again over every entry under the present constraints (Layout above).
       Release 1.1, which adds the mode, has therefore not closed, and no test shows a
       data corruption or a hang.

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
       is known. The sorter has no stall and gives its survivors a fixed number of cycles
       after each request (path-metric sorter chapter), so it cannot hold up a decode.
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
       hang is known. The bound assumes that records are accepted, and a ring that
       firmware leaves full or with an invalid read index stalls the engines and the
       closing of the slot until space is freed, because backpressure never drops a record
       (interface specification, section Ring). The property bounds when a slot closes and
       not what its records hold, so it bears on no data.
   * - Scheduler merging over a whole slot
     - Undecided after two attempts. abc bmc3 and smtbmc with bitwuzla at depth 32 were
       each stopped in step 19, where solver time grew about fourfold per step. The best
       result is bounded at depth 19, the first job of the first slot. Later jobs and the
       next slot rest on the merge simulation and the merge stage task (bounded at depth
       9). A duplicate or missing report would differ from the model's records, which
       every top-level test compares, and the scheduler unit testbench checks merges of
       random shared tables, so no data corruption is known. Merging never stalls the
       enumeration, and dispatch waits for it only until the last pair has left its three
       stages (scheduler chapter), so it cannot keep a slot from closing.
   * - CRC match
     - Whether a DCI record is written only on a CRC match is decided in the engine,
       which the scheduler wrapper models, so the scheduler proofs do not check it. It
       rests on the simulation against the model, which compares every record, and on
       ``make test BUILD=large TEST=noise_only SHARDS=3``, which gave no false DCI and no
       CRC match in 20,028 decodes, so no data corruption is known. umt_crc ends every job
       28 cycles after its start whatever it matches (code configuration, CRC and screen
       chapter), so a match changes which records a decode writes and not when the check
       ends. A DCI record can still come from noise when a path's CRC matches an RNTI of
       the decode by chance and its metric passes the screen, which is the false-alarm
       rate that the targets bound.
   * - make formal run time
     - ``make formal FORMAL_JOBS=2 JOBS=2`` passed with every task, the three hold tasks
       included, in 1,003 s from an empty build folder at a load of about 4 to 6 from
       other builds, on a clean clone of revision ff179e8 (formal chapter, section Run
       time).
       It stays outside CI, which runs ``make formal-ci``. This concerns when the proofs
       run, not what they find, so it is neither a data corruption nor a hang.
   * - stall_cover time limit
     - stall_cover took 234 s of its 600 s time limit in that run, the least margin of any
       task (hold_cover 222 s of 900 s, safety 641 s of 2,700 s). On a busier machine it
       can time out, which fails ``make formal`` although the cover is reached. A time-out
       is a failure of the check, not of the design, so it is neither a data corruption
       nor a hang.

Failing tests
-------------

No test of the CI suites or of the full lists is known to fail.

On the RTL of release 1.0 (revision cdd208e) ``make test-full`` passed all 54 runs of the
small build and 54 of the 55 of the large build. The one failure, bler_awgn_short, found
no frames in an empty build folder. ``make test-full BUILD=large`` builds them first.

Weaknesses
----------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Item
     - Reason
   * - Interface behaviour without a top-level test
     - A review of the Interface specification against the tests found these behaviours
       that no top-level test checks against the model: the slot counter wrapping from
       0xFFFF to 0 under commits; SEQ and the ring indices wrapping (the long tests write
       about 20,000 records); ticks with ENABLE low, with commits armed; two blocks for the
       same cell in one slot, where the second overwrites part of the first (the model
       keeps one LLR array per cell); two errors raised in one cycle, and ERR_FIRST's slot
       in the tick's cycle; register reads and stream beats in the cycles around a tick.
       The review's other findings became the tests bank_end, stream_ready, clear_meets_event, rnti_duplicates,
       overrun_saturation, ring_config, axil_timing, screen_settings and
       cand_window_end, which pass. No fault is known in the behaviours above, but none
       is excluded by a test either.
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
       BUILD=small`` passed on the whole netlist of ``make synth BUILD=small`` of
       revision 3e310c0 (1,005,136 cells). The reset check needs about 10 GB. Only merge_sizes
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
     - The port clock latency of a unit run is the smallest clock arrival at a register of
       the run, so the registered inputs that the tree reaches later need hold buffers for
       the difference. The clock tree step of ``make pnr BUILD=small UNIT=<run>`` inserted
       1,903 of them in umt_llr_in on revision 108942a and 435 in umt_screen on revision
       c8b7eb0. The present minimum delays, which give every output 50 ps of hold, raise
       umt_screen to 1,099 on revision 23bf310. Against the ideal clock edge umt_screen
       took 2,872 (13.6% more area) in its passing run of layout chapter, section Earlier
       runs. It costs area and changes no logic, so it is neither a data corruption nor a
       hang.
   * - Layout of umt_top
     - umt_top is laid out as a glue run with its five units cut out, and it passes (layout
       chapter, section Hierarchical runs). The run lays out its own logic and the nets
       between its units as wires between pins of its die edge, not next to placed
       units, because a hierarchical entry would need five levels of blocks and the
       platform's seven metal layers give three. The paths between its units are timed in
       ``make synth BUILD=small``, in which umt_top is the top part. This limits what the
       layout shows of the block's floorplan and changes no logic, so it is neither a data
       corruption nor a hang.
   * - Hold between units in the layout
     - Every run guarantees 50 ps of hold at its outputs and assumes 20 ps at its inputs,
       against its own port clock latency, so a path between two units has 30 ps for the
       difference between the clock arrivals at the earliest registers of the two units
       (layout chapter, section Constraints). Whether the block's clock tree keeps that
       difference within 30 ps is checked by no run, because umt_top is a glue run and no
       run lays out that tree. The port clock latencies of earlier unit runs range from
       about 70 ps to 282 ps, so the tree would have to balance them. A path from a block
       input, from ``rst_ni`` or from a register of a glue run into a cut-out unit keeps
       no margin, because it is held only to the 20 ps that the unit assumes. ``make
       synth`` times hold between the registers of different units on the assembled
       netlist with an ideal clock, where it passes (synthesis chapter, section Results).
       This is a gap in the layout's sign-off and not a known fault, so it is neither a
       data corruption nor a hang.
   * - Setup budgets through glue runs
     - The 600 ps maximum delays of a glue run's ports stand beside those of the units
       that it cuts out, so a path from a block port through the glue of umt_top into a
       unit is allowed 600 ps before the glue, 540 ps in it and the unit's own share, more
       than one cycle in all. Only the reset has a budget per level of the layout
       hierarchy. Setup of the whole paths between units and from the block ports rests
       on ``make synth``, which times the assembled netlist with ideal wires and passes.
       This is a gap in the layout's sign-off and not a known fault, so it is neither a
       data corruption nor a hang.
   * - Loads of unit outputs
     - The load of every unit output, 32.5 fF, comes from the longest glue net between
       two unit pins in the layout of umt_top (186 um, ``make pnr BUILD=small
       UNIT=umt_top`` on revision 65c18c7). The glue wires of umt_engine and
       of the other glue runs have not been measured, because the run of umt_engine
       misses in global route. A longer wire there would load its driver more than the
       unit runs assume. It concerns timing margin, not logic, so it is neither a data
       corruption nor a hang.
   * - Reset release before layout
     - ``make synth`` times the release of ``rst_ni`` to every reset pin at both corners,
       but before placement the reset net has no buffers, so the timing runs give the
       port a 210 ps input transition, the largest reset slew of the glue run of umt_crc
       on revision 9bb719c, in place of the tree. Removal then fails by about 27 ps at
       every reset pin (-27.2 ps in ``make synth`` of both builds on revision bd4a82a)
       until the layout adds the tree and its hold buffers, and the target reports it
       without judging it. The trees themselves are timed in the layout runs, and only
       the runs listed under Layout above have run with the reset budgets. This is a gap
       in sign-off and not a known fault, so it is neither a data corruption nor a hang.
   * - Merge write context at a tick
     - The merge writes a decode two cycles after its lookup, into the context of the
       cycle before (``write_buf_q`` in umt_sched), so that the last pair before a tick
       still writes its own slot. A probe that wrote into the context of the new slot
       instead passed the scheduler unit testbench in both builds, because that testbench
       never cuts an enumeration short. Whether deadline_in_enum or a proof catches it was
       not checked. The assertion ``merge_written_before_close`` and the scoreboard of every
       top-level test guard the records, and no failure is known, so this is neither a
       known data corruption nor a hang.
   * - All-zero PBCH input
     - All-zero PBCH input passes CRC-24C under every hypothesis, because with no leading
       ones and no RNTI the all-zero word is a codeword, so only the screen keeps it from
       a decoded record. In pbch_noise the 32 all-zero decodes passed the
       CRC and were screened out in both builds, as the reference's 32 CRC passes
       predict, and no decode of noise, saturated, all +127, all -127 or all -128 input
       passed the CRC. The zeros test (256 zero_count <= ZERO_MAX x E) fails all-zero
       input at every ZERO_MAX, because the field is at most 255, and no false PBCH
       record is known, so this is neither a data corruption nor a hang.
   * - PBCH abort records
     - An ABORT record of a PBCH decode carries PBCH and v but no N_ID, so two PBCH decodes
       of the same cell, FIRST_CCE and v that differ only in N_ID are told apart by DESC
       and DESC_MASK alone. A PBCH descriptor's CINIT is taken as c_init whatever its value,
       also above the 1,007 of TS 38.211. Both are properties of the specification, not
       faults of the design.
