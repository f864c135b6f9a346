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

================ ======================================================================
Module           Contents
================ ======================================================================
umt_scl_ctrl     Depth-first walk of the node class tree, one f or g step per cycle
umt_scl_pe       Step control of the calc stage, path pointers and forwarding, with
                 umt_scl_pe_chan, eight umt_scl_pe_path and eight umt_scl_pe_xbar
umt_scl_pe_chan  Channel bank and its read for the root
umt_scl_pe_path  One physical path: umt_scl_pe_lanes and umt_scl_pe_mem
umt_scl_pe_lanes Operand registers, f and g lanes and output register of one path
umt_scl_pe_mem   Stage memories of one path and their read
umt_scl_pe_xbar  Operand read of one path through its stage pointer
umt_nodes        Penalty sums for rate-0 and repetition nodes, rate-1 and SPC proposals
                 (chapter Fast nodes)
umt_pm_sort      Selection of eight survivors with normalization
umt_psum         Partial sums and information bits per path, copied at each selection
umt_scl_core     Proposal register, survivor decode, metrics and offset
================ ======================================================================

The controller holds the heap index of the node being produced, its stage (log2 of its
size) and a chunk counter, and it issues at most one step per cycle. A step passes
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
control registers, the pointers and the forward decision, so the read and calc stages of
the step are the same as before the partition.

================ ============ =============================================================
Port             Direction    Meaning
================ ============ =============================================================
read_stage_i     in           stage read by the step (step stage + 1)
read_chunk_i     in           chunk of the step
read_a_o         out          first half of this path's read stage, chunk selected
read_b_o         out          second half of the same
xbar_a_i         in           operands through the crossbar for the logical path
xbar_b_i         in           the same for the second operand
ch_a_i, ch_b_i   in           root operands from umt_scl_pe_chan
forward_a_i      in           take the first operand from the calc output
forward_b_i      in           take the second operand from the calc output
calc_valid_i     in           calc stage valid, with calc_g_i, calc_stage_i, calc_chunk_i
beta_i           in           partial sums of the left sibling for g
out_llr_o        out          output register for the node units
================ ============ =============================================================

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
the whole step. With its read registered,
umt_psum meets 1.74 ns with +276 ps (``make synth-unit UNIT=umt_psum BUILD=small``,
119,716 cells). The whole core (``make synth-unit UNIT=umt_scl_core BUILD=small``) has
not completed a synthesis run, so the two stages of the step have no timing figure.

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
Proposal betas       8 x 8 x 32 bits                               one node at a time
Step operands        2 x 8 paths x NUM_PE x 10 bits                calc stage of a step
Step betas           8 paths x NUM_PE bits                         in umt_psum
==================== ============================================= ===================

Channel writes
--------------

The channel port takes one sub-block of N/32 positions per cycle, in any order, while
the core is idle. Lanes beyond N/32 - 1 are ignored. The lane of a position depends on
N, so ``n_log2_i`` must already be valid during the channel writes, not only in the
start cycle.

Abort
-----

``abort_i`` returns the core to idle in the same cycle without ``done_o``. The node
units drop their work in the same cycle. Selections already inside the sorter are
counted, and their results are dropped in order when they appear, so a new decode can
start at once.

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
===== ====== ========= ============ ========= ==========================================

The unit testbench of the large build has not been run since the step pipeline was
added. Before it, the large build gave 1,126 (AL4) and 1,154 (AL8, AL16) cycles to done,
and the small build 1,146 and 1,174. The calc stage delays every node output by one
cycle, which costs one cycle per selection (33 at AL4, 34 at AL8 and AL16), as the small
build shows. The decode time of both builds through the whole block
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
