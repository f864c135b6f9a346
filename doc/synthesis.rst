Synthesis and timing
====================

The block is synthesized with the OpenROAD flow for ASAP7 and timed before placement at
the slow corner. ``make synth BUILD=small`` and ``make synth BUILD=large`` run the whole
block, and ``make synth-unit UNIT=<module>`` runs one module with the same settings.

Flow settings
-------------

=========================== ==========================================================
Setting                     Value
=========================== ==========================================================
Front end                   slang (``SYNTH_HDL_FRONTEND``), unroll limit 1,000,000
Coarse synthesis            ``SYNTH_ARGS = -noabc``, no adder map file
Hierarchy                   kept for every module (``SYNTH_HIERARCHICAL = 1``,
                            ``SYNTH_MINIMUM_KEEP_SIZE = 0``)
Technology mapping          the flow's abc speed script, clock period 1,740 ps
RAM                         fakeram and fakeregfile macros behind the RAM wrappers
Timing corner               WC (slow) NLDM libraries and the macro libraries
Constraints                 one clock ``clk_i`` at 1,740 ps, 600 ps input and output
                            delay (50 ps and -20 ps minimum)
Exceptions                  paths from ``rst_ni`` are false before placement, because
                            the reset net is not buffered until placement
=========================== ==========================================================

The hierarchy is kept so that the statistics report gives the cells of every unit. slang
names every instance as a module of its own (``umt_nodes$umt_top.g_engine[0].u_engine.
u_core.u_nodes``), so each module of the report is one instance and its path names the
unit. Logic is not optimized across a kept boundary, so constant inputs and unused
outputs of a unit cost cells that a flat run would remove.

Reported figures
----------------

After synthesis ``make synth`` runs the timing script and then prints, from the two
reports alone:

* cells, area, flops and RAM macros of the design;
* worst setup slack, total negative slack and the number of violating endpoints;
* for the whole block, a table per unit (ratercv, codecfg, the SCL core with pe, ctrl,
  nodes, pm_sort and psum, crc, screen and the rest of the engine, then sched, regs,
  llr_in, out and the rest of umt_top) with cells, area, flops and RAM macros of engine
  0 and cells and area of all engines;
* the ten worst register paths, one per pair of start and end unit, taken from the
  20,000 worst endpoints (``STA_PATHS``), where a RAM macro counts as a register;
* the worst path from an input port and to an output port among those endpoints.

A flop is a cell whose name starts with DFF, ASYNC_DFF, DHL, DLL or SDF, and a RAM macro a
fakeram or fakeregfile cell. A missing report, a missing section of either report, a
line that does not parse or a unit of the table without a module ends the target with
an error. ``make synth-report`` prints the same figures again from the reports of the
last ``make synth`` run of the build, without running it.

Results
-------

No whole-block run has completed yet, so this section has no figures for either build.

The small build was started twice with the flow above. The first run was stopped while
Yosys was still in its coarse passes, to switch it to the kept hierarchy. The second
run was still in the coarse passes after about 80 minutes on a shared machine with a load
of about 40 on 8 cores when it was lost with the shell that ran it. Its Yosys process
held 0.6 GB after 14 minutes, and its peak was not recorded. The large build has about four times the cells of the small one at elaboration
(775,923 against 185,625, ``make elab``), most of them in four copies of umt_nodes, so
its run would take well over an hour. It has not been started.

Units synthesized alone
-----------------------

A unit synthesized alone has its ports on the block's port constraints (600 ps input
and output delay), so its port paths are only indicative. Its register-to-register
paths do not depend on them. The sorter and umt_nodes figures are in the path-metric sorter
chapter. A run of ``make synth-unit UNIT=umt_scl_pe BUILD=small`` was stopped in
technology mapping for lack of time and gave no figures. A run of
``make synth-unit UNIT=umt_scl_core BUILD=small`` with the step pipeline was stopped
after 75 minutes on a shared machine with a load of about 40 on 8 cores, while
technology mapping was still in the umt_nodes modules, and it gave no figures either.

================================================  =======  ==========  =====  ===========  ================
Command                                           Cells    Area (um2)  Flops  Worst slack  Worst reg to reg
================================================  =======  ==========  =====  ===========  ================
``make synth-unit UNIT=umt_codecfg BUILD=small``  27,149   3,490       3,365  +281 ps      +633 ps
``make synth-unit UNIT=umt_crc BUILD=small``      39,187   5,114       4,653  +462 ps      +926 ps
``make synth-unit UNIT=umt_screen BUILD=small``   10,750   1,418       1,383  +798 ps      +1,047 ps
``make synth-unit UNIT=umt_llr_in BUILD=small``   13,536   28,659      2,130  +510 ps      +1,016 ps
``make synth-unit UNIT=umt_out BUILD=small``      15,416   2,069       2,491  +108 ps      +213 ps
``make synth-unit UNIT=umt_psum BUILD=small``     119,716  13,089      5,664  +276 ps      no path listed
``make synth-unit UNIT=umt_ratercv BUILD=small``  51,063   7,248       8,234  +607 ps      +642 ps
================================================  =======  ==========  =====  ===========  ================

umt_llr_in contains its eight RAM macros (two banks of four fakeram7_2048x39), which
make up most of its area. Every worst path of these runs starts or ends at a port:

* umt_codecfg: from ``n_log2_o`` through the node classification to ``node_class_o``,
  which the engine registers at the move to the decode stage;
* umt_crc: from ``payload_path_i`` through the payload multiplexer;
* umt_screen: from ``rec_ready_i`` to the record register;
* umt_llr_in: from ``rd_req_i`` through the read arbiter to ``rd_gnt_o``;
* umt_ratercv: from ``start_i`` into the REG order state (its worst register path, +642
  ps, is the y buffer read-modify-write during the transfer);
* umt_out: from ``eng_rec_i`` through the slot compare and the record arbiter to
  ``eng_rec_ready_o``, a path with no register in the unit and 600 ps at each end (its
  worst register path, +213 ps, runs from the registered ring size through the burst
  size to the write FIFO count);
* umt_psum: from ``upd_parent_i`` through the parent copy and the partial-sum combine
  into the left-child partial sums. No register-to-register path was among its 7,240
  worst endpoints, because every endpoint is also reached from a port.

umt_psum registers its decision read for the calc stage of the step (SCL core chapter,
section Structure). Before that change the read from ``rd_stage_i`` to ``rd_beta_o`` had
no register in the unit and missed by 165 ps with 600 ps at each end (255 endpoints
failed, -16,474 ps in total).

umt_out registers ``ring_rd_idx_i``, ``ring_log2_i`` and ``ring_base_i`` at its ports.
Before that change the unit missed by 104 ps from ``ring_rd_idx_i`` through the
ring-space check and the burst issue to the write FIFO count (209 endpoints failed,
-14,819 ps in total).
