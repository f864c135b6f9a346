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

The penalty sums and the rate-1 and SPC proposals are described in the chapter Fast
nodes.

Verification
------------

``make unit UNIT=pm_sort`` compares every selection with a plain sort of all
proposals by key, and with the selection function of the transaction-level model.
It drives directed cases (one path at the start of a decode, fewer than eight
proposals, no proposal, equal metrics on every path, every metric saturated with
ranks against the penalty order, the largest penalty on a zero metric, one path
holding every survivor) and 20,000 random selections at one per cycle with
occasional gaps, then a reset with selections in flight and a request in the first
cycle after it.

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
been measured again since.

======================================== =========== ======== ============ ===========
Command                                  Area (um2)  Cells    Worst slack  Worst reg
                                                                           to reg
======================================== =========== ======== ============ ===========
``make synth-unit UNIT=umt_pm_sort``     7,362       52,539   +384 ps      +884 ps
======================================== =========== ======== ============ ===========

In ``umt_pm_sort`` the worst path is the saturating add behind the input ports, and
the reorder stage is the worst register-to-register path, so every compare-exchange
level of the merge network has more slack than its 884 ps. One level per cycle on
the 23-bit key therefore meets the clock with room for placement.
