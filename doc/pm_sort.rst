Path-metric sorter and node proposals
=====================================

Every selection of the SCL core passes through two units. ``umt_nodes`` turns the
LLRs of a rate-1 or SPC node into at most eight proposals per path, and computes the
penalty sums of rate-0 and repetition nodes. ``umt_pm_sort`` adds every proposal to
its parent's metric, keeps the eight best, and normalizes them. Both are fully
pipelined, accept one request per cycle and have a fixed latency. The arithmetic is
the one given in the algorithm chapter (sections Paths and metrics, and Node
classes).

umt_pm_sort
-----------

Each proposal is ranked by the key (metric, parent slot, rank), which is unique, so
the selection is deterministic. A proposal of an inactive parent, or beyond the
valid entries of its path, carries a flag above the metric and sorts after every
real proposal. Each path delivers its list sorted by (penalty, rank), so the lists
enter the network already sorted and only merges are needed.

============ ======= ================================================================
Stage        Cycles  Work
============ ======= ================================================================
Add          1       16-bit saturating add of parent metric and penalty
Reorder      1       rank order among entries of one path that saturated to 65535
Merge 8 to 4 4       four 2L-to-L merges of path pairs
Merge 4 to 2 4       two 2L-to-L merges
Merge 2 to 1 4       last merge, normalization in its last level
============ ======= ================================================================

A 2L-to-L merge takes two ascending lists A and B of eight keys. The first level
forms min(A[i], B[7-i]), which is a bitonic sequence holding the eight smallest keys
of both lists. Three half-cleaner levels (distances 4, 2 and 1) then sort it. Every
level is one compare-exchange on the 23-bit key followed by a register, so the
latency is 14 cycles (``LATENCY``). ``out_valid_o`` is ``in_valid_i`` delayed by
``LATENCY`` cycles.

The reorder stage is needed because saturation can make proposals of one path with
different penalties equal in metric. A path's list is then no longer sorted by the
key when its ranks do not rise with the penalty (for example the two proposals of an
information bit). The stage places every entry by counting the entries that precede
it, which only reorders entries that both sit at 65535.

The smallest metric m0 is taken from the heads of the two lists entering the last
merge, three cycles before the output. The last level subtracts m0 from both inputs
of every compare-exchange in parallel with the compare, so normalization adds no
cycle. ``min_metric_o`` is 0 when there is no proposal.

============================ ========= ===============================================
Port                         Direction Description
============================ ========= ===============================================
``in_valid_i``               in        Selection request
``parent_active_i[l]``       in        Path l is active
``parent_metric_i[l]``       in        Metric of path l
``prop_valid_i[l][j]``       in        Entry j of path l exists, contiguous from 0
``prop_penalty_i[l][j]``     in        Penalty of entry j, saturated to 16 bits
``prop_rank_i[l][j]``        in        Rank of entry j, unique within the path
``out_valid_o``              out       Survivors valid, ``LATENCY`` cycles later
``surv_active_o[s]``         out       Slot s holds a survivor, contiguous from 0
``surv_parent_o[s]``         out       Parent slot of survivor s
``surv_rank_o[s]``           out       Rank of survivor s
``surv_metric_o[s]``         out       Metric of survivor s minus m0
``min_metric_o``             out       m0, to be added to the decode offset
============================ ========= ===============================================

Survivors leave in ascending key order. The parent, rank and metric of an inactive
slot are 0. Entries of a path must be sorted by (penalty, rank) with unique ranks;
assertions check this, and the list contiguity, on every request.

umt_nodes
---------

Penalty sums
~~~~~~~~~~~~

A sum runs over one or more chunks of ``NUM_PE`` lanes, from the chunk with
``sum_first_i`` to the one with ``sum_last_i``. Lanes whose ``sum_lane_i`` bit is
low are ignored. For every path ``sum_zero_o`` is the sum of abs(x) over the
negative LLRs (the penalty of deciding every bit 0) and ``sum_one_o`` the sum over
the positive LLRs (every bit 1), both clamped to 65535. A chunk is added in a tree
of two adder levels per cycle and accumulated with a clamp after every chunk, which
gives the clamp of the exact total because a chunk is below 65535.
``sum_valid_o`` is asserted ``SUM_LATENCY`` = 4 cycles after the last chunk in both
builds, and the sums hold until the next chunk reaches the accumulator.

Proposals
~~~~~~~~~

For every path the unit orders the node's positions by (abs(alpha), position),
forms the penalties of the 13 flip patterns of the node type (rate-1, or SPC of the
parity of the hard decisions), drops the patterns that name a position beyond the
node, and keeps the first eight by (penalty, list place). Proposal j carries the
penalty and the codeword beta of rank j. The request takes one cycle per stage:

===== ========================================================================
Cycle Work
===== ========================================================================
1     magnitudes, hard decisions, parity and node type
2     position order by 496 compares of 9-bit magnitudes and a count per position
3     magnitude and position of the eight least reliable positions
4     penalties of the 13 patterns, up to four magnitudes each
5     pattern order by 78 compares of 11-bit penalties and a count per pattern
6     proposal penalty and beta selected by rank
===== ========================================================================

``pat_valid_o`` is asserted ``PAT_LATENCY`` = 6 cycles after ``pat_valid_i``. A
node of size 2 has 4 proposals, a rate-1 node of size 4 has 8 of 10 fitting
patterns, and every larger node has 8. Beta bits beyond the node size are 0. The
penalties are below 2,048, so they never saturate. Magnitudes use 9 bits; an LLR of
-512 cannot occur and would be read as 511, and an assertion flags it.

================================ ========= ==========================================
Port                             Direction Description
================================ ========= ==========================================
``sum_valid_i``                  in        Chunk valid
``sum_first_i``, ``sum_last_i``  in        First and last chunk of a sum
``sum_lane_i[p]``                in        Lane p in use
``sum_llr_i[l][p]``              in        LLR of lane p of path l
``sum_valid_o``                  out       Sums valid
``sum_zero_o[l]``                 out       Penalty of all 0 for path l
``sum_one_o[l]``                  out       Penalty of all 1 for path l
``pat_valid_i``                  in        Proposal request
``pat_spc_i``                    in        SPC node when high, rate-1 when low
``pat_size_log2_i``              in        log2 of the node size, 1 to 5 (2 to 5 SPC)
``pat_llr_i[l][i]``              in        LLR i of the node for path l
``pat_valid_o``                  out       Proposals valid
``pat_prop_valid_o[l][j]``       out       Proposal j of path l exists
``pat_penalty_o[l][j]``          out       Its penalty
``pat_beta_o[l][j]``             out       Its codeword
================================ ========= ==========================================

Verification
------------

``make unit UNIT=pm_sort`` compares every selection with a plain sort of all
proposals by key, and with the selection function of the transaction-level model.
It drives directed cases (one path at the start of a decode, fewer than eight
proposals, no proposal, equal metrics on every path, every metric saturated with
ranks against the penalty order, the largest penalty on a zero metric, one path
holding every survivor) and 20,000 random selections at one per cycle with
occasional gaps, then a reset with selections in flight and a request in the first
cycle after it. ``make unit UNIT=nodes`` checks every node size and type, ties,
saturated LLRs and leftover LLRs beyond the node against a reference in the
testbench, with sums over one to eight chunks and partial lane masks running
beside the proposals.

Assertions in ``umt_pm_sort`` check that the survivors are exactly the smallest
proposals of the request (against a copy of the request carried beside the
pipeline in simulation), sorted, contiguous, never a repeated (parent, rank) pair,
and that survivor 0 is normalized to 0.

Timing and area
---------------

Each unit was synthesized alone in the large build with the project's flow settings
and timed at 1.74 ns at the slow corner with the project's timing script. Inputs
carry 600 ps of external delay, as in the project constraints. The figures are
before placement. They were measured before the pipeline registers gained load enables
(each stage now holds its value while idle, which speeds up simulation) and have not
been measured again since. The umt_nodes figure came from the same flow configuration
and timing script run by hand, because its synthesis takes about 50 minutes.

======================================== =========== ======== ============ ===========
Command                                  Area (um2)  Cells    Worst slack  Worst reg
                                                                           to reg
======================================== =========== ======== ============ ===========
``make synth-unit UNIT=umt_pm_sort``     7,362       52,539   +384 ps      +884 ps
``make synth-unit UNIT=umt_nodes``       44,756      345,632  +310 ps      +570 ps
======================================== =========== ======== ============ ===========

In ``umt_pm_sort`` the worst path is the saturating add behind the input ports, and
the reorder stage is the worst register-to-register path, so every compare-exchange
level of the merge network has more slack than its 884 ps. One level per cycle on
the 23-bit key therefore meets the clock with room for placement.

In ``umt_nodes`` the worst path is the first adder level of the penalty sums behind
the input ports. The worst register-to-register path is cycle 2 of the proposals,
one 9-bit compare and a 31-input count, which is the equivalent of two magnitude
compare levels per cycle. Two adder levels per cycle in the sums leave 673 ps. The
unit is large (about 33,000 cells per path of proposal logic and 70,000 cells of
sums), and its synthesis takes about 50 minutes.
