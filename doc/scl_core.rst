SCL core
========

``umt_scl_core`` decodes one polar code of N = 128, 256 or 512 with a list of eight
paths. All paths work in lockstep on the same node of the pruned tree, so one
controller serves them all. The core matches the algorithm chapter bit for bit and
gives the same result in both builds. Only the number of processing elements per path
(``NUM_PE``, 64 in the large build and 32 in the small one) and therefore the cycle
count differ.

Structure
---------

================= ======================================================================
Module            Contents
================= ======================================================================
umt_scl_ctrl      Depth-first walk of the node class tree, one f or g step per cycle
umt_scl_pe        Step control of the calc stage, path pointers and forwarding, with
                  umt_scl_pe_chan, eight umt_scl_pe_path and eight umt_scl_pe_xbar
umt_scl_pe_chan   Channel bank and its read for the root
umt_scl_pe_path   One physical path: umt_scl_pe_lanes and umt_scl_pe_mem
umt_scl_pe_lanes  Operand registers, f and g lanes and output register of one path
umt_scl_pe_mem    Stage memories of one path and their read
umt_scl_pe_xbar   Operand read of one path through its stage pointer
umt_nodes         Penalty sums for rate-0 and repetition nodes, rate-1 and SPC proposals
                  (chapter Fast nodes)
umt_pm_sort       Selection of eight survivors with normalization
umt_psum          Copy pointers and the partial sums of stages 0 to 2, with umt_psum_info
                  and eight umt_psum_group
umt_psum_group    Partial sums of stages 3 to 8 of every path at one bit index modulo 8,
                  their parent copy and update, and the registered beta read of its lanes
umt_psum_info     Information bits of every path, their parent copy and append, and the
                  bit count
umt_scl_core_beta One lane of eight bits of the rate-1 and SPC proposal betas, read for
                  every survivor
umt_scl_core      Proposal register, survivor decode, metrics and offset, with four
                  umt_scl_core_beta
================= ======================================================================

The controller holds the heap index of the node being produced, its stage (log2 of its
size), its class and a chunk counter, and it issues at most one step per cycle. The class
register is loaded when the walk moves to a node, with the class of node 2 at the start,
of the left child after a split and of the next right sibling after a rate-0 node or a
selection. ``node_class_i`` must hold from the start to the end of the decode, which the
engine ensures because it loads its class register only while the core is idle. A step passes
through two pipeline stages of umt_scl_pe. In the read stage the parent's LLRs are
selected through the crossbar into operand registers, and umt_psum registers the left
sibling's partial sums for a g step. In the calc stage f (left child) or g (right
child) is applied on up to ``NUM_PE`` positions per path, and the result is written
into the child's stage memory and into the output register. The class of the child
decides what follows its last chunk:

* split: an f step on the child;
* rate-0: the partial sums are updated in the same cycle and the walk ascends, while
  the penalty sum runs in the background;
* repetition, rate-1, SPC and information leaf: the walk waits for the selection.

After a node completes, the walk climbs past every right-child ancestor (the trailing
ones of the heap index) and issues a g step for the right sibling of the first left
ancestor. The decode ends when the completed node's index is all ones.

The read stage of a step overlaps the calc stage of the step before it. When a step
reads the stage that the step before it writes, the chunks that are not yet in memory
are forwarded from the calc stage: the whole stage when it holds at most ``NUM_PE``
positions, and its upper half when it holds ``2 NUM_PE``. Larger stages are written at
least one cycle before their chunks are read, and an assertion checks this. The
pointers of a stage just written name their own paths, so the forwarded LLRs bypass the
crossbar.

The registered output of every step feeds the node units two cycles after the step is
issued, and it holds until the output of the next step. Rate-0 and repetition nodes send each chunk to the penalty sums, which read it in
blocks of ``SUM_LANES`` (16) lanes, and the controller issues no further step until the
last block has been read. Rate-1 and SPC nodes (at most 32 positions, one chunk) send
their LLRs to the pattern unit, which takes one path per cycle while the walk waits for
the selection. An information leaf forms its two proposals directly from the single
LLR. Proposals wait in one register until every rate-0 penalty issued before them has
been added to the metrics. Rate-1 and SPC proposals fill it one path per cycle and are
complete with path 7. The selection is then issued with the current metrics and active
bits.

When the survivors return, one cycle selects each survivor's beta (the stored proposal
of its parent and rank) and its information bits (u = beta G, without the frozen first
bit of an SPC node). The next cycle applies the selection everywhere at once:

* the path pointers of the stage memories are copied from the parents;
* each survivor takes its parent's partial sums and information bits, writes the
  node's beta and combines it into the partial sums of every ancestor up to the first
  left ancestor, and appends the information bits at the common bit position;
* metrics, active bits and the offset are loaded (offset saturating at 2^20 - 1).

The next g step reads the new partial sums in the following cycle.

Lazy copy
---------

Each path owns one physical stage memory per stage and a pointer per stage that names
the physical memory holding its LLRs. A selection copies only pointers. A step that
writes stage s writes physical memory l for path l and resets every path's stage-s
pointer to itself. This is safe because all paths write stage s in the same step and
a step reads only stage s + 1. Assertions check that an active path only reads a stage
written in the current decode and that every pointer names its own path right after
a write of its stage.

PE array partition
------------------

umt_scl_pe is divided along the paths so that each part can be synthesized and laid out
on its own. The eight instances of umt_scl_pe_path are identical. They take no parameter
and hold no logic that depends on the path index, so one netlist serves them all.
Physical path p is instance ``g_slice[p].u_path``. It writes its stage memories from its
own lanes, reads the current read stage and chunk for the crossbar, and loads its operand
registers from the channel read (root), the forwarded calc output or its crossbar output.
A path of the large build maps to about 53,000 cells, more than one layout unit takes,
so it is divided once more into its stage memories (umt_scl_pe_mem) and its lanes with
the operand and output registers (umt_scl_pe_lanes). Both builds use the same division.
The lanes form both g results (b + a and b - a, each saturated) before the partial-sum
bit selects one. The bit comes from a register in umt_psum through a port of the lanes,
so it passes through the last multiplexer only.
Instance ``g_slice[l].u_xbar`` of umt_scl_pe_xbar selects the read of the physical path
named by logical path l's pointer for the read stage. The parent keeps the calc-stage
valid, stage and chunk and the pointers. Every path registers its own copy of the g flag
of the step, so that no single flop drives the lanes of all paths. For the same reason
the stage memories of every path register their own read stage and chunk, and its lanes
their own read stage and root flag, from the next state of umt_scl_ctrl. The lanes make
the forward decision from these copies. The copies equal the controller's registers in
every cycle, which assertions in umt_scl_pe check, so the read and calc stages of the
step are the same as before the partition.

The parent registers the pointers of the next read stage in the same way, from the
pointers' next state at the controller's next stage plus one, so every crossbar select
comes from a register and no path of the parent runs from ``step_stage_i`` through the
pointer select to a crossbar output. The channel bank registers its root read from the
controller's next chunk and next root flag, so no path runs between two of its ports.

================ ============ =============================================================
Port             Direction    Meaning
================ ============ =============================================================
next_stage_i     in           stage of the next step, registered plus one as the read stage
next_chunk_i     in           chunk of the next step, registered as the read chunk
next_root_i      in           root flag of the next step, registered
read_a_o         out          first half of this path's read stage, chunk selected
read_b_o         out          second half of the same
xbar_a_i         in           operands through the crossbar for the logical path
xbar_b_i         in           the same for the second operand
ch_a_i, ch_b_i   in           root operands from umt_scl_pe_chan
step_g_i         in           g step, registered by the path for its calc stage
calc_valid_i     in           calc stage valid, with calc_stage_i and calc_chunk_i
beta_i           in           partial sums of the left sibling for g
out_llr_o        out          output register for the node units
================ ============ =============================================================

umt_scl_pe and umt_scl_pe_xbar take the number of path slices as a parameter. The
block always uses the default, with which both modules are the eight-path array
described above.

========== ============= =================================================================
Parameter  Default       Meaning
========== ============= =================================================================
NUM_PATHS  ``LIST_SIZE`` path slices and crossbar ports of umt_scl_pe, and the physical
                         paths that each crossbar port selects from
========== ============= =================================================================

The pointers keep their width (``PATH_W``) at any size. A crossbar port selects on the
low ``$clog2(NUM_PATHS)`` bits of its pointer, so a smaller array has a shallower
multiplexer, and assertions check that every pointer and every copy parent names a path
of the array. The smaller size was made for the layout of the PE array's glue, which ran
with four paths in earlier revisions to stay within the size of a layout run, with
crossbar ports of 4:1 multiplexers in place of the 8:1 of the block. The array is now
laid out at full size, with its crossbar ports as macros (layout chapter, section Run
size), and no entry of the layout list sets the smaller size.

Partial-sum partition
---------------------

umt_psum is divided by bit position and not by path, because the parent copy connects
every path to every other. A division by path, with a copy port per path, gives every
port the partial sums and information bits of all eight paths (5,400 bits) at its pins,
and the glue of umt_psum about 64,000 pins (layout chapter, section Glue runs).

Instance ``g_group[g].u_group`` of umt_psum_group holds, for every path and every stage
s from 3 to 8, the partial sums whose index within the stage is g modulo 8, which are
2^(s-3) bits of each stage and 63 bits of each path. The combine into the ancestors
forms bit i of stage s from bit i mod 2^(s-1) of stage s-1, so above stage 3 a bit
depends only on bits of its own group, and the parent copy never crosses groups. The
beta read of chunk c takes bit ``c * NUM_PE + l`` of the stage to lane l, so the group
reads lanes g, g + 8, g + 16 and so on (``NUM_PE`` / 8 lanes per path). The eight
instances are identical and take no parameter. The group index enters only through the
wiring in umt_psum.

umt_psum keeps stages 0 to 2 (7 bits per path), whose bits feed the combine of more than
one group. Its combine runs one stage further, and bit g of stage 3 is the carry into
group g, which the group uses unless the node is of stage 3 and takes its beta directly.
Its beta read gives group g lane g of these stages, which the group registers with its
own lanes. The copy pointer of a path is its parent in the cycle that applies a
selection and the path itself otherwise. umt_psum forms the pointers for its own stages
and for umt_psum_info, and every group forms its own from ``upd_copy_i`` and
``upd_parent_i``. With one set of pointers in umt_psum for all groups, synthesis left a
pointer bit unbuffered on 66 loads across the group ports, and the worst port path of
umt_psum had +120 ps instead of +264 ps (``make synth-unit UNIT=umt_psum
UNIT_PARTS=umt_psum_group BUILD=small``).

umt_psum_info holds the information bits of all paths with their parent copy, the bit
count and the mask. It is not divided, because the append shifts a node's bits by the
count across all 164 positions.

A path uses the copied partial sums only while an update is applied, so the copy is not
gated with the update valid.

Proposal beta partition
-----------------------

The store of the rate-1 and SPC proposal betas (eight proposals of 32 bits for each of
the eight paths) and its read, a 64-to-1 selection of 32 bits for each of the eight
survivors, are most of the core's own logic. The store is therefore divided by bit into
four lanes of eight bits (layout chapter, section Glue runs). Instance
``g_lane[i].u_beta`` of umt_scl_core_beta holds bits 8i to 8i + 7 of every proposal of
every path. It is written when the pattern unit delivers a path, and it reads for every
survivor the proposal named by the survivor's parent and rank into a register. The sorter
gives that parent and rank one cycle before its survivors (``next_parent_o`` and
``next_rank_o``, from the last compare-exchange level of its last merge), so the read
beta leaves the lane in the cycle of ``out_valid_o``. The four instances are identical
and take no parameter. The lanes have no reset, because a survivor only uses betas that
the pattern unit wrote for the same node. No pattern write falls between a selection's
request and its survivors, which an assertion checks, so the earlier read sees the same
betas.

============== ========= ==============================================================
Port           Direction Meaning
============== ========= ==============================================================
write_i        in        a path's proposals leave the pattern unit (``pat_out_live``)
write_path_i   in        path of those proposals
write_beta_i   in        this lane of its eight proposal betas
read_parent_i  in        parent of every survivor, one cycle before the survivors
read_rank_i    in        rank of every survivor within its parent's proposals, one cycle
                         before the survivors
read_beta_o    out       this lane of every survivor's beta, not masked, registered
============== ========= ==============================================================

umt_scl_core joins the lanes, masks the beta to the node size and forms the information
bits. The polar transform mixes the bits of all lanes, so it stays in umt_scl_core with
the proposal penalties, ranks and valid bits, the survivor registers, the metrics and
offset, the pending counts of the node units and the sorter, and the step tags. The
read starts one cycle early, so its register adds no cycle and the core keeps its cycle
timing.

The read was combinational before. Its path from ``read_parent_i`` to ``read_beta_o`` ran
between two ports of the lane's layout run, which leaves it about 540 ps, and failed
setup there (layout chapter, section Results). Now every path of the lane starts or ends
at a register. In the SCL core the pins of the sorter drive those of the lanes directly,
and the lanes' outputs reach the survivor registers through the mask and polar transform
as before. The figures of ``make synth-unit UNIT=umt_scl_core_beta BUILD=small`` are:

==================== =========== ============ ==========================================
Worst path           Before      After        Worst path after the change
==================== =========== ============ ==========================================
from an input        +201.4 ps   +785.1 ps    ``read_parent_i`` to the read register
to an output         +201.4 ps   +1,042.0 ps  read register to ``read_beta_o``
input to output      +201.4 ps   no path
register to register +1,536.7 ps +1,319.6 ps  beta register to the read register
==================== =========== ============ ==========================================

Before the change the worst paths from an input and to an output were both the path
from ``read_parent_i`` to ``read_beta_o``, and the only register paths ran from each
beta register back to itself. The lane has 8,927 cells and 576 flops after the change
(8,579 and 512 before).

Schedule
--------

The table gives the cycles from the cycle of the step that produces a node to the
cycle of the next step, counted from the design and confirmed by the decode times of
the unit testbench. ``SUM_LATENCY`` (3), ``PAT_LATENCY`` (10) and ``LATENCY`` of the
sorter (14) are the latencies of ``umt_nodes`` and ``umt_pm_sort``. b is the number of
16-lane blocks the sums read per chunk (1 up to size 16, 2 for size 32, NUM_PE / 16
for larger nodes).

=============== ======================================================================
Class           Cycles to the next step
=============== ======================================================================
split           ceil(2^(s-1) / NUM_PE) for the f step, the same again for the g step
rate-0          b per chunk, the sum itself hidden
repetition      21 + 2b for one chunk: calc stage, output register, both sums, proposal
                register, sorter, survivor decode, update
rate-1, SPC     36: calc stage, output register, eight paths through the pattern unit,
                proposal register, sorter, survivor decode, update
info leaf       19: calc stage, output register, proposal register, sorter, survivor
                decode, update
=============== ======================================================================

A repetition node of several chunks takes 2b cycles for each further chunk. Only
one selection is in flight at any time.

Timing
------

The step was split into the read and calc stages because the decision read alone, in
umt_psum synthesized by itself, took about 700 ps (it missed 1.74 ns by 165 ps between
two 600 ps port delays), which leaves too little of the cycle for the crossbar read, f or
g and the stage write. That judgement rests on the unit figure, not on a timing run of
the whole step. With its read registered, and before it was divided into paths,
umt_psum met 1.74 ns with +276 ps (``make synth-unit UNIT=umt_psum BUILD=small``,
119,716 cells). The whole core (``make synth-unit UNIT=umt_scl_core BUILD=small``) has
not completed a synthesis run, so the two stages of the step have no timing figure.

The parts of the PE array and of the partial sums were each synthesized alone with
``make synth-unit UNIT=<module> BUILD=<build>``. Their ports carry the block's port
constraints (600 ps input and output delay), so a path from an input to an output has
540 ps and its figure is only indicative. umt_scl_pe_path contains umt_scl_pe_lanes and
umt_scl_pe_mem, and its run times the paths between them as well. The runs were made
before the stage memories and the lanes registered their own read stage, chunk and root
flag, so their paths from ``read_stage_i`` and ``read_chunk_i`` now start at those
registers.

================ ===== ====== ===== =========== ============================================
Module           Build Cells  Flops Worst slack Worst path
================ ===== ====== ===== =========== ============================================
umt_scl_pe_path  large 58,530 7,020 +209 ps     ``read_stage_i`` to ``read_a_o``
umt_scl_pe_path  small 41,977 6,061 +180 ps     ``read_chunk_i`` to ``read_a_o``
umt_scl_pe_lanes small 17,621 961   +187 ps     ``beta_i`` to ``calc_llr_o``
umt_scl_pe_mem   large 22,975 5,100 +207 ps     ``read_stage_i`` to ``read_b_o``
umt_scl_pe_mem   small 24,110 5,100 +181 ps     ``read_chunk_i`` to ``read_a_o``
umt_scl_pe_chan  small 26,397 4,096 +102 ps     ``n_log2_i`` to ``read_b_o``
umt_scl_pe_xbar  large 18,351 0     +226 ps     ``ptr_i`` to ``b_o``
umt_scl_pe_xbar  small 9,176  0     +224 ps     ``ptr_i`` to ``a_o``
umt_psum_group   small 10,272 536   +514 ps     ``upd_parent_i`` to the partial sums
umt_psum_info    small 30,419 1,320 +548 ps     ``upd_info_len_i`` to the information bits
umt_psum         small 32,254 1,376 +264 ps     ``upd_parent_i`` to the partial sums of a
                                                group
================ ===== ====== ===== =========== ============================================

The rows of the partial sums were made on revision c794f48, which divided the partial
sums by bit position. The row of umt_psum is the part umt_psum of ``make synth-unit
UNIT=umt_psum UNIT_PARTS=umt_psum_group BUILD=small``, with umt_psum_info inside and
without the eight groups. With them, umt_psum has 114,430
cells (12,746 um2) against 119,716 when it was synthesized whole before its division,
and its worst path runs through the copy pointers, the parent copy and the combine of a
group. Its worst register path, +1,032 ps, lies within a group. Every endpoint of
umt_psum_group and of umt_psum_info is also reached from a port, so their register paths
come from the list that the timing run of ``make synth-unit`` writes with the ports false
(synthesis chapter, section Reported figures). The worst has +1,032.3 ps in
umt_psum_group and +1,039.1 ps in umt_psum_info.

Every kept module with logic of its own stays below 45,000 cells. umt_scl_pe_path only
connects its two parts, so its count is theirs. The large-build run of umt_scl_pe_path was
made before each path registered its own g flag, so it counts one flop fewer. In that
run its lanes had 35,661 cells. Synthesized alone at that revision, the lanes of the
large build had +90 ps from the g flag port (``calc_g_i``) to ``calc_llr_o``, which is
less than the 150 ps margin and is why the flag is now registered in the path. The
lanes of the large build have not been synthesized alone since that change. The
channel bank missed the 150 ps margin between two ports in its run in the table above,
and its layout run failed setup on the path from ``read_chunk_i`` to ``read_b_o`` (layout
chapter, section Results). Its read is now registered from ``next_chunk_i``, so the bank
has no path between two ports, and that run predates the change.

The controller registers the class of the current node, so that ``node_class_i`` (3,072
bits from the engine's decode-stage register) reaches none of its outputs and none of its
next-state logic. It reads the classes of the left child and of the next right sibling
through the node register and loads one of them when the walk moves. The next stage,
chunk and root flag that the path slices register are formed from registers, and
``start_i`` and ``sel_done_i`` only select among them. The two class candidates are
combined as an and-or, because synthesis otherwise shares one multiplexer between them and
places its data behind the next-state logic. Before this change the class of the current
node was selected from ``node_class_i`` and decided the next stage in the same cycle, and
the unit layout run failed on that path (layout chapter, section Results). The step
schedule is the same.

The table gives the worst path of each kind in ``make synth-unit UNIT=umt_scl_ctrl
BUILD=small`` before and after the change. A path between two ports has 540 ps, and a
path between a port and a register 1,140 ps less the register's own delay. Every register
of the unit is also reached from a port, so the register-to-register figure after the
change comes from the register list that the target's timing run writes with the ports
false (synthesis chapter, section Reported figures). The other figures of the last two
rows come from a report on the same netlist restricted to register start points.

==================== ========= ========= =====================================================
Path                 Before    After     Worst path after the change
==================== ========= ========= =====================================================
input to output      -118.1 ps +310.8 ps ``sel_done_i`` to ``next_stage_o``, 229 ps of logic
input to register    +472.4 ps +647.6 ps ``node_class_i`` to the class register, 457 ps of logic
register to output   +250.1 ps +434.3 ps node register to ``next_root_o``
register to register +858.1 ps +866.2 ps node register to the class register
==================== ========= ========= =====================================================

Before the change the worst path from an input ran from ``node_class_i`` to
``next_root_o`` with 658 ps of logic. The unit has 6,784 cells and 34 flops after the
change (6,756 and 31 before).

Memories
--------

All storage is in flops. Every array stays below the 4,096-bit limit of inferred
arrays because each stage of each path is a separate packed vector.

==================== ============================================= ===================
Storage              Size                                          Notes
==================== ============================================= ===================
Channel bank         512 x 8 bits                                  shared by all paths
Stage memories       8 paths x 510 LLRs x 10 bits (stages 1 to 8)  largest 2,560 bits
Stage pointers       8 stages x 8 paths x 3 bits                   reset to identity
Partial sums         8 paths x 511 bits (stages 0 to 8)            copied at selection
Information bits     8 paths x 164 bits                            cleared at start
Proposal betas       8 x 8 x 32 bits                               four lanes of 8 bits
Step operands        2 x 8 paths x NUM_PE x 10 bits                calc stage of a step
Step betas           8 paths x NUM_PE bits                         in umt_psum
==================== ============================================= ===================

Channel writes
--------------

The channel port takes one sub-block of N/32 positions per cycle, in any order, while
the core is idle. Lanes beyond N/32 - 1 are ignored. The lane of a position depends on
N, so ``n_log2_i`` must already be valid during the channel writes, not only in the
start cycle. The bank's root read is registered in the cycle before the step, which is
the start cycle for the first step, so the last channel write must come before the start
cycle and ``n_log2_i`` must hold through the root steps. Assertions in umt_scl_pe check
both. The engine starts the core in the cycle after its last write.

Abort
-----

``abort_i`` returns the core to idle in the same cycle without ``done_o``. The node
units drop their work in the same cycle. Selections already inside the sorter are
counted, and their results are dropped in order when they appear, so a new decode can
start at once.

``abort_next_i`` must be high exactly in the cycle before each cycle in which
``abort_i`` is high. The engine drives it from the slot tick at the block's port and
``abort_i`` from that tick's register. The core uses it to register whether a finished
selection lands in the partial sums, so that the abort does not reach the parent copy
selects of umt_psum through logic. An assertion checks that the registered value
agrees with the selection and ``abort_i``.

Measured decode time
--------------------

The unit testbench measures the cycles from the first channel write to ``done_o``
for N = 512 and K = 164 with the frozen sets of the reference model. The verdict adds
about 55 cycles. The targets are the specification's, from the first recovered LLR to
the verdict.

===== ====== ========= ============ ========= ==========================================
Build AL     To done   With verdict Target    Command
===== ====== ========= ============ ========= ==========================================
small 4      1,179     1,234        1,700     ``make unit UNIT=scl_core BUILD=small``
small 8, 16  1,208     1,263        1,700     ``make unit UNIT=scl_core BUILD=small``
large 4      1,159     1,214        1,400     ``make unit UNIT=scl_core BUILD=large``
large 8, 16  1,188     1,243        1,400     ``make unit UNIT=scl_core BUILD=large``
===== ====== ========= ============ ========= ==========================================

Before the step pipeline was added, the large build gave 1,126 (AL4) and 1,154 (AL8,
AL16) cycles to done, and the small build 1,146 and 1,174. The calc stage delays every
node output by one cycle, which costs one cycle per selection (33 at AL4, 34 at AL8 and
AL16) in both builds. The decode time of both builds through the whole block
(``make test TEST=decode_time``) is given in the README.

Before the node unit was shared by the paths the same counts were 876 and 897 (large)
and 898 and 919 (small). The 22 rate-1 and SPC nodes account for most of the increase,
at 11 cycles each.

The counts include the 32 channel writes and the start cycle. The schedule does not
depend on the LLR values.

Node visits
-----------

Node visits of the reference model for N = 512 and K = 164 (A = 140):

====== ====== ====== ========== ====== ===== ========== ==========
AL     split  rate-0 repetition rate-1 SPC   info leaf  selections
====== ====== ====== ========== ====== ===== ========== ==========
4      47     15     11         11     11    0          33
8      47     14     12         10     12    0          34
16     47     14     12         10     12    0          34
====== ====== ====== ========== ====== ===== ========== ==========

The 47 split nodes give 94 f and g steps.

Verification
------------

The unit testbench (``umt_scl_core_tb``) compares survivors, metrics, offset and
information bits of every decode bit for bit with the reference model. It covers the
real frozen sets of A = 1, 12, 39, 57, 99 and 140 at every aggregation level, masks
with the information bits at the end or at every second, third or fourth position
(information leaves and every node size), random masks at N = 128, 256 and 512, and
LLRs that are uniform, small with many ties, all zero, saturated at +-127, and clean
or noisy codewords. Sub-blocks are written in random order with random data in the
unused lanes. Aborts at random points are each followed by a full decode.
