Synthesis and timing
====================

The block is synthesized with the OpenROAD flow for ASAP7 and timed before placement at
the slow and the fast corner. It is synthesized in parts, from the lowest part up, so that a module
instantiated several times (the four engines of the large build) is mapped once.
``make synth BUILD=small`` and ``make synth BUILD=large`` run the whole block, and
``make synth-unit UNIT=<module>`` runs one module with the same settings.

Flow settings
-------------

=========================== ==========================================================
Setting                     Value
=========================== ==========================================================
Front end                   slang (``SYNTH_HDL_FRONTEND``), unroll limit 1,000,000
Coarse synthesis            ``SYNTH_ARGS = -noabc``, no adder map file
Hierarchy                   kept for every module of a part (``SYNTH_HIERARCHICAL = 1``,
                            ``SYNTH_MINIMUM_KEEP_SIZE = 0``)
Technology mapping          the flow's abc speed script, clock period 1,740 ps
RAM                         fakeram and fakeregfile macros behind the RAM wrappers
Timing corners              WC (slow) and BC (fast) NLDM libraries with the macro
                            libraries, setup, hold, recovery and removal at both
Constraints                 the block's port constraints (layout chapter, section
                            Constraints) on the virtual clock ``clk_port``, whose
                            latency is zero in synthesis, with ``rst_ni`` at level 0
                            and given a 210 ps input transition
Exceptions                  none for the block's figures. The register path list of
                            the top's run is made afterwards with its ports false.
=========================== ==========================================================

The reset net has no buffer before placement, because the flow's abc buffers only the nets
inside the logic that it maps. A driving cell on ``rst_ni`` would therefore see every reset
pin of the block on one net, so the timing runs give the port the slew of a reset tree
instead. The release of ``rst_ni`` is timed to every reset pin, for recovery and removal,
at both corners. Hold and removal are timed against the ideal clock and before hold repair.
The release of ``rst_ni`` therefore fails removal by about 27 ps at every reset pin (the
20 ps minimum input delay against a removal time of about 47 ps at the 210 ps slew) until
the layout runs add their reset trees and hold buffers. The register paths alone give the
hold between registers, which includes the paths between units inside the top's timing
run (``make synth-unit UNIT=umt_screen BUILD=small``: -27.2 ps at the reset pins, from
the removal of rst_ni, and +36.9 ps for the register paths, on revision e310764).

Parts
-----

The parts of each build are listed lowest first in the synthesis part list
(``UMT_SYNTH_PARTS_small`` and ``UMT_SYNTH_PARTS_large``). Each part is one run of the
flow with the part as its top and every other part black-boxed (``SYNTH_BLACKBOXES``,
passed to slang as ``--blackboxed-module``). The runs are independent, so they run in
parallel, ``SYNTH_JOBS`` at a time (3 by default), the highest part first. A part is added by naming its module
in the list at its place in the hierarchy.

========================  ============================================  ==================
Build                     Parts, lowest first                           Timing model
========================  ============================================  ==================
small                     umt_scl_pe_path, umt_scl_pe, umt_psum_group,  umt_engine
                          umt_psum, umt_engine, umt_top
large                     umt_scl_pe_path, umt_scl_pe, umt_psum_group,  umt_engine
                          umt_psum, umt_engine, umt_top
========================  ============================================  ==================

slang writes a black-boxed instance with every parameter of the module, and OpenSTA
reads no instance parameters. Before timing, every part instance in a parent's netlist
is therefore checked against the part's own run and written out without its
parameters. The parameters that the part's run elaborated come from a probe, in which
slang elaborates one black-boxed instance of every part with no parameter set. An
instance whose parameters differ from the probe's ends the target with an error, except
for the parameters in ``UMT_SYNTH_FREE_PARAMS``. The only one is ``ENGINE_ID`` of
umt_engine, which only an elaboration check reads. A parent netlist that defines a
part, a part that is not instantiated below the top and a hierarchy loop are errors as
well.

The timing run of a part links its own netlist with the netlists of its sub-parts, so
its paths run through every sub-part as they do in the block. OpenSTA links with
``-no_black_boxes``, so an instance without a netlist or model ends the run. A port
that the part does not have or a connection of the wrong width gives an OpenSTA
warning, which the summary treats as an error.

A part in ``UMT_SYNTH_MODELS`` is read by its parents as a timing model instead of its
netlist. Its own timing run writes a model for each corner (``write_timing_model``) with
setup and hold constraints of its inputs and the delays to its outputs. OpenSTA turns the
recovery and removal checks behind the part's ``rst_ni`` into a setup and a hold
constraint of that pin, so the parent times the release of the reset into the part
(umt_screen modelled in ``make synth-unit UNIT=umt_engine_verdict UNIT_PARTS=umt_screen
UMT_SYNTH_MODELS=umt_screen BUILD=small`` has a removal constraint of 25.1 ps at BC and a
recovery constraint of -16.2 ps on ``rst_ni``). This keeps the timing run
of the top small. The four engines of the large build, linked from their netlists,
would give OpenSTA several million instances at about 4 kB each. The setup constraint
of a model input does not depend on the input slew, so a path into a model can differ
from the linked netlist by a few picoseconds. The screen-to-CRC path of
umt_engine_verdict has +960.7 ps with umt_crc linked and +970.0 ps with umt_crc modelled
(the timing steps of ``make synth-unit UNIT=umt_engine_verdict UNIT_PARTS=umt_crc
BUILD=small``, run a second time with ``UMT_SYNTH_MODELS=umt_crc``).

Timing
------

The top is timed with the block constraints. Every other part is timed for its register
paths only, with the paths from its inputs (``rst_ni`` among them) and to its outputs
false, because its parent times its ports, either through its netlist or through its
model. Recovery checks count as setup checks and removal checks as hold checks in the
totals below. The figures of the
block come from the top and from the modelled parts, each of which times its own
endpoints once:

* the worst setup slack and the worst hold slack are the worst of every part's timing
  run;
* the total negative slack and the number of failing endpoints, of setup and of hold, are
  those of the top plus those of each modelled part times its number of instances. A
  check at a model input counts as one endpoint.

Three path groups are named and reported on their own. A group whose registers are in
the block but which has no path ends the target with an error.

=======================  ==============================================================
Group                    Paths
=======================  ==============================================================
scl_read_stage           into the umt_scl_pe operand registers (``calc_a_q``,
                         ``calc_b_q``), where the read stage selects the operands
scl_calc_stage           from the operand registers through f and g into the stage
                         memories (``mem_q``)
slot_tick_to_tables      from the port register of ``slot_tick_i`` (``slot_tick_q``)
                         through the write enables of the umt_regs tables
                         (``u_regs/u_tables/*_we_i``)
=======================  ==============================================================

Reported figures
----------------

After the timing runs the target prints, from the reports alone:

* cells, area, flops and RAM macros of the block, counting every instance of a part;
* worst setup slack, total negative slack and the number of failing endpoints, with the
  recovery checks;
* the same for hold with the removal checks, and the worst hold slack of the register
  paths alone (the top's run with its ports false and the runs below the top), or that
  no part has a register hold path;
* the worst recovery and removal path from ``rst_ni``, into a reset pin or the
  ``rst_ni`` constraint of a model;
* the wall time of the target and the peak memory of its largest process;
* for each part its instances, cells and flops without its sub-parts, its worst slack,
  and the wall time and peak memory of its synthesis and timing runs;
* for the whole block, a table per unit (ratercv, codecfg, the SCL core with pe, ctrl,
  nodes, pm_sort and psum, crc, screen and the rest of the engine, then sched, regs,
  llr_in, out and the rest of umt_top) with cells, area, flops and RAM macros of engine
  0 and cells and area of all engines;
* for every kept module, a table of its instances, cells, area, flops and RAM macros and
  the worst setup slack into it (section Module table);
* the ten worst register paths, one per pair of start and end unit, with their logic
  depth (cells between the registers, buffers included), taken from the 20,000 worst
  endpoints of each part (``STA_PATHS``), where a RAM macro counts as a register and a
  model pin as the end of the path. The depth of a path into or out of a model counts
  the cells outside the model only;
* the three named path groups;
* the worst path from an input port, to an output port and from an input port to an
  output port;
* every register path under 150 ps of slack, up to twenty.

The top's list of worst endpoints holds one path per endpoint. Where a port reaches a
register, that path usually starts at the port, so the register path behind it is not
listed. The top's timing run therefore lists its register paths a second time with every
port false, and the register path table and the list under 150 ps take both lists. In a
small unit every register can be reached from a port (umt_scl_ctrl, umt_psum_group), and
only the second list holds its register paths.

A flop is a cell whose name starts with DFF, ASYNC_DFF, DHL, DLL or SDF, and a RAM macro a
fakeram or fakeregfile cell. A pin of a path is placed in the unit of the instance that
holds its cell. A pin on a model is placed in the modelled part. A failed part run, a
missing netlist, report or section, a line that does not parse, a pin outside every
known instance, a path table out of slack order, a module with area but no cell count, a
named group without a path, a module whose slack has neither a figure nor a bound
(section Module table), a timing log without its hold figures or its reset lines, a
timing log that lists paths but has no worst setup or hold slack (OpenSTA prints an
infinite slack where a check has no path) and a top whose ``rst_ni`` reaches no reset pin
end the target with an error. So does an empty register
path table or a missing port-to-port path, unless OpenSTA's own report in the top's
timing run states that the set is empty (``No paths found.``).
``make synth-report`` prints the figures of the last ``make synth`` run of the build
again.

Module table
~~~~~~~~~~~~

The module table has one row for every RTL module that synthesis kept, which is every
part and every module below a part, in name order. A module with several parameter
sets is one row.

==============  ============================================================================
Column          Content
==============  ============================================================================
module          RTL module name (the yosys module name up to ``$``)
instances       instances in the block, where every instance of a part counts
cells           cells of one instance, without its kept submodules and sub-parts
area um2        area of these cells
flops           flops among these cells
macros          RAM macros among these cells
worst slack ps  worst setup slack of the paths that end at a flop or RAM macro of the
                module, over all its instances
==============  ============================================================================

Where the instances of a module differ, a column gives the smallest and the largest
value (``209 to 10922``). A module without a cell line in its statistics report has no
cells, which is accepted only if its area is zero as well (umt_scl_pe_path holds only
its two submodules).

The endpoints of a module are timed in the run of its part and in the runs of the parts
above it, up to the first modelled part or the top. Each run lists the worst
``STA_PATHS`` endpoints of each path group, one path each, sorted by slack. OpenSTA
groups a path by the clock that captures it. Paths into registers, RAM macros and model
inputs are in the ``clk_i`` group, from a port or not. Paths to output ports are in the
``clk_port`` group, which only the top's run has, because the other runs set their ports
false. The recovery checks at the reset pins are in the ``asynchronous`` group, which the
lists leave out. The last listed path of the ``clk_i`` group therefore bounds every
endpoint of a module that the run leaves out, and the slack column holds one of the
following:

===================  ===========================================================================
Value                Meaning
===================  ===========================================================================
a slack              the worst slack of the module's listed endpoints. It is exact, because it
                     is no larger than the last listed ``clk_i`` slack of any run that times
                     the module.
``at least`` slack   the module has endpoints that some run leaves out, and the last listed
                     ``clk_i`` slack of that run bounds them from below. A larger
                     ``STA_PATHS`` that lists them gives the exact figure.
``no register``      the module contains no flop and no RAM macro, and no path ends in it
``unconstrained``    no run that times the module lists a path
===================  ===========================================================================

The path groups are taken from the first report of each timing log, which shows the worst
path of every group. A group of any other clock leaves no bound, because its paths cannot
be told from those of ``clk_i``. The target then ends with an error that names every
module and model without a figure. A ``clk_port`` group whose worst path does not end at
an output port, or a ``clk_i`` or ``asynchronous`` group whose worst path does, is an
error as well.

OpenSTA sorts the unrounded slacks, so neighbouring lines of a path list can be out of
order by 0.1 ps. A larger step ends the target with an error. A bound is taken from the
last line as printed.

Paths into a modelled part from outside end at the model's inputs. They are left out of
the slack of the modules inside the part, and their worst slack is printed below the
table, one figure for each modelled part.

Results
-------

Both builds were synthesized and timed with the parts flow on a clean clone of revision
bd4a82a, which holds the ENUM_BUDGET mend of umt_sched and the port constraints of the
layout chapter (section Constraints). Later revisions change the constraint file only for
the pins of cut-out units in glue runs, which make synth does not have, and its comments.
The two runs were made one after the other with ``SYNTH_JOBS=2`` on an eight-core machine
shared with layout and test runs, so the wall times are upper bounds. The peak memory is
that of the largest single process.

Hold and removal are timed against the ideal clock and before any hold repair. Their
worst figures come from the release of ``rst_ni`` at its 20 ps minimum input delay
(section Flow settings) and from the block's ports, and the register paths alone, the
paths between units among them, hold at both corners.

=================================  ==========================  ==========================
Figure                             ``make synth BUILD=small``  ``make synth BUILD=large``
=================================  ==========================  ==========================
Cells                              1,005,136                   4,652,049
Area                               159,597 um2                 614,964 um2
Flops                              120,137                     473,685
RAM macros                         20                          40
Worst setup or recovery slack      +221.7 ps                   +206.3 ps
Total negative slack, setup        0 ps                        0 ps
Failing endpoints, setup           0                           0
Register paths under 150 ps        0                           0
Worst input port path              +660.8 ps                   +601.5 ps
Worst output port path             +603.0 ps                   +603.0 ps
Recovery from ``rst_ni``           +1,109.0 ps                 +1,109.0 ps
Removal from ``rst_ni``            -27.2 ps                    -27.2 ps
Worst hold or removal slack        -27.2 ps                    -27.2 ps
Failing endpoints, hold            17,022                      37,213
Hold of the register paths alone   +13.3 ps                    +23.5 ps
Wall time, SYNTH_JOBS 2            24 min 8 s                  31 min 37 s
Peak memory, largest process       4.0 GB                      5.0 GB
=================================  ==========================  ==========================

Parts
~~~~~

Cells are those of one instance without its sub-parts.

===============  =======================  =======================  ==================  ==================
Part             Small: instances, cells  Large: instances, cells  Worst slack, small  Worst slack, large
===============  =======================  =======================  ==================  ==================
umt_scl_pe_path  8, 42,208                32, 58,112               +791.5 ps           +824.2 ps
umt_scl_pe       1, 103,094               4, 177,919               +693.8 ps           +763.9 ps
umt_psum_group   8, 10,272                32, 10,599               +1,032.3 ps         +1,039.2 ps
umt_psum         1, 31,634                4, 31,572                +766.2 ps           +795.8 ps
umt_engine       1, 328,136               4, 335,137               +221.7 ps           +221.3 ps
umt_top          1, 122,432               1, 274,785               +254.9 ps           +206.3 ps
===============  =======================  =======================  ==================  ==================

Units
~~~~~

Cells, area and flops of engine 0, and the cells of all engines of the large build.

===============  =======  ==========  ======  ======  =======  ==========  ======  ============
Unit             Small    Small area  Small   Small   Large    Large area  Large   Large cells,
                 cells    (um2)       flops   macros  cells    (um2)       flops   all engines
===============  =======  ==========  ======  ======  =======  ==========  ======  ============
scl pe           440,758  56,484      53,417  0       642,815  78,638      61,600  2,571,260
scl ctrl         6,608    594         34      0       6,606    615         33      26,424
scl nodes        52,910   6,715       4,302   0       58,803   7,316       4,339   235,212
scl pm_sort      66,432   9,028       7,910   0       66,274   9,015       7,910   265,096
scl psum         113,810  12,682      5,664   0       116,364  12,908      5,920   465,456
scl core, other  47,609   5,662       4,299   0       47,436   5,646       4,299   189,744
crc              39,396   5,152       4,654   0       40,441   5,245       4,654   161,764
screen           10,949   1,427       1,385   0       10,949   1,427       1,385   43,796
ratercv          52,920   7,460       8,380   0       53,074   7,425       8,380   212,296
codecfg          27,560   3,516       3,365   0       27,802   3,533       3,365   111,208
engine, other    23,752   3,863       6,406   0       23,752   3,863       6,406   95,008
sched            48,116   10,127      8,509   12      105,862  23,427      15,861  105,862
regs             45,388   6,119       7,176   0       135,828  17,814      19,812  135,828
llr_in           13,532   28,699      2,134   8       15,964   28,969      2,342   15,964
out              15,378   2,068       2,501   0       17,113   2,226       2,505   17,113
top, other       18       2           1       0       18       2           1       18
===============  =======  ==========  ======  ======  =======  ==========  ======  ============

The row "scl core, other" holds umt_scl_core and its four proposal beta lanes
(umt_scl_core_beta), and "top, other" the logic of umt_top outside its units.

Modules
~~~~~~~

Every kept module with its instances, the cells of one instance without its kept
submodules, and the worst setup slack into it (section Module table), as
``make synth-report BUILD=small`` and ``make synth-report BUILD=large`` print them from
the reports of the same runs. No kept module has more than 38,000 cells. The largest are
umt_sched_merge (37,436 large), umt_scl_pe_lanes (35,805 large) and umt_ratercv_ybuf
(35,625 large).

The top's timing run lists the 216 paths to output ports in its ``clk_port`` group and
20,000 paths in its ``clk_i`` group. The last of these bounds the modules that only the
top times (+1,335.7 ps small, +829.9 ps large).

==================  =====  ==============  ==================  =====  ================  ==================
Module              Small  Small cells     Small worst slack   Large  Large cells       Large worst slack
==================  =====  ==============  ==================  =====  ================  ==================
umt_arb_rr          2      1               no register         2      40                at least +829.9 ps
umt_codecfg         1      27,560          +681.8 ps           4      27,802            +685.6 ps
umt_crc             1      16,473          at least +877.5 ps  4      16,444            at least +890.6 ps
umt_crc_paths       1      22,923          at least +877.5 ps  4      23,997            at least +890.6 ps
umt_engine          1      16,595          at least +877.5 ps  4      16,595            +807.3 ps
umt_engine_verdict  1      1,832           at least +877.5 ps  4      1,832             at least +890.6 ps
umt_fifo            5      209 to 10,922   +254.9 ps           8      209 to 10,922     +206.3 ps
umt_llr_in          1      13,521          +815.7 ps           1      15,914            +763.7 ps
umt_nodes           1      3,434           at least +877.5 ps  4      3,434             at least +890.6 ps
umt_nodes_least     1      18,963          +490.0 ps           4      18,963            +490.0 ps
umt_nodes_pattern   1      13,375          +288.2 ps           4      13,270            +287.9 ps
umt_nodes_sum       1      17,138          +426.9 ps           4      23,136            +332.9 ps
umt_out             1      3,274           +412.7 ps           1      4,970             +317.8 ps
umt_pm_sort         1      37              at least +877.5 ps  4      37                at least +890.6 ps
umt_pm_sort_merge   7      5,381 to 6,260  at least +877.5 ps  28     5,381 to 6,260    at least +890.6 ps
umt_pm_sort_order   1      27,849          +841.8 ps           4      27,691            +860.9 ps
umt_psum            1      1,571           +767.4 ps           4      1,509             +678.9 ps
umt_psum_group      8      10,272          +412.9 ps           32     10,599            +421.9 ps
umt_psum_info       1      30,063          +681.6 ps           4      30,063            +661.4 ps
umt_ram_1p          2      1               no register         2      1                 no register
umt_ram_1r1w        4      0 to 450        +1,319.3 ps         4      489 to 695        +745.0 ps
umt_ram_macro_1p    8      1               +1,016.8 ps         8      1                 at least +829.9 ps
umt_ram_macro_2p    12     2               +831.9 ps           32     2                 +655.4 ps
umt_ratercv         1      6,319           +860.7 ps           4      6,396             at least +890.6 ps
umt_ratercv_order   1      8,342           +695.5 ps           4      8,323             +665.2 ps
umt_ratercv_scram   1      2,730           +642.7 ps           4      2,730             +609.8 ps
umt_ratercv_ybuf    1      35,529          +647.2 ps           4      35,625            +612.7 ps
umt_regs            1      2,088           +761.4 ps           1      4,478             at least +829.9 ps
umt_regs_axil       1      359             +786.1 ps           1      359               at least +829.9 ps
umt_regs_cand       3      4,997           +750.6 ps           3      20,282            +552.7 ps
umt_regs_desc       3      4,450 to 4,452  +819.4 ps           3      18,564 to 18,567  +682.0 ps
umt_regs_rnti       3      3,130           +816.5 ps           3      3,130             +781.9 ps
umt_regs_status     1      1,214           +607.2 ps           1      1,201             +547.5 ps
umt_regs_tables     1      3,994           +543.2 ps           1      3,856             +296.2 ps
umt_sched           1      5,300           +726.7 ps           1      26,773            +638.0 ps
umt_sched_close     1      1,738           +618.2 ps           1      4,893             +560.6 ps
umt_sched_dispatch  1      7,956           +681.7 ps           1      26,245            +489.8 ps
umt_sched_enum      1      5,172           +575.5 ps           1      5,936             +606.6 ps
umt_sched_merge     1      25,109          +863.8 ps           1      37,436            +678.6 ps
umt_scl_core        1      12,029          +787.3 ps           4      11,856            +782.5 ps
umt_scl_core_beta   4      8,895           +705.4 ps           16     8,895             +705.4 ps
umt_scl_ctrl        1      6,608           +584.6 ps           4      6,606             +675.6 ps
umt_scl_pe          1      3,776           +221.7 ps           4      3,695             +221.3 ps
umt_scl_pe_chan     1      25,910          +507.0 ps           4      27,416            +537.4 ps
umt_scl_pe_lanes    8      18,131          +511.5 ps           32     35,805            +603.5 ps
umt_scl_pe_mem      8      24,077          +498.3 ps           32     22,307            +581.9 ps
umt_scl_pe_path     8      0               no register         32     0                 no register
umt_scl_pe_xbar     8      9,176           no register         32     18,351            no register
umt_screen          1      10,949          at least +877.5 ps  4      10,949            at least +890.6 ps
umt_top             1      18              +1,096.5 ps         1      18                at least +829.9 ps
==================  =====  ==============  ==================  =====  ================  ==================

The paths from outside umt_engine end at its timing model's inputs and are not counted
in the modules inside it. ``make synth-report`` gives their worst slack as +292.8 ps
(small) and +352.6 ps (large), both from the engine model's ``job_ready_o`` to its
``job_valid_i``.

Worst paths
~~~~~~~~~~~

The ten worst register paths of each build, one for each pair of start and end unit,
as ``make synth`` lists them. Slacks are at the slow corner at 1.74 ns.

=====  =========  =====  ==========================================================================
Build  Slack      Depth  Path
=====  =========  =====  ==========================================================================
small  +221.7 ps  22     umt_scl_ctrl node register to the PE crossbar pointers (``read_ptr_q``)
small  +254.9 ps  30     umt_out issue index to the write FIFO ready
small  +288.2 ps  30     umt_nodes pattern keys to the pattern penalty
small  +292.8 ps  4      engine model ``job_ready_o`` to its ``job_valid_i``
small  +412.9 ps  21     engine abort register to the umt_psum groups
small  +426.9 ps  25     engine abort register to the umt_nodes pair sums
small  +432.4 ps  21     engine record output (model) to the umt_out DTX count
small  +496.3 ps  22     umt_scl_ctrl node register to the umt_psum groups
small  +512.5 ps  23     SCL core selection landing (``sel_done``) to the umt_psum groups
small  +543.2 ps  26     umt_sched_close skip count to the active candidate table of umt_regs
large  +206.3 ps  29     umt_out ring size to the write FIFO ready
large  +221.3 ps  21     umt_scl_ctrl node register to the PE crossbar pointers (``read_ptr_q``)
large  +287.9 ps  30     umt_nodes pattern keys to the pattern penalty
large  +296.2 ps  31     umt_sched_close skip count to the active candidate table of umt_regs
large  +317.8 ps  23     engine record output (model) to the umt_out PBCH count
large  +332.9 ps  26     engine abort register to the umt_nodes pair sums
large  +352.6 ps  1      engine model ``job_ready_o`` to its ``job_valid_i``
large  +421.9 ps  26     SCL core selection landing (``sel_done``) to the umt_psum groups
large  +480.6 ps  18     umt_scl_ctrl node stage to the umt_psum groups
large  +489.8 ps  24     umt_sched_merge lookup address (``p1_addr_q``) to the dispatch list links
                         of umt_sched_dispatch (``next_q``)
=====  =========  =====  ==========================================================================

No register path of either build has less than 150 ps. The worst port paths are +660.8
ps (small) and +601.5 ps (large) from ``m_axi_wready_i`` into the record FIFO count of
umt_out, and +603.0 ps in both builds from the write FIFO's read pointer to
``m_axi_wlast_o``, which drives the load of a block output (layout chapter, section
Constraints). OpenSTA found no path from an input port to an output port in either
build.

===================  ===================  ===================
Named group          Small                Large
===================  ===================  ===================
scl_read_stage       +693.8 ps, depth 9   +763.9 ps, depth 11
scl_calc_stage       +791.5 ps, depth 18  +824.2 ps, depth 18
slot_tick_to_tables  +919.2 ps, depth 14  +916.1 ps, depth 14
===================  ===================  ===================

The read stage is the step into the PE operand registers of every path slice, the calc
stage the step from the operand registers through the f and g lanes into the stage
memories, and slot_tick_to_tables the path from ``slot_tick_i``'s port register to the
table write enables of umt_regs. umt_scl_pe registers the crossbar pointers of its path
slices (``read_ptr_q``), so the step from umt_scl_ctrl's node stage ends there and is
the worst register path of the engine in both builds. The worst path into the operand
registers starts at the calc valid register of umt_scl_pe (``calc_valid_o``).

Timing fixes
~~~~~~~~~~~~

Four changes of release 1.0 raised the paths that had less than 150 ps. Each leaves
every port of the block the same in every cycle. A fifth, tried on the DTX path and
taken out again, is in the last row.

=============================  ===============================  ===================  ===================
Change                         Path                             Before               After
=============================  ===============================  ===================  ===================
Each engine registers the      tick to the engine's stages      -99.1 ps large,      +115.4 ps small,
slot tick itself, and the      (the top's ``slot_tick_q`` into  +117.6 ps small      +126.1 ps large
decode stage's data load       the engine model before)
leaves out the abort
The path slices register       read stage of the SCL core       +141.1 ps large      +362.8 ps large
their own read stage, chunk
and root flag
The SCL core registers a       engine abort register through    +115.4 ps small,     +377.4 ps small,
landing selection with the     ``sel_done`` into the umt_psum   +126.1 ps large      +358.2 ps large
next cycle's abort             copy selects
umt_sched registers its        umt_sched context state through  +144.0 ps large,     +269.8 ps large,
current slot from the next     the current slot into the        +371.6 ps small      +450.8 ps small
context states                 umt_out DTX count                                     (from the engine
                                                                                     record, the worst
                                                                                     path into it)
Taken out: the scheduler's     umt_sched into the umt_out DTX   +144.1 ps large      +144.0 ps large
record FIFO replaced by a      count
queue with a head register
=============================  ===============================  ===================  ===================

The figures after the first two changes come from a run of both builds on revision
fe7f08b, the one before the third, whose worst path in both builds then ran from the
engine's new abort register through ``sel_done`` into the partial sums. The record queue
did not move the DTX path, because that path starts at the scheduler's context state and
not at the record FIFO, so umt_sched_close was returned to the common FIFO (umt_fifo).
umt_sched now computes the next state of both slot contexts in one block, which loads the
context registers, and registers the current slot and its valid flag from it. Both outputs
equal the former combinational ones in every cycle, which an assertion in umt_sched
checks. The DTX count's worst path now starts at an engine's record output.

The flow was first proven on umt_engine_verdict with umt_crc as a part, by
``make synth-unit UNIT=umt_engine_verdict UNIT_PARTS=umt_crc BUILD=small``:

==========================  ============  =========  =====  =============  ==========  ======
Part                        Instances     Cells      Flops  Worst slack    Synthesis   Peak
==========================  ============  =========  =====  =============  ==========  ======
umt_crc                     1             39,187     4,653  +925.6 ps      4 min 4 s   0.23 GB
umt_engine_verdict          1             17,824     2,946  +600.7 ps      2 min 25 s  0.18 GB
==========================  ============  =========  =====  =============  ==========  ======

Units synthesized alone
-----------------------

A unit synthesized alone has its ports on the block's port constraints (600 ps input
and output delay), so its port paths are only indicative. Its register-to-register
paths do not depend on them. The sorter and umt_nodes figures are in the path-metric sorter
chapter. These runs were made before the parts flow, with the unit as the only part.

================================================  =======  ==========  =====  ===========  ================  ========
Command                                           Cells    Area (um2)  Flops  Worst slack  Worst reg to reg  Revision
================================================  =======  ==========  =====  ===========  ================  ========
``make synth-unit UNIT=umt_codecfg BUILD=small``  27,149   3,490       3,365  +281 ps      +633 ps           2d54cda
``make synth-unit UNIT=umt_crc BUILD=small``      39,187   5,114       4,653  +462 ps      +926 ps           a306369
``make synth-unit UNIT=umt_screen BUILD=small``   10,750   1,418       1,383  +798 ps      +1,047 ps         2d54cda
``make synth-unit UNIT=umt_llr_in BUILD=small``   13,536   28,659      2,130  +510 ps      +1,016 ps         2d54cda
``make synth-unit UNIT=umt_out BUILD=small``      15,416   2,069       2,491  +108 ps      +213 ps           42e1d8b
``make synth-unit UNIT=umt_psum BUILD=small``     119,716  13,089      5,664  +276 ps      no path listed    74a27ea
``make synth-unit UNIT=umt_ratercv BUILD=small``  51,063   7,248       8,234  +607 ps      +642 ps           3de4846
================================================  =======  ==========  =====  ===========  ================  ========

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

The units below were synthesized before release 1.0 with the parts flow, by ``make
synth-unit UNIT=<unit> BUILD=small`` and, for umt_sched, ``make synth-unit UNIT=umt_sched
UNIT_PARTS=umt_sched_merge BUILD=small``. They ran one at a time with two jobs beside
other builds, so the wall times are upper bounds. The slacks are the worst of each kind
of path, and every worst path of a unit starts or ends at a port. In the first four units
every register is also reached from a port, so their register paths come only from the
second list of the top's timing run, with its ports false (section Reported figures).

=================  ======  =====  ======  ===========  =========  ===========  ===============  ==========  ========
Unit               Cells   Flops  Macros  Reg to reg   Input      Output       Input to output  Wall time   Revision
=================  ======  =====  ======  ===========  =========  ===========  ===============  ==========  ========
umt_scl_ctrl       6,784   34     0       +866.2 ps    +310.8 ps  +310.8 ps    +310.8 ps        49 s        ae921d8
umt_scl_core_beta  8,927   576    0       +1,319.6 ps  +785.1 ps  +1,042.0 ps  no path          22 s        d7ccfb7
umt_psum_group     10,272  536    0       +1,032.3 ps  +514.4 ps  +1,040.6 ps  no path          45 s        ae921d8
umt_psum_info      30,419  1,320  0       +1,039.1 ps  +548.0 ps  +635.6 ps    no path          1 min 32 s  ae921d8
umt_sched          45,723  8,087  12      +504.8 ps    +311.1 ps  +334.0 ps    +334.0 ps        2 min 0 s   ae921d8
=================  ======  =====  ======  ===========  =========  ===========  ===============  ==========  ========

The worst paths are the following:

* umt_scl_ctrl: from ``sel_done_i`` to ``next_stage_o``, and between registers from the
  node register to the class register;
* umt_scl_core_beta: from ``read_parent_i`` into the read register, and to the outputs
  straight from the read register. Its worst register path runs from a beta register to
  the read register. Before the read was registered, the worst path ran from
  ``read_parent_i`` to ``read_beta_o`` with +201.4 ps (8,579 cells, 512 flops);
* umt_psum_group: from ``upd_parent_i`` into the left-child partial sums, and to the
  outputs straight from the ``rd_beta_o`` register;
* umt_psum_info: from ``upd_info_len_i`` into the information bits, and from the
  ``info_count_o`` register to its port;
* umt_sched: from ``dec_coreset_i`` into the ``pair_o`` register of umt_sched_enum, and
  from ``slot_tick_i`` to ``err_set_o``. Its worst register path runs from the
  enumeration buffer flag (``enum_buf_q``) to the skip write pointer of umt_sched_close.
  The part umt_sched_merge has 23,674 cells and +928.6 ps in its own timing run, and the
  rest of umt_sched 22,049 cells.
