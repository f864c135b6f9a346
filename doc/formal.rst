Formal verification
===================

The path-metric sorter (``umt_pm_sort``) and the scheduler (``umt_sched`` with its
submodules) are checked with SymbiYosys in the small build. Each unit is placed
in a property wrapper in ``formal/`` that constrains its inputs with assumptions,
models its neighbours where it has any, and states every property twice: once as a
clocked assertion of one expression, which is the form Yosys accepts through
``read_slang``, and once as a concurrent assertion for simulation. The units are read
unchanged. Their own assertion macros are compiled out for Yosys (``UMT_NO_ASSERT``)
because those use implications that ``read_slang`` does not take. They stay on in
simulation.

``make formal`` runs both wrappers in Verilator with random stimulus, then every
SymbiYosys task listed below, and fails when a simulation fails or a task ends in
anything but PASS (a counterexample, a time-out or an error). Work files go to
``build/formal``.

Sorter
------

The wrapper keeps a copy of every request beside the pipeline and compares the
survivors with it ``LATENCY`` (14) cycles later. Requests follow the unit's input
rules, which are assumed: the valid entries of an active path are contiguous from
entry 0 and sorted by (penalty, rank) without a repeat, and their ranks are unique.
Reset can be asserted in any cycle after the first.

=============== ========================================================================
Property        Statement, checked whenever ``out_valid_o`` is high
=============== ========================================================================
latency         ``out_valid_o`` is ``in_valid_i`` delayed by 14 cycles
count           the number of active survivors is min(8, number of proposals)
contiguous      active survivors occupy slots 0 upwards
ascending       survivor keys (metric + m0, parent, rank) rise strictly with the slot
distinct        no (parent, rank) pair appears twice among active survivors
member          every active survivor is a proposal of an active parent, with the
                saturated sum of parent metric and penalty as its metric
smallest        a proposal that is not a survivor ranks after a full list of survivors
normalized      ``min_metric_o`` is the smallest proposal metric (0 without proposals)
                and survivor 0 has metric 0
inactive        an inactive slot has parent, rank and metric 0
=============== ========================================================================

Together, count, ascending, member and smallest state that the survivors are exactly
the eight smallest keys in ascending order, and that fewer than eight proposals leave
the remaining slots inactive.

To keep the proofs small, the wrapper narrows every parent metric and penalty before
it reaches the unit: the bits above ``FREE_BITS`` copy bit ``FREE_BITS``, so a metric is
either below 2^FREE_BITS or within 2^FREE_BITS of 65535, and sums both stay exact and
saturate. ``MAX_ENTRIES`` clears the valid bits of later entries, which gives the
two-proposal shape of single bits and repetition nodes. The list size stays 8 because
both builds use it. In simulation the wrapper passes the request unchanged.

Scheduler
---------

The wrapper drives the scheduler as the rest of the block would, with these models:

* Slot numbers count ticks, so every started slot has its own number. Ticks are at
  least ``TICK_MIN`` cycles apart.
* Each engine has a setup, a decode and a verdict stage. It accepts a job only into a
  free setup stage and moves a job on only into a free stage, at times chosen by the
  solver. The verdict stage reports done. At ``abort_o`` the setup and decode jobs are
  dropped and reported aborted one cycle later, as the engine does, and the verdict
  job runs on. With ``ENGINE_BOUND`` set, a stage passes its job on at the latest after
  that many cycles once the next stage is free.
* ``rec_ready_i`` is free. With ``READY_BOUND`` set, it is never low for more than that
  many cycles in a row.
* The table, RNTI, CORESET and CCE flag inputs are free in every cycle, which covers
  every table that could be active. Descriptors from ``DESC_LIMIT`` on are invalid, and
  a descriptor has at most ``CAND_LIMIT`` candidates.

====================== ==================================================================
Property               Statement
====================== ==================================================================
no_dispatch_at_tick    no job is offered in a tick's cycle
one_offer              at most one engine is offered a job in a cycle
dispatch_in_range      a dispatched decode index is below NUM_DECODES
dispatch_once          a decode of a slot is dispatched at most once
reported_before_end    when ``cur_slot_o`` moves past a slot (its SLOT_END is queued),
                       every job of that slot has been reported done or aborted
end_after_reports      the same, checked when the SLOT_END record leaves the FIFO
record_type            the scheduler emits only SKIP, ABORT and SLOT_END records
record_slot            every record between two SLOT_END records belongs to the slot of
                       the second, so a SLOT_END precedes every record of later slots
end_order              SLOT_END slot numbers increase
end_counts             a SLOT_END counts exactly the SKIP and ABORT records before it,
                       and its decode count equals the verdicts reported for the slot
                       plus its ABORT records, so no decode is lost or counted twice
end_in_time            once ``END_BOUND`` cycles have passed after a tick without another
                       tick, no slot older than the one started at that tick is waiting
                       for its SLOT_END
merged_once            no two jobs of one slot share cell, first CCE, AL, DCI size and
                       scrambling init
merged_rntis           a job's RNTI mask is the OR of the masks of every valid pair of
                       the slot with the job's merge key, each owner is the lowest
                       descriptor whose pair carried the RNTI, each multiple flag is set
                       exactly when a pair of another descriptor also carried it, and
                       the descriptor mask has one bit per contributing descriptor
====================== ==================================================================

Together, merged_once and merged_rntis state that each unique pair of a slot is
decoded at most once, and that each RNTI of each of its pairs is in exactly one job's
mask with the right owner. For merged_rntis the wrapper takes the pairs that passed
validation from the enumeration's output (``u_enum``), as the merge stage sees them,
and merges them itself in a table of ``TRACK_DEPTH`` keys that is cleared at the start
of each enumeration. A slot with more distinct keys than the table holds is not
checked. Validation is therefore not part of this property, and pairs skipped with
CLASS_BUDGET or LIST_FULL never reach a job, so the table needs no rule for them. A
decode that is never dispatched is reported by an ABORT record, whose contents are not
checked.

The RAM models are cut in the safety, progress and cover tasks (their read data is free
in every cycle). No property of these tasks reads the list contents, and a free merge
index or decode word only widens the behaviours that the control logic is checked
against. The merge task keeps the RAMs, because the job fields and the hit decisions
come from them, and it checks merged_once and merged_rntis alone.

Merge stage
-----------

A second wrapper (``umt_sched_merge_fv``) holds umt_sched_merge alone with the decode
list RAM of one context, so that pairs reach the merge in the first cycles of a proof
instead of after the descriptor walk. The pair, its take and the slot start are free
in every cycle, within these assumptions:

* cells 0 and 1 lie at global CCEs 0 and 128, first CCEs are below 128 and aligned
  to the AL, and the global first CCE agrees with the cell,
* descriptors do not decrease within a slot and are below NUM_DESC,
* A is 39 or 57 and CINIT is 0 or 1, so a cell has at most four classes,
* a slot starts only while the stage is empty and no pair is taken,
* a slot has at most ``TRACK_DEPTH`` (6) distinct merge keys.

The wrapper merges the valid pairs itself, two cycles behind the take so that each
pair meets the stage's write.

=========== ==========================================================================
Property    Statement
=========== ==========================================================================
decided     a valid pair is merged exactly when an earlier valid pair of the slot has
            its merge key, and is a new decode otherwise
written     the decode word written for a valid pair goes to the index of its key's
            first pair (the count of distinct keys before it, for a new key) and
            holds the pair's fields, the OR of the RNTI masks of the key's pairs so
            far, their owners, multiple flags and descriptor mask
=========== ==========================================================================

Three covers show that the index forward and the decode forward are used on a hit
and that a decode collects pairs of three descriptors. The class budget and a full
list cannot occur under these assumptions and are not checked here. The simulation
of this wrapper (200,000 cycles, up to 60 pairs per slot, 80 possible keys) runs the
same checks. With the decode forward removed from a copy of the RTL, or the index
forward, written fails in that simulation within its first 600 cycles.

Tasks
-----

The sorter is checked end to end and, because the end-to-end problem is large, also
stage by stage. The stage tasks (``UMT_FV_STAGES``) read the unit's pipeline registers
``order_key_q`` and ``net_q`` and check that the reorder stage leaves every path's
proposals sorted with absent entries last, and that each of the three merge layers
outputs the eight smallest of its two input lists in ascending order, given inputs as
the layer before leaves them (lists ascending, keys distinct). Every stage is a
pipeline with no enable and no feedback, and the BMC starts from unconstrained register
contents, so a stage BMC that reaches the first check covers every input of that
stage. The composition of the stages into the survivor properties is not checked by
the tool.

============ ===== ================================ ============ =====
Sorter task  Mode  Configuration                    Engine       Depth
============ ===== ================================ ============ =====
order        BMC   reorder stage, full width        smtbmc yices 4
merge_first  BMC   first merge layer, full width    smtbmc yices 6
merge_second BMC   second merge layer, full width   smtbmc yices 6
merge_last   BMC   last merge and normalization     smtbmc yices 6
prove        prove FREE_BITS 2, k-induction         smtbmc yices 16
bmc          BMC   FREE_BITS 4                      abc bmc3     18
pairs        BMC   FREE_BITS 4, MAX_ENTRIES 2       abc bmc3     18
cover        cover FREE_BITS 8                      smtbmc yices 20
============ ===== ================================ ============ =====

================= ===== ============================== ============ =====
Scheduler task    Mode  Configuration                  Engine       Depth
================= ===== ============================== ============ =====
safety            BMC   TICK_MIN 4, DESC_LIMIT 2,      smtbmc yices 32
                        CAND_LIMIT 2
progress          BMC   as safety, ENGINE_BOUND 4,     smtbmc yices 100
                        READY_BOUND 2, END_BOUND 64
merge             BMC   as safety, RAM models kept     smtbmc yices 36
merge_stage       BMC   merge stage wrapper            smtbmc       14
                                                       bitwuzla
merge_stage_cover cover merge stage wrapper            smtbmc       14
                                                       bitwuzla
cover             cover as safety                      smtbmc yices 36
================= ===== ============================== ============ =====

A sorter task stops after 600 s and a scheduler task after 1,200 s. The end-to-end
sorter output is first valid at step 16, so an end-to-end BMC checks the survivors of
the requests offered in steps 2 and 3. A scheduler slot with decodes first dispatches
at about step 27, because enumeration visits all eight descriptor indices and dispatch
waits for the last merge. In the merge stage wrapper the first pair can be taken at
step 1 and its decode word is written at step 3.

END_BOUND 64 allows two slots to close after one tick (a slot still closing at a tick
is not replaced), each with a verdict of up to 5 cycles and up to 8 SKIP or ABORT
records at 3 cycles each under the stated ready bound.

The sorter testbench offers 20,000 random requests at up to one per cycle, with metrics
near 0 and near saturation, short and empty lists, and a reset in mid-traffic followed
by a request in the first cycle after it. It runs the stage checks as well, once the
pipeline has been refilled after the start. The scheduler testbench runs 400,000 cycles
with full-size random tables redrawn at every tick, few distinct sizes and scrambling
inits so that candidates repeat, ticks 40 to 6,000 cycles apart, engine stages that
hold a job for up to 64 cycles, record stalls of up to 8 cycles, and a reset in
mid-traffic followed by a tick. It checks end_in_time with a bound of 2,400 cycles,
which covers the verdict in flight at the deadline and up to 128 SKIP and ABORT
records at 11 cycles each. The merge check is built separately (``UMT_FV_MERGE``), so
a failure of it does not hide the others.

Results
-------

The sorter figures below were measured one task at a time, with the command
``make formal FORMAL_TASKS=unit:task`` or the equivalent ``sby`` call in ``formal/``.
The scheduler tasks were run on the merged design, one ``sby`` call per task in
``formal/`` (``sby -f umt_sched.sby task``), several at a time on a shared machine, so
their times are wall-clock times under load. The simulations were run by
``make formal FORMAL_TASKS=``, which builds and runs every simulation and no task.
The bitwuzla run of merge_stage used a copy of the task file with that engine, which
the task file now names for both merge stage tasks.
Tasks that are not listed have not been run to an end in their present form.

============================= ========= ======= =========================================
Run                           Result    Time    Note
============================= ========= ======= =========================================
sorter order                  PASS      36 s    every request, full width
sorter merge_first            TIMEOUT   600 s   undecided at step 5
sorter cover                  PASS      75 s    all three covers reached at step 16
scheduler safety              TIMEOUT   1,201 s no failure in steps 0 to 16
scheduler progress            TIMEOUT   1,260 s no failure in steps 0 to 16
scheduler merge               TIMEOUT   1,255 s no failure in steps 0 to 17, no job yet
scheduler merge_stage         TIMEOUT   1,238 s no failure in steps 0 to 5 (yices)
scheduler merge_stage         TIMEOUT   1,202 s no failure in steps 0 to 5 (bitwuzla)
scheduler merge_stage_cover   PASS      945 s   index forward at step 4, decode forward
                                                at step 5, three descriptors at step 6
simulation, sorter            FAIL      1 s     order_stage at 11 ns, not examined here
simulation, scheduler         PASS      42 s    400,000 cycles, 384 SLOT_END records
simulation, scheduler merge   PASS      35 s    400,000 cycles, merged_rntis on
                                                slots of up to 64 keys
simulation, merge stage       PASS      1 s     200,000 cycles
============================= ========= ======= =========================================

A TIMEOUT is undecided beyond the steps given, and every one of them is listed in the
known issues. The whole-scheduler tasks time out before the first job of a slot, so
merged_once and merged_rntis have not been reached by the tool in the merge task.

Earlier runs of the end-to-end sorter properties (k-induction at depth 16 with
FREE_BITS 4, BMC at depth 18 with FREE_BITS 4 on yices and bitwuzla, and BMC of the
two-proposal shape on abc bmc3) all stopped at the first step with valid survivors
after 5 to 20 minutes without a result. They are undecided. An earlier safety BMC with
the RAM models kept found no failure in steps 0 to 19 and was stopped in step 20.

Two deliberate faults in a copy of the sorter were found. Exchanging the outputs of
the last compare-exchange (survivors 0 and 1 swapped) fails ascending and normalized
at step 16 of the end-to-end BMC in about a minute. Feeding the first merge level
B[i] instead of B[7 - i] fails merge_first at step 5 in 39 s. The properties are
therefore not vacuous.

Counterexamples
---------------

No scheduler task or simulation of the merged design has given a counterexample. The
cases below were found on earlier versions of the scheduler and are kept because each
became a check.

1. SLOT_END out of order. A slot without tables closes early and its SLOT_END is
   queued in the cycle of the next tick, after which the oldest context was taken
   from a stale register. The oldest context is now derived from the start order.
   The safety task has not yet reached the depth (20) of the original trace on the
   merged design, and the scheduler simulation passes.
2. Hang after the same start, with the next slot closing early as well. The
   scheduler simulation of the merged design runs 400,000 cycles with end_in_time
   and passes.
3. No merging. Two pairs with the same cell, first CCE, AL, DCI size and scrambling
   init were decoded twice. The merge simulation passes with merged_once and
   merged_rntis on every job.

What the proofs leave out
-------------------------

* No sorter property is proved for all cycles, and the end-to-end survivor properties
  are undecided. The reorder stage is covered for every request at full width. The
  merge layers are undecided at full width, so the survivor properties stand on the
  simulation and on the unit test of ``umt_pm_sort``.
* The narrowed metrics of the end-to-end tasks leave out most values between
  2^FREE_BITS and 65535 - 2^FREE_BITS, and carries across the middle bits.
* The scheduler BMC covers a few slots of at most 8 pairs. Full tables, a full decode
  list, the enumeration budget, the ninth class and long slots are left to simulation.
* Ticks in the proofs can be as close as 4 cycles, far closer than the 71,875-cycle
  slot. This widens the proof, since every larger spacing is included, but a failure
  found with close ticks must be checked for a realistic spacing (the cases above
  need none).
* The engine model reports every job exactly once, so the proofs do not cover an
  engine that loses or repeats a report.
* Record contents other than type, slot and counts are not checked, and the RTL's
  own assertions are not part of the proofs.
* The progress task stops at its time limit at depth 16, and the scheduler cover task
  has not been run on the merged design.
* The merge stage wrapper fixes two cell bases and two values each of A and CINIT,
  and allows at most six merge keys per slot.
