Known issues
============

Each entry is a feature not yet built, a missed or unmeasured target, a failing test or a
weakness found by reasoning, with its reason. Tests listed here still run, and their
failure is reported apart from the others. A release carries no known data corruption or
hang, so every entry also says why it is neither.

The figures below name the revision they were measured on. "Release revision" is the
RTL of release 1.0, on which the release runs were made from a clean clone. The release
adds to that clone only documents, tests and a make rule, and no RTL. "Pre-release" is the
RTL before the layout fixes of umt_scl_core_beta and the register tables.

Features not yet built
----------------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Item
     - Reason
   * - Layout
     - ``make pnr BUILD=small`` fails over the whole list (layout chapter, section
       Results). On the release revision's RTL every one of the 32 entries has a run, and
       23 of them pass, routed with no DRC violation and no negative slack at either
       corner. These miss after two runs, each with its best figure: umt_regs_tables
       (-9.1 ps at WC between two ports) and umt_llr_in (5,203 router violations after
       one pass, -32.8 ps after global route), below; umt_crc_paths (1,970 overflowed
       edges in global route) and umt_sched (global route congestion, GRT-0232), at the
       pins of their widest buses; umt_scl_pe_chan (-10.7 ps at WC from ``read_chunk_i``
       to ``read_b_o``, between two ports, and -18.9 ps after global route in the second
       run on a smaller die); umt_scl_pe at four path slices (58 router violations at the
       die edge between pins one track apart, and -78.5 ps at WC between two ports after
       global route); umt_engine (hold repair at its buffer limit in the clock tree step,
       -75.1 ps of hold slack left). umt_scl_core misses after one run, killed for memory
       in detailed route at 23.2 GB with 11,651 violations after the first pass, alone on
       the machine; a second run cannot fit the machine's 24 GB, because its 21,680 pins
       fix its die and it takes no parameter that sizes it. umt_sched_merge also misses after
       two runs (-14.2 ps at WC from ``dec_rdata_i`` to ``dec_wdata_o``, between two
       ports, routed with no DRC violation). The misses are in the timing and routing of unit runs, whose ports are
       constrained with 600 ps at each end and a minimum input delay of 50 ps, while
       whole-block synthesis has no register path under 150 ps. They change no logic, so
       they are neither a data corruption nor a hang of the design, and the release needs
       ``make pnr`` to pass before a layout is handed over. The paths between two ports of
       umt_regs_tables, umt_scl_pe_chan, umt_sched_merge and the glue of umt_scl_pe have
       since been registered (register unit, scheduler and SCL core chapters), and those
       four entries have not been laid out again on that RTL.
   * - Layout of umt_top
     - Not laid out, and it has no entry in the list. Its own logic is 18 cells (the slot
       tick register, the OR of the error flags and a tie cell), and the flow's synthesis
       of its glue adds 4,056 buffers on the nets between its units behind 7,662 pins,
       like the sorter's glue at list 8, which ran out of memory at 13.7 GB. The block
       takes no parameter that brings it under the run limit. Its paths are timed in
       ``make synth BUILD=small``, in which umt_top is the top part. It is a sign-off gap
       of 18 cells and changes no logic, so it is neither a data corruption nor a hang.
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
     - Misses after two runs. The first, on the pre-release RTL, failed setup at WC by
       -15.5 ps (TNS -137.1 ps) on paths from ``rd_index_i`` to ``rd_data_o`` between two
       ports. The register port now reads the tables in two cycles (register unit
       chapter), so that path starts at a register. The second run, on this revision
       (``make pnr BUILD=small UNIT=umt_regs_tables``, 14,692 cells, 24 min 53 s, 4.8 GB),
       routed with no DRC violation and met hold (+19.1 ps at BC), but failed setup at WC
       by -9.1 ps (TNS -53.9 ps) on the scheduler's read of the active table, from
       ``active_copy_i`` through the copy multiplexer to ``rnti_set_o``, again between two
       ports of the run. Best figure: -9.1 ps. In the block this path runs from the copy
       pointer register of umt_regs into the scheduler's registers, and whole-block
       synthesis passes. umt_regs_tables now registers the active RNTI tables and the
       candidate read after the copy multiplexer (register unit chapter, section Table
       copies), so the path ends at a register of the unit. The entry has not been laid
       out again since. The path carries table reads, and the miss is one of unit-run
       timing, so it is neither a data corruption nor a hang of the design.
   * - Scheduler read of the tables between two ports
     - ``cand_idx_i`` to ``cand_o`` (``act_index_i`` to ``act_cand_o`` in umt_regs_cand)
       runs between two ports of the register unit's runs through the 256-entry candidate
       multiplexer of the large build: -0.5 ps in ``make synth-unit UNIT=umt_regs_tables
       UNIT_PARTS="umt_regs_cand umt_regs_desc" BUILD=large`` and -6.3 ps in ``make
       synth-unit UNIT=umt_regs UNIT_PARTS=umt_regs_tables BUILD=large``, +93.2 ps in
       umt_regs_cand alone. The small build passes these (+79.4 ps and +57.8 ps). Only the
       small build is laid out. The enumerator now presents its index a cycle ahead, and
       umt_regs_tables registers the active read after the copy multiplexer (register unit
       chapter, section Table copies), so in umt_regs_tables and umt_regs the path ends at
       a register. umt_regs_cand alone keeps it between two ports. The two runs above have
       not been made again on that RTL. It is unit-run timing of the large build, so it is
       neither a data corruption nor a hang.

Targets not met or not measured in full
---------------------------------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Target
     - Status
   * - CI time
     - ``.ci/run`` on a clean clone of the release revision with an empty HOME passed on
       eight cores in 1,841 s (31 minutes, 91 runs), while one layout run shared the
       machine. On two cores it passed in 2,726 s (45 minutes, 82 runs) on the pre-release
       tests, before nine tests joined the small CI suite, and has not been measured
       since. The requirements aim CI at half an hour. The time of the checks changes
       nothing in the design, so it is neither a data corruption nor a hang.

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
       8). A duplicate or missing report would differ from the model's records, which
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
       included, in 1,124 s from an empty build folder at a load of about 11 from other
       builds, on the pre-release RTL (formal chapter, section Run time). It stays
       outside CI, which runs ``make formal-ci``. This concerns when the proofs run, not
       what they find, so it is neither a data corruption nor a hang.
   * - stall_cover time limit
     - stall_cover took 407 s of its 600 s time limit in that run, the least margin of any
       task (hold_cover 379 s of 900 s, safety 432 s of 2,700 s). On a busier machine it
       can time out, which fails ``make formal`` although the cover is reached. A time-out
       is a failure of the check, not of the design, so it is neither a data corruption
       nor a hang.

Failing tests
-------------

No test is known to fail, so ``dv/tests/known_failures.txt`` is empty. On the release
revision ``make test-full BUILD=small`` passed all 54 runs (45 tests and nine unit
testbenches, 1,000 s with two jobs), and ``make test-full BUILD=large`` passed 54 of its
55 runs (2,957 s with two jobs). The one failure, bler_awgn_short, could not open its
frames, because ``make test-full`` did not build them first in an empty build folder. The
make file now builds them, and ``make test BUILD=large TEST=bler_awgn_short SEED=33`` in
the same folder then passed. The tests bank_end, stream_ready, clear_meets_event,
rnti_duplicates, overrun_saturation, ring_config, axil_timing, screen_settings and
cand_window_end were added after those runs with the check that ``s_axis_tready_o`` stays
high while enabled, and run in the small CI suite. The long runs ``make test BUILD=large
TEST=noise_only SHARDS=3`` and ``make test BUILD=large TEST=bler_awgn SHARDS=5`` passed
on the release revision (verification chapter, section Accuracy and false-alarm tests).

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
       The scheduler unit testbench's own model still takes global CCEs modulo 256, so
       it has no candidate past the end of the bank. The review's other findings became
       the tests bank_end, stream_ready, clear_meets_event, rnti_duplicates,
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
       BUILD=small`` passed on the whole netlist of ``make synth BUILD=small`` of the
       release revision (997,641 cells). The reset check needs about 10 GB. Only merge_sizes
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
