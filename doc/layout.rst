Layout
======

The small build is laid out unit by unit with the OpenROAD flow for ASAP7, because the
whole block (1,005,078 cells after ``make synth BUILD=small`` on revision a205319) is far
past what the flow places and routes in the memory and time of one run. Every unit is its
own run of the stock flow with the module as ``DESIGN_NAME``, the project's one configuration
(``syn/config_small.mk``) and one constraint file (``syn/constraint.sdc``). A run
goes from synthesis through floorplan, placement, clock tree, global and detailed route
to the final report, and is then timed at both corners from the extracted parasitics.

Runs
----

``syn/pnr_units.txt`` lists the runs in the order ``make pnr`` takes them. Each entry
gives the run's name, the module, the units that are black boxes in a glue run, the
units that a hierarchical run places as macros, the parameters of a second configuration
of a module, five layout settings of the run (section Flow settings) and a note. A run is
named by its module unless the module has two runs (the normalizing merge of the sorter
is ``umt_pm_sort_merge_normalize``). umt_top is laid out as a glue run (section
Hierarchical runs).

================================================== =============================================
Command                                            What it does
================================================== =============================================
``make pnr BUILD=small``                           every entry of the list, one after another,
                                                   then the summary
``make pnr BUILD=small UNIT=<run>``                one entry of the list, then its summary line
``make pnr-report BUILD=small``                    the summary of the last runs, from their
                                                   reports
``make pnr BUILD=small UNIT=<run> PNR_STAGE=grt``  one entry, stopped after global route and not
                                                   judged, so the summary fails it
================================================== =============================================

A run works in ``build/small/pnr/<run>`` and uses three cores (``NUM_CORES``). A
run that fails does not stop the ones after it, and the summary judges them all. A
parent whose unit failed stops at once for want of the unit's abstract.
``PNR_RESUME=1`` continues a run from its last finished step instead of starting it
afresh, for a change of the layout settings that does not touch the steps before it.

Identical instances are laid out once. The eight path slices of the PE array
(umt_scl_pe_path) take no parameter, so one run each of its lanes (umt_scl_pe_lanes) and
its stage memories (umt_scl_pe_mem) stands for all eight, and one run of
umt_scl_pe_xbar stands for the eight crossbar ports. umt_scl_pe_path itself holds only
those two instances. One run of umt_psum_group stands for the eight groups of the
partial sums, which take no parameter either. In the SCL core one run of
umt_scl_core_beta stands for the four lanes of the proposal betas. In the register
tables, one run each of umt_regs_cand and umt_regs_desc stands for the three copies of
its table. A hierarchical run places the layout of such a run at every instance
(section Hierarchical runs). The merges of the sorter are laid out inside the sorter's
own run, and the runs of umt_pm_sort_merge and umt_pm_sort_merge_normalize lay out the
two kinds of merge alone.

Run size
~~~~~~~~

A run must stay below about 45,000 cells. About 60,000 ASAP7 cells take 18 GB in the
flow, which a 24 GB machine cannot give beside its other work, and 30,000 cells route
in about an hour. The flow's own synthesis flattens the run, and port buffers, hold
repair and the clock tree then add cells (umt_screen grew from 10,750 cells in ``make
synth-unit`` to 14,645 after layout), so a unit with more than about 35,000 cells in
``make synth BUILD=small`` is split. The split follows the unit's own submodules: a
submodule gets an entry of its own, and the unit becomes either a glue run (section Glue
runs) or a hierarchical run that places the submodule's layout as a hard macro (section
Hierarchical runs). A unit whose glue would hold little logic behind thousands of pins
takes the second form, because a glue run is sized by its pins.

Every entry is laid out at full size. The sorter and the PE array ran at list 4 and with
four path slices in earlier revisions, because their glues were bound by pins, and both
are now hierarchical runs at the size of the block.

The cells below are those of the kept hierarchy of ``make synth BUILD=small`` (synthesis
chapter), summed over the modules of each run. For umt_crc they come from ``make
synth-unit UNIT=umt_crc UNIT_PARTS=umt_crc_paths BUILD=small``, and for umt_sched from
the two part reports of ``make synth-unit UNIT=umt_sched UNIT_PARTS=umt_sched_merge
BUILD=small``, whose timing is in the synthesis chapter (section Units synthesized alone).
A run with macros counts only its own logic.

============= ====== =================================================================
Unit          Cells  Runs and their cells
============= ====== =================================================================
umt_crc       39,825 umt_crc_paths (23,507), glue umt_crc (16,318)
umt_sched     45,724 umt_sched_merge (23,674), glue umt_sched (22,050)
umt_regs      41,750 umt_regs_cand (4,846), umt_regs_desc (3,816), glue umt_regs_tables
                     (12,002), glue umt_regs (3,762)
umt_ratercv   50,778 umt_ratercv_ybuf (35,718), glue umt_ratercv (15,060)
umt_nodes     53,052 umt_nodes_pattern (32,046), umt_nodes with it as a macro (21,006)
umt_llr_in    14,312 umt_llr_in, with its eight RAM macros
umt_pm_sort   68,046 umt_pm_sort_order (27,652), umt_pm_sort_merge (5,671),
                     umt_pm_sort_merge_normalize (6,331), umt_pm_sort with its order
                     stage as a macro (40,394)
============= ====== =================================================================

umt_crc holds its survivors' datapath in umt_crc_paths: the survivor bits, their
syndromes, the frames in c order and the payload register. umt_crc keeps the walk
through the interleaver pattern, the job registers, the RNTI match and the selection of
the best paths. umt_crc_paths adds no pipeline stage, so umt_crc keeps its timing at the
ports.

umt_regs_tables alone has 37,988 cells, nearly all of them table flops loaded from the
register port through one multiplexer, and in a unit run these short paths from the
ports need hold buffers (section Flow settings). Its copies of the candidate and
descriptor tables therefore get runs of their own. The three RNTI tables (3,064 cells
each) stay in its own logic, which they leave well below the run limit.

The register port reads a table in two cycles (register unit chapter, section Table
copies). Every copy registers the entry that ``rd_index_i`` selects, and umt_regs_tables
registers the copy pointer and the read selects beside it. In the runs of umt_regs_cand
and umt_regs_desc the read index therefore ends at a register and the read entry starts
from one. The scheduler's read of the active copy (``act_index_i`` to ``act_desc_o`` and
``act_cand_o``) still runs between two ports of umt_regs_cand and umt_regs_desc through
the entry multiplexer. In the block both indices come from the enumerator's next state.
The enumerator loads the descriptor into its own register, and umt_regs_tables registers
the candidate entry after the copy select (register unit chapter, section Table copies).
The read registers add 11 flops to umt_regs_cand, 73 to umt_regs_desc, 33 to each RNTI
copy and 8 to the rest of umt_regs_tables. The cells in the table above were counted
before they were added.

umt_nodes_pattern keeps umt_nodes_least inside it. umt_nodes_sum (17,112 cells) stays in
the logic of umt_nodes itself.

umt_ratercv_ybuf, a flop array of 32 banks of 16 sums, is the largest of these runs. It
has no submodule, and with 350 pins it gains few port buffers, so it stays whole.

The sorter passes the list size to its order stage and every merge (Path-metric sorter
chapter). Its entry places the order stage as a macro and keeps the seven merges of the
tree in its own logic, because they are one module at two parameter sets and a macro is
named after its module (section Hierarchical runs). The merges also have runs of their
own at both parameter sets. Layout added 8% and 14% to the cells of the two merge runs,
so the sorter's run is close to the limit.

Earlier revisions laid the whole sorter out at list 4 (11,269 cells and 476 pins in the
flow's synthesis step) in place of a glue run at list 8. That glue had 37 cells behind
8,514 pins, and its one run was killed for memory in detailed route at 13.7 GB (section
Results). The wrapper of the formal chapter was simulated at list 4 with the 16-bit
metrics of that run, for 20,000 cycles of random requests with the nine properties as
assertions, and passed (``make formal-sim-pm_sort_layout``).

Glue runs
~~~~~~~~~

The logic of umt_engine, umt_engine_verdict, umt_crc, umt_sched, umt_ratercv,
umt_regs_tables and umt_regs outside their units is laid out in a glue run. The parent is read with its units as black boxes
(``SYNTH_BLACKBOXES``), and ``syn/pnr_glue.tcl``, sourced after the design is read
(``SYNTH_CANONICALIZE_TCL``), cuts every black-boxed instance out and turns its pins into
ports of the parent, named after the instance and the pin (``u_screen__rec_o``). A black
box must be a direct instance of the parent. The clock pin of a cut-out unit is dropped,
because no run lays out the block's clock tree and every run refers its ports to its own
tree (section Constraints). The reset pin stays, as an output that the parent's
``rst_ni`` drives, so that the glue run lays out and times its part of the reset net
with the unit's budget.

A glue run has few cells and many pins, so its die is sized by its pins. The IO placer
puts about 35 pins on a micrometre of die edge (section Flow settings), and the list
gives each glue run a utilization that leaves a margin of about a fifth over its pin
count, or a lower utilization where its cells and hold buffers need the room.

=================== ================================ ====== ======= ===========
Glue run            Black boxes                      Pins   Cells   Utilization
=================== ================================ ====== ======= ===========
umt_engine_verdict  umt_crc, umt_screen              6,015  4,027   30%
umt_engine          ratercv, codecfg, SCL core,      13,178 18,559  7%
                    verdict
umt_crc             umt_crc_paths                    4,375  16,318  40%
umt_sched           umt_sched_merge                  2,980  22,050  30%
umt_ratercv         umt_ratercv_ybuf                 791    15,060  40%
umt_regs_tables     umt_regs_cand, umt_regs_desc     1,510  12,002  40%
umt_regs            umt_regs_tables                  1,842  3,762   40%
=================== ================================ ====== ======= ===========

Pins are counted from the ports of the parent and of its cut-out instances (for the two
register runs, the pins that the IO placer placed). Cells are
those of the glue netlist after synthesis (``synth_stat.txt``), and for the units split
above those of section Run size. The figures of the flow's synthesis step in this chapter
were measured with that step alone, run inside the make file so that it takes the
settings of ``make pnr``, for example for the PE array's earlier glue at four path slices:

.. code-block:: none

   make BUILD=small --eval 'glue-synth: ; $(ORFS_PNR) WORK_HOME=<folder> \
     DESIGN_NAME=umt_scl_pe DESIGN_NICKNAME=umt_scl_pe_small \
     UMT_BLACKBOXES="umt_scl_pe_chan umt_scl_pe_path" UMT_TOP_PARAMS="NUM_PATHS 4" \
     UMT_UTILIZATION=24 <folder>/results/asap7/umt_scl_pe_small/base/1_2_yosys.v' glue-synth

The pins are the port bits of that netlist, which include the pins of the cut-out
instances. The utilizations of umt_engine, umt_crc and umt_ratercv were scaled from those
of the earlier pin placement (two tracks apart on M4 and M5) by the square of the gain in
pins per micrometre. With the denser pins umt_crc and umt_ratercv fit their pins at the
default utilization. umt_sched takes 30% for its congestion (section Settings per run).

The flow's synthesis puts a buffer on every net that runs from one port of a glue run to
another (``SYNTH_INSBUF``), so a net between two cut-out units costs a buffer and two
pins. A glue that is mostly such nets is wiring whose die the pins size, and its router
has little but those nets to route across it. The synthesis step gives these figures for
the glues of the sorter at list 8, umt_top, umt_engine and umt_scl_core:

============ ====== ====== ======= ===== ==========================================
Glue         Pins   Cells  Buffers Flops Layout
============ ====== ====== ======= ===== ==========================================
umt_pm_sort  8,514  4,238  4,201   14    hierarchical run
umt_top      7,707  4,099  4,081   1     glue run
umt_engine   13,178 18,559 3,202   4,798 glue run
umt_scl_core 21,632 22,989 12,078  1,995 hierarchical run
============ ====== ====== ======= ===== ==========================================

The SCL core's glue holds 12,078 buffers between its units beside 10,911 other cells, on
a die of 6% utilization that its 21,680 pins fix. Its one run was killed for memory in
detailed route at 23.2 GB (section Results). The PE array's glue at eight path slices
has 76,736 cells and 22,128 pins, of which its eight crossbar ports are 73,408 cells, and
cutting the crossbar ports out as well would give it 68,232 pins. The engine's glue is
mostly its own logic, and it stays a glue run, because its units include the SCL core,
which is itself a parent of macros (section Hierarchical runs).

Hierarchical runs
~~~~~~~~~~~~~~~~~

A parent whose glue would be bound by its pins is laid out with its units as hard
macros, as the blocks of a chip are. The list names the units in the column of macro
units, by the run names of their entries. Each unit is laid out in its own run as a
block, and after its final report the flow's abstract step (``generate_abstract``)
writes its abstract beside its results: a LEF view of its outline, pins and blockages
(``<module>.lef``) and a timing model at each corner (``<module>_WC.lib`` and
``<module>_BC.lib``) from its routed design and extracted parasitics. The parent reads the
abstracts as it reads the RAM macros. Its synthesis reads a unit from the model alone,
without the unit's source, so every instance is a black box with the ports of the
unit's own run and takes no parameter. The flow's macro placer places the instances in the
floorplan, and every later step times the parent against the models at both corners. The
parent's pins are its own ports only, and a net between two units runs from a pin of
one macro to a pin of the other. The parent's GDS takes in the units' own.

``make pnr`` lays out the list in order, and every unit comes before its parents. A
parent run first checks that the abstract of every unit it names is there, and stops with
the name of the missing one before it starts (``pnr umt_nodes: no abstract of
umt_nodes_pattern (umt_nodes_pattern.lef), run make pnr BUILD=small UNIT=umt_nodes_pattern
first``).
It also stops when two of its units share a module, because a macro is named after its
module. The summary fails a parent whose unit has no abstract and a unit that a parent
names and that left none.

The platform's rules route and extract M1 to M7, so the levels of the hierarchy divide
the layers. Each level routes below the one above it, which routes and straps over it on
the next layer up and drops its power vias onto the straps that the abstract gives as
power pins (``syn/pnr_pdn.tcl``). The abstract blocks every layer that the unit uses.

======================= ============= ================== ================ ==========
Level                   Signal layers Pins               Power straps     Power pins
======================= ============= ================== ================ ==========
block of standard cells M2 to M5      M4 and M5          M5, ring on M4   M5 straps
                                                         and M5
block with unit macros  M2 to M6      M4 to M6           M5 and M6        M6 straps
parent                  M2 to M7      M4 to M7           M5, M6 and M7    none
======================= ============= ================== ================ ==========

An entry that another names is laid out as a block, of standard cells or, when it names
units of its own, with unit macros. Other runs keep the platform's power grid. A RAM
macro inside any level connects to its M5 straps. There is no fourth level, so a block
with unit macros holds only blocks of standard cells, and a run stops with a message
when the list asks for more.

A block of standard cells has about 21 pin slots per micrometre of die edge, against 35
for other runs, because its pins are on M4 and M5 only. umt_scl_ctrl (3,118 pins) and
umt_scl_pe_xbar (5,765 pins) were therefore given utilizations of 25% and 12%, which give
them about a third and a fifth more slots than pins on the dies that their earlier runs
imply. At 12% two neighbouring pins of umt_scl_pe_xbar on M4, one track apart at the die
edge, were left shorted by the detailed router (section Results). Its entry placed its
pins two tracks apart at 4% under the earlier constraints, and that die failed setup
between two ports under the present ones, so the entry is back at 12% with its pins
one track apart. The other blocks have room to spare. Macros fill their own area, so the parents
are given 50% or 60%, which leaves channels of standard cells between the macros.

================ ======================== ========================================= ==========================
Entry            Level                    Macro units                               Logic of its own (cells)
================ ======================== ========================================= ==========================
umt_nodes        block with unit macros   umt_nodes_pattern                         20,546, with
                                                                                    umt_nodes_sum
umt_pm_sort      block with unit macros   umt_pm_sort_order                         40,394, with the seven
                                                                                    merges
umt_psum         block with unit macros   umt_psum_group, eight instances           31,634, with
                                                                                    umt_psum_info
umt_scl_pe       block with unit macros   umt_scl_pe_chan, and eight instances      3,320
                                          each of umt_scl_pe_lanes,
                                          umt_scl_pe_mem and umt_scl_pe_xbar
umt_scl_core     parent                   umt_scl_ctrl, umt_scl_pe, umt_nodes,      11,821
                                          umt_pm_sort, umt_psum, and four
                                          instances of umt_scl_core_beta
================ ======================== ========================================= ==========================

The cells of an entry's own logic are those of the modules that it does not place as
macros, in the kept hierarchy of ``make synth BUILD=small``. A macro unit may sit below
another module of the parent, which the parent's run then lays out with its own logic
(umt_scl_pe_path around the lanes and stage memories). The PE array's run wires the
operands of all eight paths into the eight crossbar macros (5,120 bits into each) over
its channels and the M6 layer above the macros, and it is the run most likely to be
congested.

umt_top is not laid out hierarchically. A parent places only blocks, and umt_engine would
have to be one. The SCL core below it is already a parent, and as a block with unit macros
the engine would lay out its own logic with all the logic below it that no block of
standard cells holds, about 158,000 cells, far past the run limit. A hierarchical entry
for umt_top would need two more levels, which the platform's M1 to M7 do not give. Its
entry is therefore a glue run with its five units cut out. Its own logic (the slot tick
register with its output inverter, the OR of the error flags and a tie cell) and the nets
between its units are laid out, and each such net runs as a wire from the pin of one unit
to the pin of another, because the flow removes the synthesis buffers between two ports.
Under the present constraints the run has 394 cells, 312 of them hold buffers (``make pnr
BUILD=small UNIT=umt_top`` on revision 7cd41d5). Its 7,707 pins fix the die. At 7% with
the pins one track apart, two shorts on M6 between pins of neighbouring tracks at the die
edge were left from the 27th iteration of the detailed router to the 46th, where the run
was stopped, so the entry takes 2% with the pins two tracks apart (8,948 pin slots). The
paths inside its units and between them are timed in ``make synth BUILD=small``, in which
umt_top is the top part (synthesis chapter).

Constraints
~~~~~~~~~~~

Every port of a run carries the block's port constraints from ``syn/constraint.sdc``, on
the 1,740 ps clock and with its own minimum and maximum delay. A run at depth k of the
layout hierarchy (below) sees ``rst_ni`` later than its data inputs.

===================================  ====================  ==============  ====================
Ports                                Maximum delay         Minimum delay   Drive or load
===================================  ====================  ==============  ====================
data inputs                          600 ps                20 ps           BUFx2 driving cell
data outputs                         600 ps                -50 ps          by class, below
``rst_ni``                           600 + 150 k ps        20 ps           BUFx2 driving cell
outputs of cut-out units (inputs     600 ps                50 ps           BUFx2 driving cell
of a glue run)
inputs of cut-out units (outputs     600 ps                -20 ps          0.51 fF
of a glue run)
reset pins of cut-out units          1,740 - 600 -         -20 ps          0.51 fF
(``<instance>__rst_ni``)             150 (k + 1) ps
===================================  ====================  ==============  ====================

Inside the block most unit ports face a register of the neighbouring unit, so a unit's
port paths are timed for setup with less time than they have in the block, and its
register-to-register paths do not depend on them. The constraint file has no timing
exception.

The minimum delays compose. Every run guarantees its outputs 50 ps of hold after its port
clock, and every run assumes that its inputs can change 20 ps after it, so a path between
two units has 30 ps to spare. The margin covers a difference of up to 30 ps between the
clock arrivals at the earliest registers of two units that exchange data, because each
run refers its ports to its own earliest register through the port clock latency
(below). The block's clock tree must therefore bring the clock to the earliest register
of every unit within 30 ps of every other unit's. umt_top is a glue run, so no run lays
out that tree, and this condition on it is checked by no run. At the pins of a unit that
it cuts out (``<instance>__<pin>``) a glue run takes the unit's side: it counts on the
50 ps of hold that the unit guarantees at its outputs and gives the unit the 20 ps that
the unit assumes at its inputs. A glue wire between two units therefore needs no hold
buffer and leaves their 30 ps untouched. A path that starts at a block input, at
``rst_ni`` or at a register of the glue and ends in a cut-out unit has no such margin,
because it is held only to the 20 ps that the unit assumes.

The port delays refer to ``clk_port``, a virtual clock with the period of ``clk_i``. In
the block, the register on the far side of a unit port hangs on the same clock tree as
the unit's own registers, so the ports are timed against a clock that arrives as late as
the tree does. The latency of ``clk_port`` is zero through synthesis and placement, where
``clk_i`` is ideal too. Once the clock tree is built, ``syn/pnr_repair.tcl`` sets its
source latency, before each timing repair of the clock tree and global route steps, to
the smallest clock arrival at a register or macro of the run (the run's insertion delay
to its earliest sink). Inputs and outputs take the same figure, so a path between two
ports keeps its budget and a path between a port and a register changes only by the
run's own skew. The figure is measured in every run and never set by hand. A run with
no register or macro (umt_scl_pe_xbar) has no tree and times only paths between two
ports, where the latency would sit at both ends, so its latency is zero. The figure reaches
the run's later constraint files, and the summary reports it (``port clock latency``)
and fails a run whose final constraints lack it.

Against the ideal edge of ``clk_i`` every registered input would need hold buffers for
the whole insertion delay, because its register sees the edge only after the tree. Timed
that way, umt_screen took 2,872 buffers in its passing run of section Earlier runs,
umt_llr_in needed 5,755 in its trial at 72% (section Settings per run), and both release
1.0 runs of umt_engine stopped at a buffer limit of 100% of the instances. Against the
port clock latency, on revision 108942a, the clock tree step of umt_llr_in measured 265.0
ps and inserted 1,903 hold buffers, and that of umt_engine measured 161.9 ps and inserted
3,040 (``make pnr BUILD=small UNIT=umt_llr_in``, ``UNIT=umt_engine``).

Reset release
"""""""""""""

The release of ``rst_ni`` is timed from the port of every run to every reset pin, for
recovery and removal, at both corners, with no false path. On its way to a unit the reset
crosses the glue and parent runs above it, up to four of them (umt_top, umt_engine,
umt_scl_core and umt_scl_pe above the PE array's units). The depth k of a run is 0 for
umt_top and for an entry that no other entry names, and one more than that of the
deepest entry that cuts its module out or places it as a macro. ``make pnr`` computes it
from the unit list with the summary script (``syn/pnr_summary.py --level``) and passes it
to the constraints (``UMT_RESET_LEVEL``), and the run's first line prints it (``reset
level 3`` for umt_crc).

A run at depth k sees ``rst_ni`` at 600 + 150 k ps. A glue run keeps the reset pin of
every unit it cuts out and must bring the reset there by 600 + 150 (k + 1) ps, the
arrival that the unit's own run assumes, so the budgets of the levels add up along the
net. A hierarchical run times the release into each macro through the ``rst_ni``
constraints of the macro's abstract, and the macro's own run times it from its pin with
its own budget. The minimum delays are those of the data ports, so the reset pin of a
cut-out unit must hold for the 20 ps that the unit assumes.

Each level has 150 ps. In the glue run of umt_crc (k = 3) on revision 9bb719c, with a
level of 120 ps, run to global route (``make pnr BUILD=small UNIT=umt_crc PNR_STAGE=grt``)
and timed in OpenROAD on its database with global-route parasitics, the path from
``rst_ni`` to the reset pin of umt_crc_paths took 100.6 ps at WC, most of it in hold
buffers, because in that run the pin had to hold for 50 ps at BC (+14.2 ps of hold at BC
after the repair of global route). A level therefore needs about 100 ps on a small glue
die, and the rest of its 150 ps is left for the wire across a larger one. The deepest runs
(k = 4) see ``rst_ni`` at 1,200 ps, which leaves them 540 ps for their own reset tree and
the recovery time. In the same run the tree to umt_crc's own reset pins took 216 ps from
its port at WC, with +680.9 ps of recovery slack and +56.8 ps of removal slack.

The abstract of a macro carries the release. The flow's abstract step writes its timing
models with OpenSTA's ``write_timing_model``, which turns the recovery and removal checks
behind ``rst_ni`` into a setup and a hold constraint of that pin against ``clk_i``. The
same command on the routed design of umt_regs_desc (``make pnr BUILD=small
UNIT=umt_regs_desc`` on revision cd18cf8, at k = 3), with its parasitics and zero source
latency as the abstract step sets them, gave a setup constraint of 160.3 ps and a hold
constraint of 64.5 ps at WC, and 88.0 ps and 40.3 ps at BC. That run passed with +449.9 ps
of recovery slack and +35.3 ps of removal slack at WC (+522.2 ps and +59.5 ps at BC) over
its 1,476 asynchronous pins.

Drive and load
""""""""""""""

Every data input and, in a layout run, ``rst_ni`` is driven by a BUFx2, which stands for
the port buffer that the flow puts on every output of the neighbouring unit, or for the
output driver of the peer block. The loads depend on the class of the port, which the
constraint file tells from the design name and the port name. A port of umt_top whose name
holds no ``__`` is a block port. A port named ``<instance>__<pin>`` is the pin of a
cut-out unit in a glue run, and every other port is a unit port.

======================  =========  ======================================================
Output                  Load       Reason
======================  =========  ======================================================
block port              9.1 fF     a peer's input pin (0.51 fF, the input of a BUFx2)
                                   over 50 um of wire beside the block
unit port               32.5 fF    the longest glue wire between two unit pins (186 um)
                                   and the next unit's port buffer
pin of a cut-out unit   0.51 fF    the unit's port buffer alone, because the glue run
                                   routes the wire to it itself
======================  =========  ======================================================

The glue wires were measured on the routed design of umt_top (``make pnr BUILD=small
UNIT=umt_top`` on revision 65c18c7, before these constraints), whose 3,085 nets between
unit pins are bare wires with a median of 56 um, a 95th percentile of 107 um and a longest
of 186 um. The longest stands for every unit output, because a unit run gives every output
the same load. Wire capacitance is 0.172 fF/um, the capacitances of M2 to M7 in the
platform's RC table weighted by the lengths of those nets on each layer (mostly M4 to M7).
The glue wires of umt_engine have not been measured.

The reset net has no buffers before placement, so ``make synth`` gives ``rst_ni`` an
input transition in place of a driving cell (synthesis chapter, section Flow settings).
Its 210 ps are the largest slew at a reset pin of the glue run of umt_crc above, at WC
(197 ps on average over its 39 reset pins). A layout run buffers the net itself.

The 50 ps that every output of a unit run guarantees costs hold buffers on its
registered outputs, one or two on each, so hold repair may add buffers up to half the
instances (``syn/pnr_repair.tcl``). The clock tree step of the glue run of umt_crc on
revision 9bb719c, where its 1,724 pins to umt_crc_paths (mostly registered) had to hold
for 50 ps as well, found 2,001 endpoints short of hold and stopped at the flow's limit
of 20% of the instances (3,446 buffers) with +4.7 ps left. With the limit of half the
instances (revision ca2ccf7) the same step inserted 5,789 buffers (24.7% more area) and
ended at +12.3 ps. The pins of cut-out units need only 20 ps, because they mirror the
unit's minimum delays, but a unit run with as many registered outputs needs as many
buffers.

Flow settings
-------------

=========================== ==========================================================
Setting                     Value
=========================== ==========================================================
Floorplan                   ``CORE_UTILIZATION = 40`` unless the list gives another,
                            die from the synthesized area, aspect ratio 1
Placement                   ``PLACE_DENSITY = 0.55`` unless the list gives another,
                            timing-driven global placement
RAM and unit macros         placed by the flow (``MACRO_PLACE_HALO = 2 2``), or by a
                            script that the list names (``MACRO_PLACEMENT_TCL``)
Power grid                  the platform's (M1 and M2 rails, M5 and M6 straps), or
                            that of the run's level in a hierarchy (section
                            Hierarchical runs)
Clock tree                  the flow's CTS, then setup and hold repair at both corners
Pins                        M4 and M6 horizontally, M5 and M7 vertically, or the
                            layers of a block (section Hierarchical runs), one
                            track apart unless the list gives more (``IO_PLACER_H``,
                            ``IO_PLACER_V``, ``PLACE_PINS_ARGS``)
Hold repair                 to 20 ps beyond zero (``HOLD_SLACK_MARGIN``), with up to
                            50% of the instances in buffers instead of the flow's
                            20%, against the port clock latency (section Constraints)
Route                       the flow's global and detailed router on M2 to M7, or to
                            M5 or M6 in a block, global route with the platform's
                            capacity adjustment of 0.25 on every layer,
                            or a larger one on M2 and M3 that the list gives
                            (``FASTROUTE_TCL``)
Corners                     WC (slow) for setup and BC (fast) for hold, NLDM
Parasitics                  OpenRCX extraction of the routed design
=========================== ==========================================================

The figures of the next paragraphs come from earlier runs, in which the ports were timed
against the ideal clock edge (section Constraints).

A glue run needed far more hold repair. Its registers are placed next to their pins on every side of
a die that the pins size, so the clock tree spans the whole die, and on ASAP7 wires its
insertion delay grows quickly with the die. The first run of umt_engine_verdict placed
its 6,016 pins two tracks apart on M4 and M5, on a die of 176.7 um. Its clock tree
reached the 1,563 sinks through five buffers, with 266.8 um of wire per sink on average.
Hold repair, which covers both corners, started from -435.1 ps on 1,576 endpoints and
stopped at its limit of 12,000 buffers with -171.9 ps left. The failing paths run from
the job port (``job_i``) into the registers that feed the cut-out umt_screen
(``u_screen__rnti_value_i``) and from the screen's record port (``u_screen__rec_o``)
into the record FIFO. Timed by hand in
OpenROAD on the placed design of that run, with the flow's clock tree command and
placement parasitics, their data arrives about 85 ps after the edge at BC through an
input buffer and the two gates of the load enable, while the clock arrives 216 ps to
537 ps after it at WC and up to 412 ps after it at BC.

The pins are therefore placed on four layers, one track apart, which gives about 35 pins
per micrometre of die edge instead of about ten. In the second run of
umt_engine_verdict (``make pnr BUILD=small UNIT=umt_engine_verdict``) the die shrinks
to 65.8 um at a utilization of 30% (9,356 pin slots), its clock tree has four buffers on
every path and 96.7 um of wire per sink, and hold repair starts from -129.0 ps on 1,575
endpoints and converges with 3,255 buffers (19.4% more area). In placements tried by
hand, with no timing repair, the worst hold slack after the clock tree was -187 ps with
the pins two tracks apart on the same layers (a die of 102.9 um) and -174 ps with them
one track apart. The detailed router of the second run needed 22 iterations to clear
the last spacing violation, between two pins one track apart (section Results).

Settings per run
~~~~~~~~~~~~~~~~

Five columns of the list set the layout of one run: the core utilization, the placement
density, the macro placement script, the least distance between pins in tracks and the
global-route capacity adjustment of M2 and M3. ``syn/config_small.mk`` takes them as
``UMT_UTILIZATION``, ``UMT_PLACE_DENSITY``, ``UMT_MACRO_PLACEMENT``, ``UMT_PIN_TRACKS``
and ``UMT_LOW_LAYER_ADJUSTMENT``, and a dash keeps the setting of the table above.
``syn/pnr_fastroute.tcl`` sources the platform's global-route settings and then derates
M2 and M3. The clock, the constraint file and the router's rules are the same for every
run.

umt_codecfg places at a density of 0.48, spreads its pins two tracks apart and derates M2
and M3 to 0.45. In its first run, with the default settings and the earlier pins, 11,709
violations were left after the first pass of the detailed router, 8,191 of them on M2,
2,517 on M3 and 669 on M4 and above. Global route had no overflow and used 55% of M2 and
M3 but 4.4% of M6 and 1.9% of M7, and in its guides the busiest 10 um square of M2 carried
1.5 times the median. Global placement took ten routability passes and ended with 0.32% of
its tiles overflowed. The detailed router took 37 minutes a pass with three cores and
reached 10.3 GB.

With a density of 0.48 and the pins two tracks apart, run to global route with the
first run's netlist (``make pnr BUILD=small UNIT=umt_codecfg PNR_STAGE=grt``, M2 and M3
at the platform's 0.25), global placement met its routability target after one pass with
0.16% of its tiles overflowed. Global route had no overflow and 10% less wire
(278,498 um), but M2 stayed at 55% and the busiest square of its guides at 1.5 times the
median, so spreading the cells alone does not relieve M2. Global route by hand in
OpenROAD on the clock-tree database of that run, with M2 and M3 derated to 0.45, moved
24% of the M2 demand and 20% of the M3 demand to M4 to M7, with no overflow and 0.4%
more wire (0.55 moved 37% and 29%, with 0.7% more wire). A floorplan made with the
derating carries it into the database of the later steps (48% less M2 capacity instead
of 28%). The second run, with these settings, passed in 39 minutes at a peak of 9.7 GB
(section Results).

umt_crc_paths and umt_sched were congested in global route at the pins of their widest
buses (``surv_bits_i``, and ``job_o`` with ``rnti_pool_i``), in two runs each at 40%
(section Results). In umt_crc_paths, pins two tracks apart halved the overflow
(3,832 to 1,970), so its entry keeps that spacing and takes a utilization of 28%, which
gives a die edge a fifth longer and 43% more core area per cell. In umt_sched the same
spacing made global route worse (GRT-0232, congestion too high to finish, after GRT-0116
with the pins one track apart), so its entry returns to one track and takes 30%, for an
edge 15% longer and a third more core area per cell. umt_sched passed with it under the
earlier constraints and missed under the present ones, and umt_crc_paths passes under
both (section Results).

umt_scl_pe_chan and umt_sched_merge run at a utilization of 55% and a placement density
of 0.65. Their first runs, at the defaults, routed with no violation and failed setup at
WC only on paths between two of their ports (``read_chunk_i`` to ``read_b_o``, and
``dec_rdata_i`` to ``dec_wdata_o``), whose wire runs from one die edge across the
placed logic to another. A smaller die shortens that wire, and the denser placement
keeps the cells of those paths closer together.

umt_engine ran at 26% and then 28% in release 1.0, where both runs stopped in the clock
tree step when hold repair reached its buffer limit on the registers fed from the pins of
its cut-out units. On the RTL of revision a205319 it ran at 28% with its pins one track
apart and then at 7% with its pins two tracks apart (section Results). The first stopped
in global route with congestion at the pins on M6 and M7, and the second, whose die is
twice as wide, stopped in the clock tree step at the buffer limit again, because its
registers' clock arrivals spread over a wider tree than the port reference (the smallest
arrival) covers. The entry keeps the second setting.

umt_llr_in runs at a utilization of 55% with its macros placed by
``syn/pnr_macro_pairs.tcl``, and with M2 and M3 derated to 0.45. Its eight macros
(fakeram7_2048x39, 20.3 um by 166.6 um) have their 92 signal pins on one long edge on
M4, block M1 to M4 over their whole area and take 27,096 um2 of its 29,027 um2, so at 40%
the die was 271 um a side. The flow's
macro placer set them in one row along the bottom edge, 4 um apart, and six of the
eight pin edges faced the blocked edge of the next macro across that gap. The standard
cells (5.5% of the core) went mostly into the 76 um between the two banks, beside about
1,000 of the 1,273 pins, and partly to the left edge above the macros, joined to the
rest over the macros on M6. Global route used at most 7% of any layer, without overflow,
yet the detailed router grew from 4.0 GB at 10% of its first pass to 10.1 GB at 20%,
with no violation so far. At the same point umt_codecfg, with a third more nets on an
eighth of the die area, took 5.8 GB. The script places the macros in one row along the
top of the core, two by two with their pin edges facing one channel, so that the logic
and the pins share the strip below the macros and the four channels.

Run to global route with the first run's netlist (``make pnr BUILD=small UNIT=umt_llr_in
PNR_STAGE=grt``), the die was 213 um a side (38% less area than at 40%), with channels of
8.8 um and the macros 5 um from the core edge. Global placement met its routability target
after one pass, and global route had no overflow and used at most 18% of a layer (M3),
with 223,727 um of wire against 222,119 um. The cells also filled the rows above and
beside the macros, though, and the clock tree reached some registers 710 ps after the
edge, where the first run's worst skew pair showed 530 ps. The hold buffers on the input
paths then cost setup. After the repair of global route, one path from ``s_axis_tdata_i``
through 25 hold buffers into ``beat_zero_q`` failed by 34 ps, where the first run met
setup by 3.5 ps, so the second attempt may route within memory and still fail setup on
that path. The same script with the macros 1 um from the edge (no rows above or beside
them) at 72% failed in the clock tree step, because detailed placement found no room for
the last of 5,755 hold buffers. The memory of the detailed router was not measured. It is
expected well below that of the first run, with 38% less die area, the macro pins in 8.8
um channels instead of 4 um gaps and no wire crossing the macros from a second group of
cells, but it is not known how it depends on these.

The second run of umt_llr_in, at 65%, left 5,203 violations after the first pass of
its detailed router (45 minutes, 10.3 GB) and was stopped in the second (section
Results). At 55% the channels between the macro pairs widen from about 9 um to about
13 um, and the derating of M2 and M3 moves wiring up as it did for umt_codecfg, whose
first pass had left 8,191 of its 11,709 violations on M2. With these settings it
passes (section Results).

umt_psum places its eight umt_psum_group macros with ``syn/pnr_macro_sides.tcl`` at the
default utilization. A umt_psum_group abstract is 55.8 um square, blocks M1 to M5 and has
133 signal pins, 82 on its left edge, 48 on its top edge and three on the others. The
script sets the macros in two lines along opposite edges of the core. One master is split
over the two lines, and two masters take a line each. The macros of a line are spread
with equal channels between them and to the core edges, and the line is set back from its
edge by the same width, so every edge of a macro faces a channel. The lines are rows
along the bottom and top of the core when the top and bottom edges of the masters carry
more pins, and columns along the left and right otherwise. Each macro is mirrored so that
its edge with more pins faces the logic between the lines. The umt_psum_group macros
therefore stand in two columns of four with their left edges toward the middle, and M6,
a horizontal layer, crosses the columns to the pins on the left and right die edges. At
40% the die is 268.1 um a side, the channels are 8.55 um wide and 137.4 um are left
between the columns.

The first run placed the macros with the flow's macro placer at 40% and stopped in
global route with congestion (GRT-0116). The placer set four macros in a column 2 um from
the left core edge, with gaps of 31 um, 4 um and 4 um between them, three along the
bottom edge and two more above the right end of that row. The left column kept its pin
edges toward the die edge, where the IO placer had put 598 bits of ``info_o``, 120 of
``upd_beta_i`` and 86 of ``upd_info_i``. The bottom die edge held another 634 bits of
``info_o`` and 128 of ``rd_beta_o``, which could reach the logic only through the gaps of
the bottom row, because no vertical layer crosses a macro. Of the 20,000 overflowed edges
that the congestion report lists, 17,210 lie within 62 um of the left core edge, over and
between the macros of the column, 2,790 lie over and beside the other macros and none
lie in the logic. ``info_o`` (1,312 bits from umt_psum_info) is named in more of them
than any other net.

The settings below were compared by running the entry to global route in the same way
as umt_regs_tables (``make pnr BUILD=small UNIT=umt_psum PNR_STAGE=<step> PNR_RESUME=1
NUM_CORES=2``, for the steps synth, floorplan, place, cts and grt), on revision 5f15468
with the umt_psum_group abstract of the first run. The first row is that run. Slacks are
those after the repair that follows global route, in ps.

================ =========== ======== ======== ========== ======== ======= ========= ====== =====
Macro placement  Utilization Die (um) Channels Total      On M2    On M3   Wire (um) Setup  Hold
                                      (um)     overflow
================ =========== ======== ======== ========== ======== ======= ========= ====== =====
flow's macro     40%         268.1             58,285     31,322   22,931  698,456
placer
two columns,     40%         268.1    8.55     0          0        0       511,426   +1.0   +22.4
equal channels
two columns,     35%         286.5    12.22    0          0        0       521,361   +1.0   +20.7
equal channels
================ =========== ======== ======== ========== ======== ======= ========= ====== =====

The first run also had an overflow of 2,334 on M4, 1,147 on M5 and 551 on M6. With the
columns, global route cleared the overflow of its first pass in eight extra iterations at
40% and in six at 35%. At 40% it used 15.1% of M2, 20.1% of M3 and 4.6% of M6, against
23.4%, 26.0% and 3.8% in the first run. The IO placer put 1,092 of the 2,141 pins on the
left and right die edges, behind the columns, and their nets reach the logic over the
macros on M6 and through the channels. The worst setup path at both utilizations runs
from ``upd_parent_i`` through the carry chain to ``carry_i`` of a umt_psum_group macro,
whose model takes a setup time of 428 ps. The entry takes 40%, which gives less wire and
more hold margin on a smaller die. The runs took 19 and 21.5 minutes from synthesis to the
end of global route, at peaks of 1.7 GB and 1.9 GB. Detailed route was not run.

umt_nodes and umt_pm_sort each place one unit macro. Their first runs under the present
constraints left it to the flow's macro placer at 40% and stopped in global route with
most of the overflow on M2 and M3 (section Runs under the present constraints), the
layers that a macro blocks. Their entries now take ``syn/pnr_macro_middle.tcl`` at 50%,
the utilization of umt_scl_pe and umt_scl_core. The script centres the macro on the site
grid, so that each of its four pin edges faces a channel of the same width, and stops
when a channel would be under 5 um. From the cell counts of synthesis the channels come
to about 30 um in umt_nodes and 38 um in umt_pm_sort, three to four times those that
cleared umt_psum.

A third hierarchical attempt at umt_regs_tables, as a block with its six table copies as
unit macros, was run to global route only. Its copies were placed in two rows, in the way
that ``syn/pnr_macro_sides.tcl`` places two masters with more pins on their top and bottom
edges (144 against 119 for the two masters together). The three umt_regs_cand copies
stood along the bottom of the core and the three umt_regs_desc copies along the top, each
turned so that whichever of its top and bottom edges has more pins faced the logic between
the rows. At 40% the die is 177.4 um a side, the channels are 12.0 um wide in the
umt_regs_cand row and 13.0 um in the umt_regs_desc row, and 66.7 um are left between the
rows.

Both earlier runs of the entry used the flow's macro placer and stopped in global route
with congestion (section Results). In the second, at 45%, the placer set the umt_regs_desc
copies in a row along the top of the core, 4 um apart and 2 um from its edge, and the
umt_regs_cand copies along the bottom. A umt_regs_desc abstract has 209 signal pins on
all four edges (65 on the top, 61 on the bottom, 48 on the left and 35 on the right) and
blocks M1 to M5, so only M6, a horizontal layer, can cross it. Every overflowed edge of
that run lay in the umt_regs_desc row or within 3 um below it, and none in the logic,
which was placed as a block of about 60 um by 65 um in the middle of the core. The 341
pins on the top die edge (210 bits of ``rnti_set_o`` and 70 of ``desc_o`` among them) and
the pins on the top edges of the macros could reach the logic only through the two 4 um
gaps and the 32 um at the right end of the row, and the derating of M2 and M3 took
capacity from those gaps as well.

The settings were compared by running the entry to global route, one step of the flow
at a time with two cores (``make pnr BUILD=small UNIT=umt_regs_tables PNR_STAGE=<step>
PNR_RESUME=1 NUM_CORES=2``, for the steps synth, floorplan, place, cts and grt), on
revision be92372 with the settings of each row in the list entry. Its units are those of
revision 9ca5dfd. The first two rows are the runs of section Results, and only the
overflow of the run at 60% is known.

======================= =========== =========== ======== ========== ======== ======= =========
Macro placement         Utilization M2 and M3   Die (um) Total      On M2    On M3   Wire (um)
                                    adjustment           overflow
======================= =========== =========== ======== ========== ======== ======= =========
flow's macro placer     60%         0.25                 4,218      1,079    2,781
flow's macro placer     45%         0.45        167.3    18,569     4,708    11,490  261,215
flow's macro placer     40%         0.25        177.4    871        494      329     192,175
two rows, equal         45%         0.25        167.3    0          0        0       157,525
channels
two rows, equal         40%         0.25        177.4    0          0        0       166,671
channels
======================= =========== =========== ======== ========== ======== ======= =========

At 40% the flow's placer stacked the umt_regs_desc copies in a column along the left core
edge and the umt_regs_cand copies along the right, again 4 um apart, and the overflow
lay in and beside the umt_regs_desc column. With the rows, global route cleared the
overflow of its first pass in three extra iterations at either utilization. At 40% it
used 13.5% of M2 and 12.8% of M3, against 30.0% and 32.0% with the flow's placer at 45%,
and 15.3% and 14.7% with the rows at 45%, whose channels are 9.5 um and 10.5 um wide.
Both runs with the rows took 11 minutes 29 seconds from synthesis to the end of global
route, at a peak of 1.0 GB.

After the repair that follows global route, setup failed at WC by -263.0 ps at 40% (TNS
-15,589.8 ps) and by -253.5 ps at 45% on the 82 bits of ``desc_o``, from ``desc_idx_i``
through the ``act_index_i`` to ``act_desc_o`` arc of a umt_regs_desc macro (420.2 ps) and
the copy multiplexer, between two ports of the run. The port delays leave such a path 540
ps, and the arc and the multiplexer alone take more, so no layout setting meets it. In
umt_regs_tables the candidate entry and the RNTI tables are registered after the copy
select, and the descriptor entry is not. Hold was met after global route (+28.1 ps at 40%
and +24.0 ps at 45%).

The entry is now a glue run of its candidate and descriptor copies (section Glue runs).
There the arc of a copy is timed in the copy's own run and the copy multiplexer in the
glue, each as a path between two ports with the port delays at both ends.

umt_scl_ctrl passed its fourth run with the default settings and its pins on four layers.
As a block its pins are on M4 and M5 only, so its entry takes a utilization of 25%
(section Hierarchical runs).

Reported figures
----------------

``syn/pnr_summary.py`` prints one line per unit from the flow's own reports: the
metrics of the detailed route and final report steps (``5_2_route.json`` and
``6_report.json`` in the run's logs), the worst setup and hold path of the final report
(``6_finish.rpt``), the clock of the final constraints (``6_final.sdc``) and the time
line of every step log. The final report times the routed design with its extracted
parasitics at both corners, and each slack is the worst of the two.

=============== ==================================================================
Column          Source
=============== ==================================================================
cells           standard cells other than tap, filler and end cells
area            standard cells and macros, um2
util            that area over the core area
macros          RAM and unit macros
routed          nets of the detailed router
drc             violations after the last iteration of the detailed router
setup, tns      worst setup slack and total negative slack, ps
hold            worst hold slack, ps
wall            sum of the elapsed times of the steps
peak GB         largest peak memory of a step
=============== ==================================================================

The routed column is printed as the detailed router reports it and is not compared with
the number of nets in the design.

Below its line, the summary names the corner, start point and end point of the worst
setup and hold path, taken over every path group and corner of the final report, and a
path whose slack differs from the metric's fails the unit. The final report holds the
recovery and removal checks in their own path group (``asynchronous``), so the setup and
hold columns include them, but it gives each group at its worst corner only. After the
final report, ``syn/pnr_reset_report.tcl`` therefore writes ``6_reset.rpt`` with the worst
recovery and removal path at each corner, the number of asynchronous pins and the worst
path from ``rst_ni`` at each corner, which also reaches the reset pins of cut-out units
and the ``rst_ni`` constraints of macros. The summary prints these below the line. It
fails a run whose report is missing, lacks a line, lacks a check at a corner while the run
has asynchronous pins, finds no path from ``rst_ni`` at a corner while the run has
asynchronous pins or reset pins of cut-out units, or disagrees with the final report's
``asynchronous`` group, and a run with negative recovery or removal slack at either
corner.

The summary also computes the reset level of every entry from the present unit list and
prints it with the maximum delays of ``rst_ni`` and of the reset pins of cut-out units
in the final constraints. A run whose delays are not the budgets of its level (section
Constraints) fails, which catches a run resumed with ``PNR_RESUME=1`` or made before the
list changed. A run without an ``rst_ni`` port has no input delay to compare, and its
line says so. A final constraint file fails the run when it lacks the delay of a port
that ``6_reset.rpt`` finds, when a port with a delay, a driving cell, an input transition
or a load lacks the minimum or the maximum delay of its direction at either edge (a reset
pin of a cut-out unit among them), or when one of those lines does not parse. OpenSTA
writes one line without ``-min`` and ``-max`` when both delays of a port are equal, and
such a port fails too because its delays are not separate. A port with none of those
lines is not seen by this check. A hierarchical run also names its macro units, and the
abstracts are checked as section Hierarchical runs says. The detailed route step of the
flow stops with an error when a net is left unrouted, so a unit with a final report has
every net routed. A unit passes with no router DRC violation, the 1,740 ps clock and no
negative setup or hold slack. A missing report, metric or path, a line that does not
parse or a step that did not finish fails the unit. ``make pnr`` fails when any unit
fails.

Results
-------

Runs under the present constraints
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The drives and loads, the minimum delays and the reset levels of section Constraints
apply to every entry, so every entry runs again, and each earlier result below is out of
date. The runs below were made with ``make pnr BUILD=small UNIT=<run>`` on clean clones of
the revisions in the table on an eight-core machine. These revisions hold the RTL of
revision ff179e8, with the ENUM_BUDGET mend of umt_sched, and the constraints of revision
7cd41d5 or, for runs without the pin of a cut-out unit, the same constraints in an
earlier wording (cd18cf8). Revision 0ea194f words the same constraints once more, with the
ports classified once, and OpenSTA writes the same constraints from it. The runs on the
earlier revisions had three cores each, three or four at a time beside synthesis, test and
CI runs, and those on 0ea194f three or four cores each, two at a time, beside a CI run
pinned to two or four cores, but for umt_scl_pe_lanes, which ran last with eight cores.
Revision 2fffd60 has the RTL and constraints of 0ea194f, and its runs had four cores
each, two at a time, with no other run of the flow beside them. umt_scl_pe_lanes ran on
it again, so that umt_scl_pe can find its abstract in the same work folder, and gave the
same cells and slacks. The runs were judged by the summary of their revision. The summary
of revision 60236d4, unchanged up to 2fffd60, which also checks the reset budgets against
each entry's level (section Reported figures), passed every run of the table that passed
before it. The summary of revision a3e9a7e, which also fails a run whose constraints leave
the reset pin of a cut-out unit without a maximum output delay, gives the runs on 2fffd60
the same verdicts. It was not run on the earlier runs, whose work folders are gone.
Revisions 5d9f55e and 5d5033b also have the RTL and constraints of 0ea194f, and differ
from 2fffd60 in documents and in the entries of umt_scl_pe_xbar, umt_nodes and
umt_pm_sort in the unit list. Their runs had four cores each, two at a time, on a
machine on which umt_psum_group, run again so that umt_psum could place its abstract,
gave the cells and slacks of its run on 2fffd60 in 0:43:40 against 0:19:39. They were
judged by the summary of revision 808b5b7, which also fails a run whose constraints give
a port a delay, a drive or a load without separate minimum and maximum delays at both
edges (section Reported figures). Every port of umt_psum_group and umt_scl_pe_xbar has
them.

=========================== ======= ===== ====== ==== ====== ===== ======== ======= ======= ======= ==== =============================
Run                         Tree    Level Cells  DRC  Setup  Hold  Recovery Removal Port    Wall    Peak Verdict
                                                                                    latency         GB
=========================== ======= ===== ====== ==== ====== ===== ======== ======= ======= ======= ==== =============================
umt_regs_desc               cd18cf8 3     5,244  0    +70.5  +27.1 +449.9   +35.3   79.8    0:14:39 3.7  pass
umt_top                     7cd41d5 0     394    0    +35.0  +15.1 +1,109.9 +24.3   0.1     0:17:18 5.9  pass
umt_regs_cand               cd18cf8 3     5,621  0    +1.5   +27.4 +443.1   +44.7   79.5    0:15:40 6.2  pass
umt_sched                   7cd41d5 1     none   none none   none  none     none    none    none    none fail, global-route congestion
umt_pm_sort_merge           e7b7e4b 0     5,757  0    +293.3 +35.8 none     none    70.9    0:13:49 2.7  pass
umt_screen                  23bf310 3     13,047 0    +492.4 +27.8 +532.8   +31.7   98.1    0:27:22 4.3  pass
umt_pm_sort_merge_normalize e7b7e4b 0     6,655  0    +160.2 +28.1 none     none    75.2    0:20:53 2.9  pass
umt_sched                   555b16d 1     none   none none   none  none     none    none    none    none fail, global-route congestion
umt_out                     7cd41d5 1     16,138 0    +82.8  +22.4 +758.1   +50.2   105.0   0:38:17 5.5  pass
umt_regs_tables             23bf310 2     16,532 0    +3.8   +23.9 +102.8   +44.9   104.0   0:41:04 5.3  pass
umt_engine_verdict          e7b7e4b 2     12,707 0    +53.3  +23.6 +741.7   +48.4   96.2    0:28:16 4.4  pass
umt_regs                    23bf310 1     4,666  0    +36.8  +23.5 +489.1   +29.4   77.4    0:13:22 2.4  pass
umt_scl_core_beta           0ea194f 3     8,246  0    +453.4 +30.7 none     none    73.3    0:24:24 3.4  pass
umt_crc_paths               0ea194f 4     28,188 0    +144.4 +22.0 +451.4   +64.1   142.7   1:07:20 9.3  pass
umt_crc                     0ea194f 3     19,698 0    +81.1  +15.5 +550.4   +59.3   108.7   0:47:24 6.6  pass
umt_ratercv                 0ea194f 2     17,776 0    +65.4  +18.8 +535.7   +50.2   108.3   0:19:36 6.1  pass
umt_llr_in                  0ea194f 1     17,962 0    +117.5 +27.3 +528.9   +55.1   200.4   0:49:24 11.1 pass
umt_codecfg                 0ea194f 2     31,784 0    +147.0 +24.1 +412.9   +45.7   128.4   0:56:33 10.0 pass
umt_ratercv_ybuf            0ea194f 3     35,772 0    +50.4  +15.2 +556.9   +54.7   156.2   1:09:51 12.4 pass
umt_scl_pe_lanes            0ea194f 4     19,216 0    +73.2  +23.5 +457.6   +55.3   102.5   0:22:24 7.5  pass
umt_scl_pe_xbar             2fffd60 4     14,232 0    -151.8 +40.2 none     none    0.0     0:26:22 6.3  fail, setup
umt_pm_sort_order           2fffd60 4     28,341 0    +247.2 +22.8 none     none    122.4   0:49:27 10.1 pass
umt_nodes_pattern           2fffd60 4     33,293 0    +113.5 +19.3 +431.4   +90.8   149.5   0:36:49 10.8 pass
umt_nodes                   2fffd60 3     none   none none   none  none     none    none    none    none fail, global-route congestion
umt_scl_pe_mem              2fffd60 4     24,216 0    +58.6  +17.3 +411.9   +78.9   129.6   0:29:27 9.0  pass
umt_pm_sort                 2fffd60 3     none   none none   none  none     none    none    none    none fail, global-route congestion
umt_scl_pe_chan             2fffd60 4     24,688 0    +177.6 +31.8 none     none    115.1   0:34:37 8.2  pass
umt_scl_pe_lanes            2fffd60 4     19,216 0    +73.2  +23.5 +457.6   +55.3   102.5   0:20:16 6.3  pass
umt_psum_group              2fffd60 4     9,409  0    +99.9  +43.0 none     none    76.4    0:19:39 4.3  pass
umt_psum_group              5d9f55e 4     9,409  0    +99.9  +43.0 none     none    76.4    0:43:40 4.4  pass
umt_scl_pe_xbar             5d5033b 4     14,005 4    -12.4  +37.2 none     none    0.0     1:24:37 3.5  fail, setup and DRC
umt_psum                    5d9f55e 3     none   none none   none  none     none    none    none    none fail, killed for memory
=========================== ======= ===== ====== ==== ====== ===== ======== ======= ======= ======= ==== =============================

Setup, hold, recovery and removal are the worst of both corners in ps, the level is the
reset level of section Constraints, and the port latency is the one in the run's final
constraints, in ps. The merges of the sorter and umt_scl_core_beta keep no register with
an asynchronous reset after synthesis, so they have no recovery or removal check.
umt_regs_cand's worst setup path runs between two ports, from ``act_index_i`` to
``act_cand_o``, which now drives the load of a unit output. umt_screen inserted 1,099
hold buffers in its clock tree step, where it inserted 435 under the earlier minimum
delays. In the glue runs of umt_top, umt_engine_verdict, umt_crc and umt_ratercv the worst
setup path is the release of ``rst_ni`` to the reset pin of a cut-out unit, within its
level's 150 ps.

umt_sched missed in both of its runs. At 30%, where it had passed under the earlier
constraints, its clock tree step inserted 2,392 hold buffers and global route stopped with
a total overflow of 21 (10 on M6 and 7 on M4). At 25% it inserted 2,285 and global route
stopped with 244 (138 on M6 and 66 on M4), at the pins of the larger die. Best figure:
a total overflow of 21 in global route at 30%, where its list entry stays. Its paths are
timed in ``make synth``, which passes, so the miss is one of the unit run's routing.

umt_scl_pe_xbar, which has no register, routed at 4% with its pins two tracks apart
and failed setup at WC by -151.8 ps (TNS -50,920.8 ps) from ``ptr_i`` to ``b_o``, where
its run under the earlier constraints failed by -91.8 ps. 640 endpoints still missed
after the repair of global route. The path is the pointer's buffer tree across the die
of 146.5 um, whose pins set its size, into the mux and the load of a unit output,
within the 540 ps that the port delays leave between two ports. Its second run, at 12%
with its pins one track apart, had a die of 85.4 um and failed setup at WC by -12.4 ps
(TNS -106.3 ps) from ``ptr_i`` to ``a_o``. Its detailed router left four violations, a
short and three end-of-line keep-outs on M4 between the pins of ``phys_b_i[2452]`` and
``phys_b_i[264]`` at the left die edge, the same fault as in its run at 12% under the
earlier constraints. Best figure: -12.4 ps of setup with four router violations at one
pair of pins, at 12%, where its list entry stays. The crossbar has missed twice under
the present constraints and is listed in the known issues.

umt_psum, with its eight umt_psum_group macros in two columns (section Settings per
run), finished global route with no overflow and 515,722 um of wire on its die of 268.1
um, and was killed for memory in the first pass of its detailed router. With four
threads the router's memory rose from 7.9 GB at 10% of the pass to 18.9 GB at 20%, and
the kernel stopped it at 20.9 GB, after 40% with 3,325 violations, beside another layout
run of 3.4 GB. The run was continued twice from global route (``PNR_RESUME=1``), beside
a CI run on the other four cores. With two threads it was stopped at 14.9 GB after 10%
of the same pass, and with four at 21.7 GB after 50%, with 6,217 violations. Under the
earlier constraints its second run had been killed at 14.7 GB in the same step. The
router needs more than 21.7 GB with these settings, which leaves nothing for other work
on a 24 GB machine. umt_psum passed on the RTL of release 1.0 as a glue run with its
groups cut out, at 10.1 GB (section Earlier runs), so a glue run is the next attempt.

umt_nodes and umt_pm_sort, the two blocks with unit macros that ran, stopped in global
route (GRT-0116) at the default 40%. umt_nodes, with its umt_nodes_pattern macro, ended
with a total overflow of 124,504, 45,731 on M2 and 73,461 on M3, after 16 minutes of
global route. umt_pm_sort, with its umt_pm_sort_order macro, ended with 320,118, 131,005
on M2 and 146,872 on M3, after 1 h 51 min. umt_nodes had passed at the same settings on
an earlier tree as a glue run with umt_nodes_pattern cut out (first table of section
Earlier runs), and umt_pm_sort had not run with its macro before. The overflow is on the
low layers, which the macros block and the logic of their own shares. These were their
first runs under the present constraints.

Runs with the port clock latency
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The port reference of section Constraints, the hold margin of section Flow settings, the
hierarchical entries and the registered feedthroughs (register unit, scheduler and SCL
core chapters) make every earlier result below out of date, so every entry of the list
runs again. Revision a205319 holds the RTL of the registered feedthroughs and of the PBCH
mode. Later revisions changed a design assertion of umt_llr_in, which synthesis does not
read, the layout list and documents, so the runs on revisions a205319, d8110f7, 5cd6502
and 9ca5dfd lay out the same unit sources. They were made with ``make pnr BUILD=small
UNIT=<run>`` on clean clones, three cores each (two for umt_top), two to four at a time
beside the other release runs and ``.ci/run`` on an eight-core machine, and were judged
by the summary of their time, which had no reset report.

=========================== ======= ====== ==== ====== ===== ======= ======= ==== ================================
Run                         Tree    Cells  DRC  Setup  Hold  Port    Wall    Peak Verdict
                                                             latency         GB
=========================== ======= ====== ==== ====== ===== ======= ======= ==== ================================
umt_screen                  a205319 12,510 0    +455.1 +21.1 99.0    0:25:30 4.2  pass
umt_out                     a205319 16,092 0    +133.0 +23.7 105.4   0:39:17 5.4  pass
umt_crc                     a205319 16,705 0    +284.5 +22.9 108.3   0:41:06 6.3  pass
umt_sched_merge             a205319 31,456 0    +90.0  +19.3 159.0   1:21:11 9.5  pass
umt_sched                   a205319 29,739 0    +94.6  +13.5 170.9   1:32:46 10.7 pass
umt_regs_cand               a205319 5,589  0    +15.2  +23.6 78.5    0:16:40 2.5  pass
umt_regs_desc               a205319 5,213  0    +130.2 +24.4 78.8    0:14:36 2.5  pass
umt_regs_tables             a205319 none   none none   none  none    none    none fail, global-route congestion
umt_regs_tables             9ca5dfd none   none none   none  none    none    none fail, global-route congestion
umt_regs                    9ca5dfd none   none none   none  none    none    none not run, no abstract of its unit
umt_llr_in                  9ca5dfd 17,992 0    +248.4 +31.5 200.0   0:49:39 11.2 pass
umt_scl_core_beta           9ca5dfd 8,251  0    +478.5 +26.7 75.1    0:23:54 3.5  pass
umt_pm_sort_merge           9ca5dfd 5,711  0    +411.8 +30.3 70.8    0:10:31 2.6  pass
umt_pm_sort_merge_normalize 9ca5dfd 6,590  0    +238.6 +27.3 75.4    0:10:32 2.9  pass
umt_top                     d8110f7 none   2    none   none  none    none    none stopped in detailed route
umt_top                     5cd6502 74     0    +424.6 +30.0 0.1     0:13:04 5.6  pass
umt_engine_verdict          be92372 9,274  0    +353.4 +22.8 95.3    0:23:57 5.9  pass
umt_psum_group              be92372 9,398  0    +227.9 +30.7 76.1    0:50:07 7.4  pass
umt_engine                  be92372 none   none none   none  172.1   none    none fail, global-route congestion
umt_scl_pe_xbar             a68477e 13,763 4    +5.8   +79.2 0.0     0:54:27 4.3  fail, 4 router DRC violations
umt_ratercv_ybuf            a68477e 35,797 0    +54.2  +17.9 155.9   1:22:41 12.2 pass
umt_psum                    8e4fde8 none   none none   none  none    none    none fail, global-route congestion
umt_regs_cand               8e4fde8 5,603  0    +20.7  +25.7 78.7    0:12:08 4.1  pass
umt_regs_desc               80c57e1 5,220  0    +118.8 +24.2 79.2    0:09:39 2.8  pass
umt_regs_tables             80c57e1 16,484 0    +97.2  +20.2 101.7   0:17:52 5.5  pass
umt_regs                    80c57e1 4,540  0    +195.8 +26.0 76.6    0:09:38 2.6  pass
umt_engine                  80c57e1 none   none none   none  282.2   none    none fail, hold buffer limit
umt_scl_pe_lanes            80c57e1 18,736 0    +97.1  +25.3 101.5   0:36:37 5.9  pass
umt_ratercv                 80c57e1 17,603 0    +258.8 +24.1 106.4   0:27:20 6.0  pass
umt_codecfg                 80c57e1 31,697 0    +115.5 +18.4 127.0   0:50:49 10.0 pass
umt_crc_paths               bad7fcd 26,894 0    +178.8 +18.2 144.4   0:30:35 9.3  pass
umt_scl_pe_xbar             80c57e1 14,082 0    -91.8  +79.8 0.0     0:28:57 6.0  fail, setup
umt_psum                    bad7fcd none   none none   none  none    none    none killed for memory in detailed route
=========================== ======= ====== ==== ====== ===== ======= ======= ==== ================================

Setup and hold are the worst of both corners in ps, and the port latency is the one in
the run's final constraints, in ps. umt_sched passed at 30% with its pins one track apart,
where both of its release 1.0 runs stopped in global route for congestion, and
umt_sched_merge passed with its registered read, where its release 1.0 run failed setup
between two ports by -27.3 ps. umt_crc is a glue run with
umt_crc_paths cut out. umt_regs_cand and umt_regs_desc ran as blocks on M2 to M5 (section
Hierarchical runs).

umt_regs_tables, as a block with six unit macros, missed in both of its runs in global
route (GRT-0116). At 60% the overflow came to 4,218 edges, 1,079 of them on M2 and 2,781
on M3. At 45% with M2 and M3 derated to 0.45 it came to 18,569 edges (4,708 on M2, 11,490
on M3), because the derating took more of the low layers' capacity than the larger die
gave back. A third attempt with the macros in two rows at 40%, run to global route only,
had no overflow but failed setup between two ports (section Settings per run). Its entry
is a glue run with its candidate and descriptor copies cut out, as in release 1.0, and
umt_regs a glue run with umt_regs_tables cut out, and both pass. The path from
``active_copy_i`` to ``rnti_set_o``, on which the glue run failed in release 1.0, ends at
a register of umt_regs_tables. umt_regs_cand and umt_regs_desc, which no entry places as
macros, ran again on all layers and pass. In a glue run the scheduler's reads of the
active copies, from ``cand_idx_i`` and ``desc_idx_i`` through a copy to ``cand_o`` and
``desc_o``, are two paths, each with the port delays at both ends, where as one path
through a macro between two ports of the block with unit macros they cannot meet the 540
ps that the port delays leave.

The runs from umt_engine_verdict on were made on clones of the revisions in the table,
whose unit sources are those of revision a205319, with four cores each (two for
umt_psum_group, umt_psum and umt_scl_pe_lanes), two or three at a time beside the other
work of the machine. umt_psum, which places eight umt_psum_group macros (24,913 um2) and
31,634 cells of its own at 40%, stopped in global route with a total overflow of 58,285,
31,322 on M2 and 22,931 on M3, around macros that the flow's macro placer had
packed 2 um apart, and its entry now places them in two columns (section Settings per
run). umt_scl_pe_xbar has no register, so its port latency is zero (section
Constraints). At 12% with its pins one track apart it routed with four violations left
from the detailed router's first iterations to its 64th, a short and three end-of-line
keep-outs on M4 between two neighbouring pins of the left die edge (``phys_b_i[264]``
and ``phys_b_i[2239]``). Its setup slack was +5.8 ps. Its second run, at 4% with its pins
two tracks apart on a die of 146.5 um, routed with no violation and failed setup at WC
by -91.8 ps (TNS -23,433.4 ps) from ``ptr_i`` to ``b_o``, a path between two ports that
now crosses the wider die. Best figure: the run at 12%, four router violations at one
pair of pins and +5.8 ps of setup slack.

umt_psum's second run, with its macros in two columns (section Settings per run), had no
overflow in global route. The kernel killed its detailed route for memory in the first
pass, at 14.7 GB with no violation at a tenth of the pass, when ``.ci/run`` started
beside it. It is not counted as an attempt.

umt_engine missed in both of its runs on the unit sources of revision a205319. At 28%
with its pins one track apart its global route stopped with a total overflow of 8,352,
6,107 on M7 and 1,499 on M6, at the pins of the die edge, in 12 minutes of global
route. At 7% with its pins two tracks apart the die grew from 104.6 um to 207.2 um a
side, the clock tree's smallest arrival at a register, and so the port latency, rose from
172.1 ps to 282.2 ps, and hold repair after the clock tree found 4,258 endpoints that
violated and stopped at the flow's buffer limit after 6,044 buffers (RSZ-0060). Best
figure: the run at 28%, which met hold after the clock tree with 5,330 buffers and missed
in global route with a total overflow of 8,352.

umt_llr_in passes at 55% with its macros placed in pairs and M2 and M3 derated to 0.45.
After global route its setup slack was +169.4 ps and its hold slack +23.8 ps, with no
overflow. Its detailed route was killed by the kernel for memory in the first pass (824
violations at half the pass, 10.1 GB) while ``.ci/run`` and the large build's coverage
shared the machine, and the run was continued from its global route (``make pnr
BUILD=small UNIT=umt_llr_in PNR_RESUME=1``). Its wall time is the sum of the steps of
that run. The run on an earlier tree at 65% and before the hold margin missed hold by
-10.6 ps (table below).

umt_top is a glue run (section Hierarchical runs). Its first run, at 7% with the pins one
track apart, was stopped in its 46th detailed-route iteration with two shorts on M6
between neighbouring pins of the die edge, the count it had held since the 27th, and its
second, at 2% with the pins two tracks apart, passes.

Runs on trees before the PBCH mode
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The runs below were made under the same constraints and settings on earlier trees. The
module sources of umt_llr_in, umt_crc_paths and umt_codecfg are those of revision a205319,
and the package that they read gained the PBCH fields since. umt_engine's own source
gained five lines of the PBCH mode. umt_screen, umt_out, umt_regs_cand and umt_regs_desc
have changed since and have passed again above.

================ ========== ====== ====== ======= ====== ======= ======= =============================
Run              Tree       Cells  DRC    Setup   Hold   Port    Wall    Verdict
                                                         latency
================ ========== ====== ====== ======= ====== ======= ======= =============================
umt_llr_in       108942a    18,177 0      +60.8   -10.6  215.8   0:57:55 fail, hold into a RAM macro
umt_screen       c8b7eb0    12,214 0      +491.9  +22.4  97.1    0:18:01 pass
umt_out          c8b7eb0    16,091 0      +119.3  +25.7  104.8   0:20:54 pass
umt_regs_cand    893f931    5,589  0      +15.2   +23.6  78.5    0:10:59 pass
umt_regs_desc    893f931    4,674  0      +124.7  +22.9  77.4    0:06:35 pass
umt_crc_paths    af51c7f    none   none   none    none   171.0   none    stopped in detailed route
umt_codecfg      c8b7eb0    none   none   none    none   none    none    stopped in detailed route
umt_engine       108942a    none   6      none    none   161.9   none    killed in detailed route
================ ========== ====== ====== ======= ====== ======= ======= =============================

Setup and hold are the worst of both corners in ps, and the port latency is the one in the
run's final constraints, in ps. umt_llr_in ran with its list settings of release 1.0 (65%
utilization) and before the hold margin. It routed with no DRC violation, and its one hold
failure runs from a register (``carry_q``) into a RAM macro's input, where detailed route
moved the parasitics after the last repair. That run led to the 20 ps hold margin.
umt_crc_paths ran at 28% utilization with its pins two tracks apart: its global route
completed, where both earlier runs failed for congestion at the pins of ``surv_bits_i``,
with 2,755 hold buffers after the clock tree, and its detailed route was stopped in the
first pass (6,268 violations) to free memory for CI. umt_codecfg was stopped in detailed
route for the same reason. Both have passed since in the runs above. umt_engine's clock
tree step met hold with 3,040 buffers, where its release 1.0 runs stopped at a buffer
limit of 100% of the instances, and the repair after global route found no hold violation.
Its detailed route was killed by the kernel for memory in its 53rd iteration, after 2 h 49
min at up to 11.6 GB, while CI and other runs shared the machine, with 6 violations left
(four shorts on M4 and M6, two spacings on M5), the count it had held since its 33rd
iteration at the latest. Its port latency is that of the clock tree step. umt_regs_cand
and umt_regs_desc ran as blocks on M2 to M5 (section Hierarchical runs).

Earlier runs
~~~~~~~~~~~~


The runs below were made one unit at a time with ``make pnr BUILD=small UNIT=<run>`` on
an eight-core machine that other work shared. The first table holds every run whose
unit has the RTL of revision 7ad299f, which is also the RTL of release 1.0 (revision
cdd208e). The runs on that RTL were made on clean clones, two at a time with three cores
each (``NUM_CORES``), pinned to six cores for the later ones while ``.ci/run`` used the
other two, and were judged by the summary of revision 7ad299f (section Reported
figures), whose setup and hold columns are the worst of both corners. The earlier runs
of the same table were made on clean clones of earlier trees, at a load of 4 to 17, with
two or three cores, and judged by the summary of that time, whose setup column was WC and
hold column BC. The RTL of their units is the same as in revision 7ad299f.
umt_screen and umt_out placed their pins two tracks apart on M4 and M5, and the other
runs had the denser pin placement of section Flow settings with the settings of section
Settings per run.

===========================  ======  ========  =====  ======  ======  ===  ======  ======  =====  =======  =====  =======  =============
Run                          Cells   Area um2  Util   Macros  Routed  DRC  Setup   TNS     Hold   Wall     Peak   Verdict  Made
                                                                                                            GB
===========================  ======  ========  =====  ======  ======  ===  ======  ======  =====  =======  =====  =======  =============
umt_screen                   14,645  1,735.1   49.1%  0       15,637  0    +549.4  0.0     +23.3  0:53:11  4.4    pass     earlier tree
umt_out                      17,353  2,256.7   43.7%  0       17,791  0    +103.2  0.0     +21.6  1:02:42  5.5    pass     earlier tree
umt_scl_ctrl                 9,313   811.7     52.6%  0       12,392  0    +158.3  0.0     +28.3  2:45:59  6.1    pass     earlier tree
umt_engine_verdict           11,926  1,438.3   35.6%  0       14,685  0    +204.1  0.0     +21.6  1:24:08  4.2    pass     earlier tree
umt_psum_group               9,384   1,119.9   39.0%  0       9,457   0    +293.7  0.0     +18.3  1:50:31  3.7    pass     earlier tree
umt_scl_pe_xbar              13,696  1,138.8   32.8%  0       18,821  0    +14.1   0.0     +79.0  0:35:20  2.5    pass     7ad299f RTL
umt_ratercv                  16,943  2,254.4   43.9%  0       17,237  0    +255.2  0.0     +29.6  0:52:44  5.4    pass     7ad299f RTL
umt_scl_pe_lanes             22,996  2,534.5   47.3%  0       24,266  0    +53.3   0.0     +19.7  0:56:29  6.4    pass     7ad299f RTL
umt_crc                      19,143  2,424.8   42.6%  0       21,159  0    +400.3  0.0     +26.3  0:43:56  6.5    pass     7ad299f RTL
umt_scl_core_beta            8,362   973.7     39.2%  0       8,450   0    +548.7  0.0     +17.4  0:19:12  3.4    pass     7ad299f RTL
umt_pm_sort (list 4)         12,151  1,687.3   42.5%  0       12,450  0    +244.5  0.0     +24.9  0:23:00  4.4    pass     7ad299f RTL
umt_regs_cand                5,630   689.3     42.4%  0       5,624   0    +24.0   0.0     +7.7   0:11:01  2.7    pass     7ad299f RTL
umt_regs_desc                4,749   593.3     43.7%  0       4,760   0    +125.0  0.0     +12.5  0:10:01  3.6    pass     7ad299f RTL
umt_regs                     4,914   596.9     43.4%  0       5,690   0    +113.6  0.0     +11.2  0:09:25  3.4    pass     7ad299f RTL
umt_pm_sort_merge            6,122   803.6     44.4%  0       6,458   0    +341.6  0.0     +15.0  0:11:15  2.6    pass     7ad299f RTL
umt_pm_sort_merge_normalize  7,195   922.8     44.7%  0       7,532   0    +166.8  0.0     +16.1  0:11:39  3.0    pass     7ad299f RTL
umt_codecfg                  31,802  3,868.1   44.5%  0       31,634  0    +38.9   0.0     +24.7  0:39:23  9.7    pass     7ad299f RTL
umt_pm_sort_order            37,808  4,594.2   50.0%  0       39,086  0    +162.3  0.0     +43.6  1:02:08  10.3   pass     7ad299f RTL
umt_nodes                    27,415  3,019.2   48.4%  0       32,913  0    +113.5  0.0     +26.5  0:57:42  9.2    pass     7ad299f RTL
umt_nodes_pattern            36,598  4,608.0   43.9%  0       36,763  0    +28.3   0.0     +28.2  0:36:19  10.1   pass     7ad299f RTL
umt_scl_pe_mem               26,925  3,953.3   43.9%  0       27,001  0    +79.6   0.0     +40.0  0:45:14  8.8    pass     7ad299f RTL
umt_psum                     32,967  3,545.5   40.8%  0       33,701  0    +6.6    0.0     +30.0  1:06:21  10.1   pass     7ad299f RTL
umt_ratercv_ybuf             37,504  5,444.7   42.5%  0       37,373  0    +32.7   0.0     +47.9  0:56:55  11.9   pass     7ad299f RTL
umt_regs_tables              14,692  1,746.2   44.0%  0       15,186  0    -9.1    -53.9   +19.1  0:24:53  4.8    fail     7ad299f RTL
umt_scl_pe_chan              26,824  3,773.5   42.2%  0       26,763  0    -10.7   -32.0   +41.9  0:56:18  9.3    fail     7ad299f RTL
umt_sched_merge              31,826  5,614.7   44.8%  4       32,150  0    -27.3   -123.4  +33.3  0:56:56  10.5   fail     7ad299f RTL
===========================  ======  ========  =====  ======  ======  ===  ======  ======  =====  =======  =====  =======  =============

Slacks are in ps. Every run of the table is routed with no DRC violation, and every one
but the last three meets setup and hold at both corners at 1.74 ns with the block's
port delays on every port. The last three fail setup at WC on paths between two ports
(``active_copy_i`` to ``rnti_set_o``, ``read_chunk_i`` to ``read_b_o`` and ``dec_rdata_i``
to ``dec_wdata_o``), and their second runs are in the state table below. The worst
setup path of umt_out, umt_scl_pe_xbar, umt_regs_cand, umt_regs_desc and umt_regs runs
between two of their ports, which a unit run constrains with 600 ps at each end (section
Constraints). The cells include the hold buffers that the unit ports need (weaknesses in
the known issues).

These runs were made on the pre-release RTL, before the changes in the last column, so
they do not count for the RTL of revision 7ad299f:

============================ ====== ======== ======== ======= ======= =======================================
Run                          Cells  WC setup BC hold  Wall    Peak GB Change since
============================ ====== ======== ======== ======= ======= =======================================
umt_regs_cand                5,611  +31.7    +25.8    0:25:29 3.1     registered read of the register port
umt_regs_desc                4,480  +124.6   +21.5    0:23:45 2.3     registered read of the register port
umt_regs_tables              14,566 -15.5    +22.8    1:51:58 4.5     registered read, first of two runs
umt_scl_core_beta            8,167  -1.4     +20.9    0:50:38 3.3     registered read
============================ ====== ======== ======== ======= ======= =======================================

================== ============================================================================
Run                State
================== ============================================================================
umt_engine_verdict Passes in its second run, with the pins on four layers one track apart, a
                   utilization of 30% and two cores (section Flow settings). Hold repair
                   converged after the clock tree with 3,255 buffers, and the repair after
                   global route found no hold violation. Hold is also met at WC
                   (+22.7 ps). Detailed routing took 30 iterations and 64 minutes, going
                   from 1,823 violations to one in eight iterations. That one, a metal
                   spacing on M5 between the pins of ``clk_i`` and ``surv_bits_i[0]`` on
                   neighbouring tracks of the top edge, was cleared in the last. The first run, with
                   the earlier pin placement, failed in the clock tree step.
umt_scl_ctrl       Passes in its fourth run, the second after the controller registered
                   the class of the current node and formed its next step from registers
                   (SCL core chapter, section Timing), with the denser pins and the default
                   utilization. Detailed route took 2 h 30 min of the 2 h 46 min, with six
                   violations between neighbouring pins of the die edge left after four
                   passes, which the router's later passes cleared one by one. The third
                   run, the first after the change, had been stopped at that point. The
                   second run, before the change, failed setup at WC with -347.2 ps on
                   paths from ``node_class_i`` to ``next_root_o``, and the first failed in
                   pin placement.
umt_regs_tables    Misses after two runs. The first, on the pre-release RTL, failed setup at
                   WC by -15.5 ps (TNS -137.1 ps) on paths from ``rd_index_i`` through the
                   range checks and the table select to ``rd_data_o``, between two ports.
                   The register port's read of the tables was then registered (register
                   unit chapter). The second run, on the RTL of revision 7ad299f, failed
                   setup at WC by -9.1 ps (TNS -53.9 ps) on the scheduler's read of the
                   active tables, from ``active_copy_i`` through the copy multiplexer to
                   ``rnti_set_o``, again between two ports. Both routed with no DRC
                   violation and met hold. In the block these paths run between registers
                   of umt_regs and umt_sched, and whole-block synthesis passes. Best
                   figure -9.1 ps.
umt_scl_core_beta  Passes in its second run, after the lane registered its read and the
                   sorter began to give the survivors' parent and rank a cycle ahead (SCL
                   core chapter, section Proposal beta partition). The first run failed
                   setup at WC by -1.4 ps (TNS -1.6 ps) on two paths from
                   ``read_parent_i`` to ``read_beta_o`` between two ports.
umt_codecfg        Passes in its second run, with the settings of section Settings per run.
                   The first, with the earlier pin placement, was stopped by hand in
                   detailed route after 2 h 20 min with 1,752 router violations at 10 GB.
umt_crc_paths      Misses after two runs. Both stopped in global route with congestion
                   (GRT-0116), at the pins of ``surv_bits_i`` on the left die edge, with
                   a total overflow of 3,832 with the pins one track apart and 1,970
                   with them two tracks apart. Best figure: a total overflow of 1,970 in
                   global route.
umt_sched          Misses after two runs. The first stopped in global route with
                   congestion (GRT-0116) at the pins of ``job_o`` and ``rnti_pool_i`` on
                   the top die edge, and the second, with the pins two tracks apart,
                   stopped in global route with congestion too high to finish
                   (GRT-0232), 1 h 42 min into the run.
umt_engine         Misses after two runs, both stopped in the clock tree step when hold
                   repair reached its limit of 100% of the instances, nearly all on
                   registers whose inputs come from the pins of the cut-out units, which
                   the block constrains with a minimum input delay of 50 ps while the
                   clock tree reaches the registers much later. The first, at 26%
                   utilization on a 106 um die, left 4,366 endpoints violating after 26,805
                   buffers. The second, at 28% on a 104.4 um die, started hold repair at
                   -220.9 ps on 4,335 endpoints and stopped at -75.1 ps (TNS -121.3 ns)
                   after 26,743 buffers (54.1% more area), 35 minutes into the run at a
                   peak of 0.8 GB. Best figure: -75.1 ps of hold slack after the clock tree.
umt_scl_pe         Misses after two runs (four path slices). The first was killed by the
                   kernel for memory in detailed route at 12.3 GB with 58 violations left,
                   while the run of umt_ratercv_ybuf took 11.9 GB beside it. The second,
                   beside one other layout run, had -78.5 ps of setup slack at WC after the
                   repair that follows global route, between two ports (``step_stage_i``
                   to the crossbar output ``g_slice_0__u_path__xbar_b_i``). Its detailed
                   router came down to 58 violations in six passes, all at the die edge
                   between neighbouring pins one track apart (shorts and end-of-line
                   spacing on M4 and M6 between port bits of the cut-out units), then
                   took about ten minutes for each tenth of a pass without clearing one.
                   It was stopped in the ninth pass, 2 h 29 min into the run, at a peak of
                   8.9 GB in detailed route. Best figures: 58 router violations, -78.5 ps
                   at WC after global route.
umt_scl_core       Misses after one run, killed by the kernel for memory in detailed route
                   at 23.2 GB with 11,651 violations after the first pass, on a core of
                   41,676 um2 (6% utilization for its 21,680 pins), alone on the machine.
                   No second run was made: the machine has 24 GB, the entry takes no
                   parameter that sizes it, and its pins fix the die. Best figure: 11,651
                   router violations after the first pass.
umt_scl_pe_chan    Misses after two runs. The first, at the default settings, routed with
                   no DRC violation and failed setup at WC by -10.7 ps (TNS -32.0 ps) from
                   ``read_chunk_i`` to ``read_b_o``, between two ports. The second, at 55%
                   utilization and density 0.65 on an 82.7 um die, had -18.9 ps at WC on
                   the same path after the repair that follows global route, so a smaller
                   die did not shorten it. The run was stopped in the first pass of
                   detailed route (8,328 violations at 20% of the pass, 7.6 GB) to give
                   the machine's memory to the CI run, since it could no longer meet
                   setup. Best figure: -10.7 ps (first run).
umt_sched_merge    Misses after two runs. The first, at the default settings, routed with
                   no DRC violation and failed setup at WC by -27.3 ps (TNS -123.4 ps) from
                   ``dec_rdata_i`` to ``dec_wdata_o``, between two ports. The second, at
                   55% utilization and density 0.65 on a 97.6 um die (31,192 cells, 61.1%
                   utilization after layout), had +1.0 ps at WC after global route, routed
                   with no DRC violation and met hold (+1.5 ps at BC), but failed setup at
                   WC by -14.2 ps (TNS -74.1 ps) on the same path after extraction, in
                   2 h 13 min at a peak of 9.2 GB beside other runs. Best figure: -14.2 ps.
umt_llr_in         Misses after two runs. The first, with the earlier pin placement, was
                   killed by the kernel for memory in detailed route at 10.5 GB, 20% into
                   the first pass, on a die of 271 um a side (72,332 um2 of core for
                   29,027 um2 of cells and macros at 40%). The second, with the settings of
                   section Settings per run (65%, macros in facing pairs, 44,489 um2 of
                   core), reached detailed route with -32.8 ps of setup slack at WC after
                   the repair that follows global route, where hold buffers on the stream
                   inputs cost setup. Its first detailed-route pass took 45 minutes and
                   left 5,203 violations at a peak of 10.3 GB, and the run was stopped in
                   the second pass after 1 h 35 min of the flow, with no figures from the
                   report step. Best figures: routed to the first pass with 5,203 router
                   violations, -32.8 ps after global route.
umt_pm_sort        The glue at list 8 was killed by the kernel for memory in detailed route,
                   6 minutes into the first pass at 13.7 GB (37 cells and 8,514 pins at a
                   utilization of 0.18%). Its entry now lays out the whole sorter at list
                   4, which passes in the table above.
umt_crc            Passes in its second start. The first, on the RTL of revision 7ad299f,
                   was killed by the kernel for memory in detailed route at 6.7 GB, while
                   test builds ran beside the two layout runs.
================== ============================================================================

The first run of umt_screen on an earlier tree stopped in the clock tree step, where hold
repair reached the flow's limit of 20% of the instances (2,490 buffers, worst hold slack
-35 ps left). The limit was then raised to 100% of the instances, and the runs above used
the raised limit from the start. The present limit is half the instances (section Flow
settings).

The PE array's entry now lays the array out at full size with its crossbar ports as
macros (section Hierarchical runs), so they are no longer pins of a glue. A division of
the array by lanes, with the same lanes of every path and their crossbar in one part,
was not made, because the second operand and the forwarding of stages 1 to 3 cross
lanes, so such parts would exchange those stages.

Hierarchical runs
~~~~~~~~~~~~~~~~~

The hierarchical flow was first run on the register tables, which give all three levels
in short runs: umt_regs_cand and umt_regs_desc as blocks of standard cells,
umt_regs_tables as a block with their six copies as macros, and umt_regs as the parent of
umt_regs_tables. The runs were made one at a time with ``make pnr BUILD=small UNIT=<run>
NUM_CORES=2`` on a copy of revision 5695a2d, beside two layout runs of other entries of
about 10 GB each, and each was to stay below 6 GB. Wall time and peak memory are those of
``/usr/bin/time`` for the whole command (the largest process), and slacks are in ps.

=============== ======================= ===== ======== ===== ====== === ====== ====== ===== ======= =======
Run             Level                   Cells Area um2 Util  Macros DRC Setup  TNS    Hold  Wall    Peak GB
=============== ======================= ===== ======== ===== ====== === ====== ====== ===== ======= =======
umt_regs_cand   block of standard cells 5,624 688.5    42.4% 0      0   +17.6  0.0    +6.2  0:14:04 2.3
umt_regs_desc   block of standard cells 4,751 593.6    43.8% 0      0   +121.7 0.0    +10.6 0:10:07 2.0
=============== ======================= ===== ======== ===== ====== === ====== ====== ===== ======= =======

The two blocks pass. Routed on M2 to M5 with their pins on M4 and M5, they match their
earlier runs on seven layers (5,630 and 4,749 cells, +24.0 and +125.0 ps of setup slack),
so the layers left to the parent cost nothing at this size. Each abstract is a square
macro (42.5 um and 39.0 um) with its signal pins on M4 and M5 and its power pins on the
M5 straps, and its timing models give the insertion delay of its clock tree as the clock
path, so the parent's clock tree can balance it.

In umt_regs_tables the flow's macro placer placed the six macros (9,970 um2) in 56 s on a
die of 140.7 um at 60% (19,207 um2 of core), and the power grid connected its M6 straps
to the M5 straps of every macro. After global route the worst setup path failed by
-360.8 ps at WC (TNS -15,978.7 ps), from ``cand_idx_i`` through the ``act_index_i`` to
``act_cand_o`` arc of a umt_regs_cand macro (517.9 ps in its model) and the copy
multiplexer to ``cand_o``, between two ports of the run. In the glue run these were two
paths, each constrained at both ends with 600 ps, and now they are one. In the block
this is the scheduler's read of the active candidate table (section Run size). These runs
predate the register on ``cand_o`` (register unit chapter, section Table copies), which
now ends the path inside umt_regs_tables.

Detailed route of umt_regs_tables was killed by the kernel twice when the machine ran out
of memory (at 2.5 GB and 1.9 GB, with 3 GB free beside the two other runs), and was
continued from global route with ``PNR_RESUME=1``. Its first pass took 11 minutes and left
3,629 violations, 2,530 of them on M2 (1,335 of end-of-line keep-out) and 805 on M3. The
router then held 6.2 GB by its own count, and the run was stopped in the second pass
with 6.7 GB resident, past the 6 GB it was given. The glue run of the same entry had routed in 4.8 GB. So umt_regs_tables
wrote no abstract, and umt_regs was not run.

The parent level was then run on umt_regs_tables itself, with a copy of the list in which
umt_regs names no macro unit, so that umt_regs_tables is a parent and routes on M2 to M7
(``make pnr BUILD=small UNIT=umt_regs_tables PNR_STAGE=grt``). Synthesis read the two
abstracts, the macro placer gave the same die of 140.7 um, and the power grid dropped its
vias from its M6 straps onto the M5 straps of all six macros. Global route had no overflow
and used 24.6% of M2, 23.0% of M3 and 1.9% of M7, against 27.1% and 26.0% of M2 and M3 in
the block with unit macros, and failed setup by -341.2 ps on the same path between two
ports. The run took 8 minutes 23 seconds to the end of global route at 0.8 GB. Its
detailed route was not run.

No hierarchical entry of the SCL core (umt_nodes, umt_pm_sort, umt_psum, umt_scl_pe and
umt_scl_core) has run to its final report, and umt_scl_ctrl has not run with the settings
of the present list (section Runs with the port clock latency).

Gate-level checks
-----------------

The checks below run on the netlist of ``make synth BUILD=small``, which is the linked
netlists of every part (``build/small/synth/link``), one file per part.
``GATE_NETLIST`` names other files of that form instead. The checks are outside CI.

================================================== ===================================================
Command                                            Check
================================================== ===================================================
``make gate-reset BUILD=small``                    Icarus, from unknown state: every control output is
                                                   known, and every valid and ready is low, while reset
                                                   is asserted, and every control output is known for
                                                   200 cycles after it with the inputs idle
``make gate-test BUILD=small``                     Verilator: the top-level testbench with its
                                                   scoreboard and reference model runs one test
                                                   (``GATE_TEST``, default merge_sizes) on the netlist
``make gate-test BUILD=small GATE_BENCH=scl_core`` Verilator: the SCL core testbench runs on
                                                   umt_scl_core of the netlist, with its PE array and
                                                   partial sums
``make gate-lockstep UNIT=<module> BUILD=small``   Verilator: the unit's RTL and its netlist of
                                                   ``make synth-unit`` run side by side on the same
                                                   random jobs, and every output is compared in every
                                                   cycle
================================================== ===================================================

The control outputs are ``irq_o``, ``s_axis_tready_o``, the AXI4-Lite valids and
readies and the AXI4 write valids and ``m_axi_bready_o``. merge_sizes is a case slot of
30,000 cycles with five transmitted DCIs whose candidates share CCEs across sizes, so it
decodes, merges and writes records. Every check uses the project's own RAM macro models.

Cell models
~~~~~~~~~~~

``make gate-reset`` uses the platform's RVT cell models. The Verilator checks use the
platform's combinational models and the project's own models of the sequential cells
(``dv/gate/umt_gate_cells.sv``), which load on the clock edge with nonblocking
assignments. The platform describes its flops and latches with UDP tables, and Verilator
5.052 evaluates those with blocking updates, so a flop can take the value that the flop
before it loads at the same edge. In a chain of three platform flops with an inverter
between two of them, Verilator moved the data two stages in one edge where Icarus moved
it one.

The unit testbenches of umt_screen and umt_codecfg, run on the netlists of
``make synth-unit UNIT=<module> BUILD=small`` with ``GATE_BENCH`` (below), show the
effect.

================= ======= ===================================================== ==============
Netlist           Cells   Platform sequential models                            Project models
================= ======= ===================================================== ==============
umt_screen        10,750  failed, 22 errors, the first record offered 7 cycles  passed
                          after ``start_i`` instead of 8
umt_codecfg       27,149  failed, 38,539 mismatches, the first a frozen set     passed
                          that differs in 15 positions (A = 1, AL1)
================= ======= ===================================================== ==============

Libraries
~~~~~~~~~

Verilator takes 20 to 30 kB of memory for each cell of the netlist, so one run on the
whole netlist would need far more than 9 GB. A first attempt in one run was stopped
after 20 minutes in its front end at 8 GB. The SCL core testbench on 744,784 cells with
the parts as hierarchical blocks (``--hierarchical``) passed 10 GB within 90 seconds,
while Verilator still read the whole design, and was stopped. The gate-level builds
therefore verilate each module of ``GATE_LIBS`` alone into a library
(``--lib-create``), lowest first, and every module above reads the library's wrapper. The list holds the synthesis parts below umt_top and the SCL core, which
``dv/scripts/gate_split.py`` cuts out of the engine's netlist under its plain name. A
part with several instances, such as the eight path slices, is verilated once. umt_top
is verilated with the testbench, because the testbench probes the ports of the
scheduler instance.

A library is compiled while the next one is verilated. It is kept in
``build/small/gate/parts`` while its netlist and the libraries below it are unchanged
apart from attribute lines, which only name source lines of the synthesis run. The
libraries start from random state, as the testbench does.

The testbench probes two groups of RTL signals inside the block. The job handshake of
the job monitor is read at the ports of the scheduler instance, which the kept
hierarchy of the netlist preserves. The engines' decode-time and verdict probes name
registers that synthesis renames, so in the gate build they read zero
(``dv/gate/umt_gate_probe.sv``). Tests that judge decode times or verdict timing
(decode_time, slot_throughput and the deadline corner tests) therefore cannot run on the
netlist. The RTL build is unchanged.

``GATE_BENCH=<unit>`` runs the unit's own testbench on its module of the netlist
instead, cut out of its part's netlist, with the libraries of ``GATE_BENCH_LIBS`` (the
PE array and the partial sums, which the SCL core needs). A unit without parts below it
runs with ``GATE_BENCH_LIBS`` empty.

Units from layout runs
~~~~~~~~~~~~~~~~~~~~~~

``make gate-test BUILD=small GATE_UNITS="<modules>"`` runs the same test with the
listed units taken from their layout runs, the routed netlist (``6_final.v``) where the
run finished and else its synthesized netlist, and the rest of the block in RTL. It
works in ``build/small/gate_units``. ``GATE_UNIT_NETLISTS`` names other netlists, for
example those of ``make synth-unit``. This checks a unit's netlist in the block before
the whole netlist exists. It is no substitute for the whole-netlist checks.

``make gate-lockstep UNIT=<module>`` needs the unit's netlist of ``make synth-unit``
and a testbench ``dv/gate/<module>_lockstep_tb.sv``, which umt_codecfg alone has. It
renames the netlist's module to ``<module>_gate`` and works in
``build/small/gate_lockstep``. The umt_codecfg testbench starts ``GATE_LOCKSTEP_JOBS``
jobs (20,000) of random aggregation level and DCI size, with ``GATE_SEED`` as the seed.
One job in four draws an abort cycle from 0 to 140 cycles after its start and is
aborted there unless it finishes first. One time in eight an abort also arrives between
jobs, and the next job may start in the cycle after an abort. It compares ``busy_o``, ``done_o``, ``n_log2_o``, ``mode_o``, ``k_o``,
``e_o``, ``frozen_o`` and ``node_class_o`` at every falling clock edge.

Unit netlist against its RTL
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The netlist of umt_codecfg from ``make synth-unit UNIT=umt_codecfg BUILD=small``
(27,149 cells, 3,365 flip-flops) was checked as follows. The first row was run on
revision a205319 with the sequential models of ``dv/gate/umt_gate_cells.sv``. The rows
with the project's models below it were run with an earlier file of flip-flop and latch
models that the present file replaced, and were not repeated.

============================================================= =========================================
Run                                                           Result
============================================================= =========================================
``make gate-lockstep UNIT=umt_codecfg BUILD=small``           Passed: 17,662 jobs done and 2,338
                                                              aborted, 1,276,611 cycles compared with
                                                              no difference. Build and run 124 s.
``make gate-lockstep UNIT=umt_codecfg BUILD=small``           Failed in the first job, at cycle 59,
with ``GATE_LOCKSTEP_JOBS=3000`` and the platform's           and differed in 192,478 of 192,591
sequential file (``asap7sc7p5t_SEQ_RVT_TT_220101.v``) in      cycles. ``k_o`` agreed while the
place of the project's models                                 information bits of ``frozen_o`` did not.
``make gate-test BUILD=small GATE_UNITS=umt_codecfg``         Passed merge_sizes (seed 1): 11 jobs,
with ``GATE_UNIT_NETLISTS`` set to that netlist               5 of 5 sent DCIs found. Build 312 s,
                                                              run 2 s.
The same with the platform's sequential file                  Failed merge_sizes at cycle 31,088 on
in place of the project's models                              ``info_count_is_k``. Build 351 s, run
                                                              34 s.
``make gate-test BUILD=small``                                Passed merge_sizes (seed 1), as above.
with ``GATE_UNITS="umt_screen umt_codecfg"`` and the          Build 327 s, run 5 s.
netlists of ``make synth-unit`` (umt_screen 10,750 cells)
============================================================= =========================================

With the platform's models, the row number of the walk reached stage s of umt_codecfg
one cycle early. One of the two flip-flop stages from ``r_row_q`` to ``s_row_q``, and
likewise from ``r_pass2_q`` to ``s_pass2_q``, took its input's new value on the same
edge, while the ranks kept their pace. Stage c then paired each row's ranks with the
next row's number, both for the rank threshold and for the frozen mask, so the mask held
a different number of information bits than ``k_o``.

That block-level run failed at the same cycle and on the same assertion as the earlier
run with the netlists of umt_screen and umt_codecfg from their layout runs, which used
the platform's models too. The netlist of umt_codecfg matches its RTL, and the RTL was
not changed. The two units' netlists together pass merge_sizes with the project's
models. They come from ``make synth-unit`` and not from the layout runs, which were not
run again.

The lockstep testbench was also run by hand in Icarus 13, outside any make target, on
the same netlist with the platform's own models, UDP tables included. Icarus does not
accept two constructs of ``umt_codecfg.sv`` (the named assignment pattern in
``leaf_attr`` and a conditional operator between enum values in ``classify``), so the
RTL copy of that run had those two lines written out in equivalent form. Two runs
matched in every cycle: 300 jobs (266 done, 34 aborted, 18,703 cycles, 8 minutes) and
2,000 jobs with seed 2 (1,760 done, 240 aborted, 126,328 cycles, 75 minutes).

Measured runs
~~~~~~~~~~~~~

Both checks ran on the netlist of ``make synth BUILD=small`` of revision 3e310c0
(1,005,136 cells), which holds the ENUM_BUDGET mend of umt_sched, on a clean clone, beside
layout, synthesis and test runs, the test with ``JOBS=2``. Its part netlists are those of
the ``make synth BUILD=small`` run of revision bd4a82a (synthesis chapter, section
Results) line for line, attribute lines aside. The wall times come from the times of the
logs, and the peak memory was not measured in these runs.

=============================== ================================== ==========
Command                         Result                             Wall time
=============================== ================================== ==========
``make gate-test BUILD=small``  merge_sizes (seed 1) passed: two   2,266 s
                                slots, 5 DCI and 6 DTX records and
                                11 jobs as the model predicts, 5
                                of 5 sent DCIs found
``make gate-reset BUILD=small`` passed: all ten control outputs    291 s
                                unknown before reset, known in
                                reset and for 200 cycles after it
=============================== ================================== ==========

The same checks on the netlist of revision a205319 took 1,762 s at 3.5 GB and 201 s at
10.2 GB, with the same results. In that run the 1,762 s of ``make gate-test`` were the build of the part libraries and the testbench
from nothing (1,725 s) and the run (37 s for 39,285 cycles). Its peak memory is that of
the largest process, as ``/usr/bin/time`` gives it, which was Verilator on the
umt_scl_core library. The testbench itself was verilated in 451 s at 2.5 GB.
``make gate-reset`` needs about 10 GB, so it was started only when 13 GB were available
beside the layout runs.

The libraries were built as follows in the same run. A library is compiled with one job
while the next is verilated, and the last with two. The cells of a library are its own,
without the libraries below it.

=============== ================== ============= ============= ==========
Library         Cells              Verilated     Compiled      Verilator
                                                               memory
=============== ================== ============= ============= ==========
umt_psum_group  10,272             7 s           30 s          0.2 GB
umt_psum        31,634             34 s          95 s          0.7 GB
umt_scl_pe_path 42,208             55 s          111 s         0.8 GB
umt_scl_pe      103,094            214 s         157 s         2.1 GB
umt_scl_core    173,559            336 s         357 s         3.5 GB
umt_engine      154,577            450 s         134 s         2.9 GB
=============== ================== ============= ============= ==========

The SCL core testbench was run once before, on the netlist of ``make synth-unit
UNIT=umt_scl_core UNIT_PARTS="umt_scl_pe_path umt_scl_pe umt_psum_path umt_psum"
BUILD=small`` (744,784 cells) of the RTL before the last change to the read stage of the
PE array, with ``GATE_BENCH=scl_core``. It passed: 84 decodes matched the reference
model, over about 121,000 cycles in 210 s (580 cycles a second). Its build took 879 s
(518 s in Verilator, 5.5 GB, and 323 s of compilation) with the four libraries already
built.
