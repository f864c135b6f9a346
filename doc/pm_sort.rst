Path-metric sorter and node proposals
=====================================

Every selection of the SCL core passes through two units. ``umt_nodes`` turns the
LLRs of a rate-1 or SPC node into at most eight proposals per path, and computes the
penalty sums of rate-0 and repetition nodes. ``umt_pm_sort`` adds every proposal to
its parent's metric, keeps the eight best, and normalizes them. The sorter is fully
pipelined, accepts one request per cycle and has a fixed latency. The arithmetic is
the one given in the algorithm chapter (sections Paths and metrics, and Node
classes).

umt_pm_sort
-----------

Each proposal is ranked by the key (metric, parent slot, rank), which is unique, so
the selection is deterministic. A proposal of an inactive parent, or beyond the
valid entries of its path, carries a flag above the metric and sorts after every
real proposal. Each path delivers its list sorted by (penalty, rank), so the lists
enter the network already sorted and only merges are needed.

The list size L and the metric width are parameters. The design leaves both at their
package values, and the formal proofs use smaller ones.

=============== ======================= ===============================================
Parameter       Default                 Description
=============== ======================= ===============================================
``PATH_COUNT``  ``LIST_SIZE`` (8)       list size L, a power of two from 2
``METRIC_BITS`` ``PM_W`` (16)           metric and penalty width
=============== ======================= ===============================================

The parent and rank fields are log2 L bits wide, which at the defaults equals
``PATH_W`` and ``RANK_W`` of the package (an elaboration check holds them equal).

At the defaults the pipeline has these stages:

============ ======= ================================================================
Stage        Cycles  Work
============ ======= ================================================================
Add          1       16-bit saturating add of parent metric and penalty
Reorder      1       rank order among entries of one path that saturated to 65535
Merge 8 to 4 4       four 2L-to-L merges of path pairs
Merge 4 to 2 4       two 2L-to-L merges
Merge 2 to 1 4       last merge, normalization in its last level
============ ======= ================================================================

The unit is built from three modules. ``umt_pm_sort_order`` holds the add and reorder
stages. ``umt_pm_sort_merge`` is one 2L-to-L merge, instantiated L - 1 times in a tree,
and the instance at the root (``NORMALIZE`` set) also normalizes. ``umt_pm_sort`` holds
the valid pipeline, the tree and the checks of requests and survivors.

A 2L-to-L merge takes two ascending lists A and B of L keys. The first level forms
min(A[i], B[L-1-i]), which is a bitonic sequence holding the L smallest keys of both
lists. log2 L half-cleaner levels (distances L/2 down to 1) then sort it. Every level is
one compare-exchange on the key followed by a register, so the latency (``LATENCY``) is
log2 L (log2 L + 1) + 2 cycles, 14 at list 8. ``out_valid_o`` is ``in_valid_i``
delayed by ``LATENCY`` cycles. The data registers have no reset and load only while
their stage is valid.

The reorder stage is needed because saturation can make proposals of one path with
different penalties equal in metric. A path's list is then no longer sorted by the
key when its ranks do not rise with the penalty (for example the two proposals of an
information bit). The stage places every entry by counting the entries that precede
it, which only reorders entries that both sit at 65535.

The smallest metric m0 is taken from the heads of the two lists entering the last
merge, log2 L cycles before the output. The last level subtracts m0 from both inputs
of every compare-exchange in parallel with the compare, so normalization adds no
cycle. ``min_metric_o`` is 0 when there is no proposal.

============================ ========= ===============================================
Port                         Direction Description
============================ ========= ===============================================
``in_valid_i``               in        Selection request
``parent_active_i[l]``       in        Path l is active
``parent_metric_i[l]``       in        Metric of path l
``prop_valid_i[l][j]``       in        Entry j of path l exists, contiguous from 0
``prop_penalty_i[l][j]``     in        Penalty of entry j, saturated to the metric
                                       width
``prop_rank_i[l][j]``        in        Rank of entry j, unique within the path
``out_valid_o``              out       Survivors valid, ``LATENCY`` cycles later
``surv_active_o[s]``         out       Slot s holds a survivor, contiguous from 0
``surv_parent_o[s]``         out       Parent slot of survivor s
``surv_rank_o[s]``           out       Rank of survivor s
``surv_metric_o[s]``         out       Metric of survivor s minus m0
``next_parent_o[s]``         out       ``surv_parent_o[s]`` one cycle ahead
``next_rank_o[s]``           out       ``surv_rank_o[s]`` one cycle ahead
``min_metric_o``             out       m0, to be added to the decode offset
============================ ========= ===============================================

Survivors leave in ascending key order. The parent, rank and metric of an inactive
slot are 0. ``next_parent_o`` and ``next_rank_o`` are the parent and rank fields that
the last level of the last merge computes before its register, so they are valid in the
cycle before ``out_valid_o`` and carry no register. The SCL core reads its proposal
betas with them (SCL core chapter, section Proposal beta partition). Every merge has
these outputs, and only those of the last one leave the unit. Entries of a path must be sorted by (penalty, rank) with unique ranks;
assertions check this, and the list contiguity, on every request.

umt_nodes
---------

The penalty sums and the rate-1 and SPC proposals are described in the chapter Fast
nodes.

Verification
------------

``make unit UNIT=pm_sort`` compares every selection with a plain sort of all
proposals by key, and with the selection function of the transaction-level model. The
parents and ranks given a cycle ahead are compared with the same expected survivors.
It drives directed cases (one path at the start of a decode, fewer than eight
proposals, no proposal, equal metrics on every path, every metric saturated with
ranks against the penalty order, the largest penalty on a zero metric, one path
holding every survivor) and 20,000 random selections at one per cycle with
occasional gaps, then a reset with selections in flight and a request in the first
cycle after it.

The testbench runs the design's instance (list 8, 16-bit metrics) only, because its
directed cases and the model's selection function are written for list 8. The other
sizes are covered by the formal proofs and the wrapper simulations at list 2 and 4
(formal chapter, section Sorter).

Assertions in ``umt_pm_sort`` check that the survivors are exactly the smallest
proposals of the request (against a copy of the request carried beside the
pipeline in simulation), sorted, contiguous, never a repeated (parent, rank) pair,
that survivor 0 is normalized to 0, and that the survivors' parents and ranks equal
those given a cycle ahead. ``umt_pm_sort_order`` checks that every path
leaves the reorder stage in ascending key order, and ``umt_pm_sort_merge`` that both
lists of a merge ascend on entry and the merged list ascends on exit.

Timing and area
---------------

The unit was synthesized alone in the small build with the project's flow settings
(``make synth-unit UNIT=umt_pm_sort BUILD=small``), which keeps every module of the
hierarchy and maps each on its own, and timed at 1.74 ns at the slow corner with the
project's timing script. Inputs carry 600 ps of external delay, as in the project
constraints. The figures are before placement.

=================================== ========= ======== ======================
Module                              Instances Cells    Area (um2)
=================================== ========= ======== ======================
``umt_pm_sort_order``               1         28,097   3,877
``umt_pm_sort_merge``               6         5,671    759 each
``umt_pm_sort_merge``, normalizing  1         6,331    833
``umt_pm_sort`` alone               1         37       7
Whole unit                                    68,491   9,269
=================================== ========= ======== ======================

The unit holds 7,910 flops. The worst slack is +434 ps, on the path from
``parent_metric_i`` through the saturating add. The worst register-to-register slack is
+913 ps, from the add stage through the reorder stage, and every compare-exchange level
of the merges has at least +1,062 ps. One level per cycle on the 23-bit key therefore
meets the clock with room for placement.

The figures above were taken before the merges gained ``next_parent_o`` and
``next_rank_o``. These outputs repeat the compare of the last level from its input
register, without the load, so they add a path from a register to a port and none
between two ports. A merge synthesized alone after the change gives:

========================= ===== ===== =========== ===============================================
Merge                     Cells Flops Worst slack Command
========================= ===== ===== =========== ===============================================
plain                     5,391 736   +605.4 ps   ``make synth-unit UNIT=umt_pm_sort_merge
                                                  BUILD=small``
normalizing               6,208 800   +479.3 ps   ``make synth-unit UNIT=umt_pm_sort_merge
                                                  BUILD=small UNIT_PARAMS="NORMALIZE 1"``
========================= ===== ===== =========== ===============================================

In both the worst path runs from the last level's input register to ``next_parent_o``,
and the worst register path has +1,121.0 ps (plain) and +1,046.1 ps (normalizing).
