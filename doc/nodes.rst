Fast nodes
==========

``umt_nodes`` serves the SCL core at the nodes that are decided without descending to
single bits. It sums the penalties of rate-0 and repetition nodes, and it turns the
LLRs of a rate-1 or SPC node into at most eight proposals per path. The arithmetic is
the one of the algorithm chapter (sections Paths and metrics, and Node classes), and
the results are bit for bit those of the reference model.

Both parts read the output register of the f and g array. That register changes only
when the controller issues a step, and the controller issues none while a node unit
still needs the node's LLRs. The unit therefore stores no copy of a node and instead
works through it over several cycles: the sums take one block of 16 lanes of every path
per cycle, and the proposals take one path per cycle.

=================== ====================================================================
Module              Contents
=================== ====================================================================
umt_nodes           Path issue, ports, request and latency checks
umt_nodes_sum       Block sequencer, 16-lane adder trees of the eight paths, accumulators
umt_nodes_pattern   Keys and hard decisions, pattern penalties, pattern order, betas
umt_nodes_least     Sorting network for the eight least reliable positions
=================== ====================================================================

Penalty sums
------------

A sum covers one or more chunks of ``NUM_PE`` lanes, from the chunk with
``sum_first_i`` to the chunk with ``sum_last_i``. Lanes whose ``sum_lane_i`` bit is low
are ignored. For every path ``sum_zero_o`` is the sum of abs(x) over the negative LLRs
(the penalty of deciding every bit 0) and ``sum_one_o`` is the sum over the positive
LLRs (every bit 1), both clamped to 65535.

Each chunk is read in blocks of 16 lanes, from block 0 up to the last block with a lane
in use, one block per cycle. A rate-0 chunk is read once for the zero sum. A repetition
chunk (``sum_rep_i``) is read a second time for the one sum, so both sums come from the
same adder trees. Every path has one tree of 16 lanes: the lane penalties and the first
adder level in the first cycle, two levels in the second, and the last level with the
saturating accumulation in the third. Clamping after every block gives the clamp of the
exact total, because a block adds less than 65535.

========================== ========================== ==================================
Node size                  Cycles per chunk, rate-0   Cycles per chunk, repetition
========================== ========================== ==================================
2 to 16                    1                          2
32                         2                          4
64 and larger, large build 4                          8
64 and larger, small build 2                          4
========================== ========================== ==================================

``sum_ready_o`` is low while a chunk is still being read, and the chunk's LLRs must
hold on the port until it rises again. The SCL controller computes the same count from
the node's class and size and issues no step until then. ``sum_valid_o`` is asserted
``SUM_LATENCY`` = 3 cycles after the cycle that reads the last block of the last chunk.
``sum_one_o`` is defined only for a repetition sum. The sums hold until the next block
reaches the accumulator.

Proposals
---------

A request (``pat_valid_i``) takes the eight paths in turn, path 0 in the request cycle
and path l in the l-th cycle after it. The LLRs of all paths must hold on the port until
path 7 has been taken, which is when ``pat_ready_o`` rises again. Each path passes the
same pipeline:

====== ==================================================================================
Cycle  Work
====== ==================================================================================
1      magnitudes, hard decisions, parity and node type; network level 1
2 to 7 network levels 2 to 13, two per cycle
8      network level 14; penalties of the 13 patterns of the node type
9      pattern order by 78 compares of 11-bit penalties and a count per pattern
10     proposal penalty and beta selected by rank
====== ==================================================================================

The network sorts keys of 14 bits, the 9-bit magnitude above the 5-bit position, so
equal magnitudes are ordered by position and every key is unique. Positions beyond the
node take magnitude 511 and therefore sort after every position of the node, and the
patterns that would name them are dropped as not fitting. Levels 1 to 6 sort each group
of eight positions with Batcher's odd-even merge sort (19 compare-exchanges per group).
Level 7 forms min(A[i], B[7-i]) of groups 0 and 1 and of groups 2 and 3, which keeps the
eight smallest keys of each pair as a bitonic sequence, and levels 8 to 10 sort both
with half-cleaners of distance 4, 2 and 1. Levels 11 to 14 repeat this for the two
remaining groups. The network has 136 compare-exchanges against the 496 compares of a
full comparison of 32 positions.

The proposals of path l leave on ``pat_valid_o`` with ``pat_path_o`` = l,
``PAT_LATENCY`` = 10 cycles after the path was taken, so path 7 leaves 17 cycles after
the request. ``pat_last_o`` marks path 7. A node of size 2 has 4 proposals, a rate-1
node of size 4 has 8 of its 10 fitting patterns, and every larger node has 8. Beta bits
beyond the node size are 0. The penalties are below 2,048, so they never saturate. An
LLR of -512 cannot occur, would be read as 511, and is flagged by an assertion.

Abort
-----

``abort_i`` empties both parts in the same cycle. Outputs shown in the abort cycle must
be ignored, nothing from earlier requests appears afterwards, and a new request is
accepted in the next cycle.

Ports
-----

================================ ========= ==============================================
Port                             Direction Description
================================ ========= ==============================================
``abort_i``                      in        Drop every request in flight
``sum_valid_i``                  in        Chunk valid, only while ``sum_ready_o``
``sum_first_i``, ``sum_last_i``  in        First and last chunk of a sum
``sum_rep_i``                    in        Repetition node, both sums wanted
``sum_lane_i[p]``                in        Lane p in use
``sum_llr_i[l][p]``              in        LLR of lane p of path l, held while busy
``sum_ready_o``                  out       No chunk being read
``sum_valid_o``                  out       Sums valid
``sum_zero_o[l]``                out       Penalty of all 0 for path l
``sum_one_o[l]``                 out       Penalty of all 1 for path l
``pat_valid_i``                  in        Proposal request, only while ``pat_ready_o``
``pat_spc_i``                    in        SPC node when high, rate-1 when low
``pat_size_log2_i``              in        log2 of the node size, 1 to 5 (2 to 5 SPC)
``pat_llr_i[l][i]``              in        LLR i of the node for path l, held while busy
``pat_ready_o``                  out       No request being issued
``pat_valid_o``                  out       Proposals of one path valid
``pat_path_o``, ``pat_last_o``   out       Their path, and path 7
``pat_prop_valid_o[j]``          out       Proposal j exists
``pat_penalty_o[j]``             out       Its penalty
``pat_beta_o[j]``                out       Its codeword
================================ ========= ==============================================

The block width of the sums is the parameter ``SUM_LANES`` (16). The SCL core passes
the same value to ``umt_nodes`` and ``umt_scl_ctrl``.

Area and timing
---------------

The unit was synthesized alone in the large build with the project's flow settings and
timed at 1.74 ns at the slow corner with the project's timing script, before placement,
with 600 ps of external delay on the inputs. The earlier figures are those of the
previous design, which placed a full comparison of the 32 positions and a 31-input count
per position in each of the eight paths and summed all ``NUM_PE`` lanes of every path in
one cycle. They were measured with the same flow configuration and timing script run by
hand and were not measured again.

========================================== ============ ========== ===============
Design, ``make synth-unit UNIT=umt_nodes``  Area (um2)   Cells      Worst slack
========================================== ============ ========== ===============
previous, one proposal unit per path        44,756       345,632    +310 ps
shared proposal unit, 16-lane sums          6,512        52,765     +156 ps
========================================== ============ ========== ===============

The area budget of the unit is 80,000 cells per engine. The worst path runs from
``sum_valid_i`` through the block select of the sums and the first adder level into its
pipeline register. The timing script reports only the worst path, so the slack of the
register-to-register paths is not given here.

Decode time and simulation speed
--------------------------------

The decode time through the whole block, from the first recovered LLR to the verdict,
is measured by ``make test TEST=decode_time``. The simulation speed is that of the same
run, as simulated cycles per second of processor time, because the wall time depends
on the load of the machine. Both runs used the same testbench build flags.

================================= ================ ================ ====================
Figure                            Before           After            Target
================================= ================ ================ ====================
Decode time, small build          959 cycles       1,214 cycles     1,700
Decode time, large build          937 cycles       not measured     1,400
Simulation speed, small build     17,200 cycles/s  18,200 cycles/s
Simulation speed, large build     not measured     not measured
================================= ================ ================ ====================

The small run simulates 217,241 cycles (378 us at 1.74 ns), in 12.6 s of processor time
before the change and 11.9 s after it. The large figure before the change is the one
measured with the previous design. The large build was not measured right after the
change. Later changes to the SCL core, its step pipeline among them, moved both builds,
and the decode times of the CI run of revision ebea6f9 (1,228 cycles large, 1,248 small)
are in the verification chapter (section Slot throughput and decode time).

Verification
------------

``make unit UNIT=nodes`` compares every path's proposals and every sum, and the cycle
in which each appears, with a reference in the testbench. The directed part covers every
node size and type with five LLR styles (small values with many ties, uniform, saturated
at +-511, small uniform, large), equal magnitudes on every position, saturated LLRs of
both signs, every lane count of the sums for rate-0 and repetition, and a saturating sum
over the largest node. The random part runs 4,000 requests of random size and type, back
to back or with gaps, beside 1,500 sums of one to eight chunks with partial and
scattered lane masks. Leftover LLRs lie beyond the node and in unused lanes, and the
ports carry new data as soon as a request has been taken. Aborts fall on every cycle of a
path issue and at random points of 300 requests with a sum beside them, each followed by
requests in the first cycle after the abort. A reset in mid-traffic ends the test.
