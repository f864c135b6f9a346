Formal verification
===================

The path-metric sorter (``umt_pm_sort``) and the scheduler (``umt_sched`` with its
submodules) are checked with SymbiYosys in the small build. Each unit is placed in a
property wrapper in ``formal/`` that constrains its inputs with assumptions, models its
neighbours where it has any, and states every property twice: once as a clocked assertion
of one expression, which is the form Yosys accepts through ``read_slang``, and once as a
concurrent assertion for simulation. The units are read unchanged. Their own assertion
macros are compiled out for Yosys (``UMT_NO_ASSERT``) because those use implications that
``read_slang`` does not take. They stay on in simulation.

Every wrapper starts a trace in reset (``formal/umt_fv_reset.svh``), except the sorter's
list-4 proof, which starts from any state. The scheduler wrapper and the merge stage
wrapper share one reference merge (``umt_fv_merge_ref``), which merges the valid pairs of
a slot by key and gives the decode word that each key must end with. The merge key type
(``cand_key_t``: mode, cell, first CCE, AL, DCI size, scrambling init and v) and the
function that takes it from a decode entry (``key_of``) are defined once, in the package
``umt_fv_pkg``, for the reference merge and both wrappers.

``make formal`` builds and runs the six wrapper simulations in Verilator and runs every
SymbiYosys task listed in ``FORMAL_TASKS``, ``FORMAL_JOBS`` at a time (``JOBS`` unless
set), in list order. It prints its wall time and one line per run, and fails when a
simulation fails or a task ends in anything but PASS (a counterexample, a time-out or an
error). A task whose options expect FAIL, a cover that must stay unreached, passes with
that result and is reported as FAIL as expected. ``make formal-ci`` runs the short subset
in ``FORMAL_CI_TASKS`` and ``FORMAL_CI_SIMS`` the same way. Work files go to
``build/formal``.

Sorter
------

The sorter is proved end to end at list 2 and at list 4, with 6-bit metrics. The unit
takes the list size L and the metric width as parameters (``PATH_COUNT`` and
``METRIC_BITS``, by default the package values 8 and 16), and the wrapper passes both on,
so the proofs read the RTL of the design unchanged. The parent and rank fields are
log2 L bits wide, and the latency (``LATENCY``) is log2 L (log2 L + 1) + 2 cycles: 4 at
list 2, 8 at list 4 and 14 at list 8.

The wrapper keeps a copy of every request beside the pipeline and compares the survivors
with it ``LATENCY`` cycles later. Requests follow the unit's input rules, which are
assumed: the valid entries of an active path are contiguous from entry 0 and sorted by
(penalty, rank) without a repeat, and their ranks are unique. Parent metrics, penalties,
the entries of inactive paths and the entries past the valid ones are free.

=============== ========================================================================
Property        Statement, checked whenever ``out_valid_o`` is high
=============== ========================================================================
latency         ``out_valid_o`` is ``in_valid_i`` delayed by ``LATENCY`` cycles
                (checked in every cycle)
count           the number of active survivors is min(L, number of proposals)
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

Together, count, ascending, member and smallest state that the survivors are exactly the
L smallest keys of the proposals of active paths, in ascending order, and that fewer than
L proposals leave the remaining slots inactive. Since the key is unique, ascending also
fixes the tie-break of the specification: equal metrics are ordered by parent slot and
then by rank, and a proposal of an inactive path is never kept.

Both proofs are complete for all cycles, by the following argument. The unit is a
pipeline without feedback: its valid bits and the wrapper's request copy are shift
registers, and every data register is loaded only from the stage before it, in the cycle
in which the valid bit of that stage is high. Whenever ``out_valid_o`` is high, the
survivors were therefore computed from the request of ``LATENCY`` cycles before, whatever
the state was before that request, and the other properties read only valid bits. Every
value that a property reads in a cycle is a function of the inputs and resets of the
``LATENCY`` cycles before it.

* list2 is a k-induction (mode prove) with smtbmc and yices, started in reset, with an
  induction length of 7. The induction step starts from any state, so by the argument
  above it needs no invariant beyond the properties. The base case reaches the first
  survivors of a request made right after reset (a property sampled at step k sees the
  values of step k - 1, so they are checked at step 6).
* list4 is a bounded check from any state (``UMT_FV_FREE_START``) with abc bmc3 at
  depth 10. Every register of the unit and the wrapper starts free, and reset and the
  inputs are free at every step. A step counter, the only register with a start value,
  holds the properties off until step ``LATENCY`` (8), which the properties sampled at
  step 9 see. Any cycle of any run from reset is reproduced at step 8 of such a trace
  by the inputs and resets of the ``LATENCY`` cycles before it (reset held over the first
  steps when the cycle lies closer to reset), so a pass covers every cycle of every run.

The cover task, at list 4 from reset, reaches a full list, a short list and a full list
whose last survivor is saturated.

Three planted faults, each in a copy of the RTL, fail both proofs: the exchange of the
normalizing level inverted fails ascending, the first merge level fed B[i] in place of
B[L - 1 - i] fails smallest, and the rank compare of the reorder stage inverted fails
distinct and member. At list 2 each fails in the base case within 6 s, at list 4 each at
step 9 within 2 minutes.

The same nine properties are concurrent assertions of the wrapper that Verilator runs in
the sorter simulations at list 8 with 16-bit metrics (the design's instance), at list 4
and at list 2, each with 6-bit metrics (``make formal-sim-pm_sort``,
``formal-sim-pm_sort_list4`` and ``formal-sim-pm_sort_list2``). Each offers 20,000 random
requests at up to one per cycle, with metrics near 0 and near saturation, short and empty
lists, and a reset in mid-traffic followed by a request in the first cycle after it.

``make formal-ci`` runs the list2 and cover tasks and the list-2 simulation of the sorter
(section Run time).

Scheduler
---------

The wrapper drives the scheduler as the rest of the block would, with these models:

* Slot numbers count ticks, so every started slot has its own number. Ticks are at least
  ``TICK_MIN`` cycles apart. With ``SLOT_BITS`` set, the numbers wrap at 2^SLOT_BITS,
  which still tells apart every slot that a trace of the task's depth can start.
* The descriptor, candidate and RNTI set tables, the RNTI pool, the screen settings, the
  CORESET copy and the CCE flags are free at every tick and held until the next one, as
  the interface specification keeps them for a slot. Descriptors from ``DESC_LIMIT`` on
  are invalid, and a descriptor has at most ``CAND_LIMIT`` candidates.
* The tables can be narrowed after the holding registers, so that the solver sees
  constants: RNTI sets use the RNTIs below ``RNTI_LIMIT`` only, scrambling inits keep
  their low ``CINIT_BITS`` bits, V_MASK keeps its bits below ``V_LIMIT``, and with
  ``PASS_DATA`` low the fields that only ride on the job (RNTI values, screen settings,
  CORESET fields other than base, size and the PBCH bit) are 0. Descriptor and cell modes
  are free, so PBCH and PDCCH pairs, and both CELL_MODE cases, meet in one slot.
* Each engine has a setup, a decode and a verdict stage. It accepts a job only into a free
  setup stage and moves a job on only into a free stage, at times chosen by the solver.
  The verdict stage reports done. At ``abort_o`` the setup and decode jobs are dropped and
  reported aborted one cycle later, as the engine does, and the verdict job runs on. With
  ``ENGINE_BOUND`` set, a stage passes its job on at the latest after that many cycles
  once the next stage is free. With ``FREE_RUN`` set, every stage passes its job on at
  once.
* ``rec_ready_i`` is free. With ``READY_BOUND`` set, it is never low for more than that
  many cycles in a row, and with ``FREE_RUN`` set it is always high.

====================== ==================================================================
Property               Statement
====================== ==================================================================
no_dispatch_at_tick    no job is offered in a tick's cycle
one_offer              at most one engine is offered a job in a cycle
dispatch_in_range      a dispatched decode index is below the decode list size
dispatch_once          a decode of a slot is dispatched at most once
reported_before_end    when ``cur_slot_o`` moves past a slot (its SLOT_END is queued),
                       every job of that slot has been reported done or aborted
end_after_reports      the same, checked when the SLOT_END record leaves the FIFO
record_type            the scheduler emits only SKIP, ABORT and SLOT_END records
record_slot            every record between two SLOT_END records belongs to the slot of
                       the second, so a SLOT_END precedes every record of later slots
record_order           no SKIP record of a slot follows one of its ABORT records
record_mode            a SKIP or ABORT record of a PBCH pair has AL8 and A = 32, a SKIP
                       record of a PBCH pair size select 0 and an ABORT record of a PBCH
                       decode an empty RNTI mask, and a PDCCH record has v = 0
end_order              SLOT_END slot numbers increase
end_counts             a SLOT_END counts exactly the SKIP and ABORT records before it,
                       and its decode count equals the verdicts reported for the slot
                       plus its ABORT records, so no decode is lost or counted twice
end_in_time            once ``END_BOUND`` cycles have passed after a tick without another
                       tick, no slot older than the one started at that tick is waiting
                       for its SLOT_END
merged_once            no two jobs of one slot share mode, cell, first CCE, AL, DCI size,
                       scrambling init and v
job_mode               a PBCH job has AL8, A = 32 and an empty RNTI mask, and a PDCCH job
                       has v = 0
pbch_last              no PDCCH job of a slot is dispatched after a PBCH job of the slot
merged_rntis           a job's RNTI mask is the OR of the masks of every valid pair of
                       the slot with the job's merge key, each owner is the lowest
                       descriptor whose pair carried the RNTI, each multiple flag is set
                       exactly when a pair of another descriptor also carried it, and
                       the descriptor mask has one bit per contributing descriptor
walker_not_held        the skip store never stalls the enumeration while the walker has
                       a pair to pick below its budget or either of its two stages
                       holds a pair
====================== ==================================================================

The three scheduler properties of the requirements map onto these as follows.

* Each unique candidate is decoded once: merged_once, merged_rntis and dispatch_once, on
  the full merge key, so they hold for PBCH pairs and their hypotheses as for PDCCH
  pairs.
* Reported once per matching RNTI, with the closing order: merged_rntis places each RNTI
  of each pair in exactly one job, with its owner and multiple flag, and record_type keeps
  the scheduler from writing any DCI record of its own. record_slot, record_order,
  end_order, end_counts, reported_before_end and end_after_reports give the closing order
  of the interface specification (section Record order). Whether a record is written only
  on a CRC match is decided in the engine (umt_crc and umt_screen), which the wrapper
  models and does not check.
* Completes or is reported aborted within a bound: end_in_time, with reported_before_end
  and end_counts for the reports that the SLOT_END accounts for.
* A PBCH decode is reported once, by its PBCH record or by one ABORT record. The engine
  model's verdict report stands for the PBCH record, so end_counts (a verdict or an ABORT
  record for every decode, none twice) and record_mode cover it, and job_mode and
  pbch_last give its job fields and its place after the PDCCH decodes.

Together, merged_once and merged_rntis state that each unique pair of a slot is decoded at
most once, and that each RNTI of each of its pairs is in exactly one job's mask with the
right owner. The reference merge takes the pairs that passed validation from the
enumeration's output (``u_enum``), as the merge stage sees them, in a table of
``TRACK_DEPTH`` keys cleared at the start of each enumeration. A slot with more distinct
keys than the table holds is not checked. Validation is therefore not part of this
property, and pairs skipped with CLASS_BUDGET or LIST_FULL never reach a job.

The tasks instantiate the scheduler with its size parameters at 2 candidates, 2 decodes,
16 bank CCEs (a 31-word merge index) and 2 classes, so its tables are the instance's full
tables and every RAM is held in flops. RNTIs are limited to 2, scrambling inits to 1 bit,
hypotheses to v = 0 and 1 (``V_LIMIT`` 2), and slot numbers to 3 bits. A PBCH candidate
then takes half of the 16 bank CCEs. The safety, pdr and cover tasks use one descriptor, and the
merge, merge cover and progress tasks two, because the owners and multiple flags of a
merge need pairs of two descriptors. The pair budget is 4, so up to 4 pairs per slot meet
a list of 2 decodes, and LIST_FULL, the budget, the class limit and a merge are
reachable. The design is unchanged: the sizes are module parameters whose defaults are
the build's, and the narrowing is done in the wrapper. The hold tasks of section
Enumeration hold use other sizes, given there.

Enumeration hold
----------------

The skip store stalls the enumeration when it has one free entry left (scheduler chapter,
section Closing and records), and the walker and its two stages are held while a pair
sits in stage 2. walker_not_held states that the stall never comes while the walker is in
its pair state below the budget or a stage holds a pair. The hold arms of umt_sched_enum
are therefore unreachable, by the counting argument of the scheduler chapter. The
property is proved by k-induction together with six invariants, which are asserted beside
it and make the argument inductive.

============== ===========================================================================
Invariant      Statement
============== ===========================================================================
hold_store     the store count equals the entries not yet read, which are SKIPS for a
               context in START, ENUM, RUN or CLOSE, the entries left to read for the
               context in EMIT, and none for a free context
hold_walker    a busy walker belongs to the context in ENUM, and its pair count is
               within the budget and equals that context's PAIRS plus the pairs in
               stage 1, stage 2 and the merge lookup, and an idle walker has both
               stages empty
hold_contexts  a live context has PAIRS = DECODES + SKIPS + MERGED within the budget and
               has dispatched listed decodes only, at most one context is running, a
               closing context beside a running one is past its deadline, at most one
               closing context is not, and a context just started is in START and is
               the newest
hold_dispatch  list heads and tails are listed decodes, a context with decodes has a
               list in use, and the decode that dispatch reads or offers is listed in a
               context in RUN
hold_emitter   the emitter is busy exactly when one context is in EMIT, and while it
               reads SKIP entries its count left lies between 1 and the context's SKIPS
hold_other     while the walker has a pair, the other context has fewer than
               2 x NUM_CAND entries in the store
============== ===========================================================================

hold_store, hold_walker and hold_other give walker_not_held directly. With a pair in the
walker or a stage, the enumerating context has at most 2 x NUM_CAND - 1 entries in the
store and the other context at most 2 x NUM_CAND - 1, which is one below the stall level
of 4 x NUM_CAND - 1. hold_dispatch bounds the list pointers but not the list order. That
is enough at 2 decodes, and a longer decode list would also need the next pointers.

The proof task (hold_prove) runs 4 descriptors and 4 candidates, so the pair budget is 8,
the store has 16 entries and stalls at 15. It keeps 2 decodes, 16 bank CCEs and 2 classes,
leaves ticks free in every cycle (``TICK_MIN`` 1) and the engines and record output free
to stall. The induction closes from length 9, and the task uses 12. Copies of the task
with 2 and with 8 candidates also passed, in 5 s and 7 s. With the stall level lowered to
4 x NUM_CAND - 3 in a copy of umt_sched_close (2 candidates, ``TICK_MIN`` 4), the
induction step failed walker_not_held within 10 s.

Two cover tasks, with 2 candidates and ``TICK_MIN`` 1, show that the proof is not
vacuous. stall_cover reaches the store at its stall level (store_stalled) and the store
one below it with a pair in stage 2 (store_near_stall), so the bound of the argument is
reached exactly. In the trace of store_stalled, two slots without SKIP or ABORT records
leave their SLOT_END records in the record FIFO while the output is stalled. The next
slot skips four pairs, and its emitter reads one entry and then waits on the full FIFO,
so the store keeps three. The slot after it skips four pairs as well and brings the store
to 7, after its last pair has left stage 2. hold_cover looks for the hold itself
(walker_held, the condition of walker_not_held) and expects it unreached.

Merge stage
-----------

A second wrapper (``umt_sched_merge_fv``) holds umt_sched_merge alone with the decode list
RAM of one context, so that pairs reach the merge in the first cycles of a trace instead
of after the descriptor walk. The pair, its take and the slot start are free in every
cycle, within these assumptions:

* cells 0 and 1 lie in the two halves of the bank, first CCEs are below ``CCE_LIMIT``
  (half the bank) and aligned to the AL, and the global first CCE agrees with the cell,
* descriptors do not decrease within a slot and are below NUM_DESC,
* a PDCCH pair has v = 0 and A of 32 or 57, a PBCH pair AL8, A = 32, no RNTIs and v of
  0 or 1, and CINIT is 0 or 1, so PBCH and PDCCH pairs meet on the same CCEs, A and
  CINIT, and a cell has at most eight classes,
* RNTI masks use the RNTIs below ``RNTI_LIMIT`` only,
* a slot starts only while the stage is empty and no pair is taken,
* a slot has at most ``TRACK_DEPTH`` (6) distinct merge keys.

The reference merge runs two cycles behind the take, so that it decides each pair in step
with the stage, and its decode word is compared with the stage's write one cycle later.
The tasks use 8 decodes, 32 bank CCEs and 8 classes, and RNTIs below 4. The stage
registers its decode read (scheduler chapter, section Merging), which moves each decode
write one cycle later, so merge_stage runs to depth 9.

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

Five covers show that the index forward and both decode forwards (from the update stage,
and from the register of the last write) are used on a hit, that a decode collects
pairs of three descriptors, and that a PBCH pair of v = 1 becomes a decode of its own on
an index word that already holds another class. The class budget and a full list cannot
occur under these assumptions and are not checked here.

Mutant m48
----------

Mutant m48 (verification chapter, section Mutants) weakens the busy output of
umt_sched_merge, which then no longer counts a pair that sits alone in the first or the
second merge stage. It is proved equivalent at the ports of umt_sched by two tasks of
``formal/umt_sched_busy.sby``. They read the mutated copy that ``mutants.py prove m48``
makes, with umt_sched_merge and umt_sched renamed ``umt_sched_merge_mutant`` and
``umt_sched_mutant``, so they do not run in ``make formal``. The wrapper
(``umt_sched_busy_fv``) holds the mutated scheduler alone. Every input is free in every
cycle, reset included, and the only assumption is reset in the first cycle. This admits
more traces than the environment of the scheduler wrapper, which holds the tables for a
slot and models the engines. The scheduler has the sizes of the merge and progress
tasks (2 descriptors, 2 candidates, 2 decodes, 16 bank CCEs and 2 classes) in the small
build.

The proof has two parts. The Yosys script of both tasks first checks the netlist
structure with three ``select`` assertions, which fail the task when they do not hold.
The forward cone of the changed net (busy_o of the mutated umt_sched_merge) contains no
flip-flop, latch or memory, and no output of the wrapper, which carries every scheduler
port but busy_o out as an output. The cone does contain busy_o. Since the copy differs
from the product RTL in that one line, its registers therefore take the same values as
those of the unchanged scheduler from the same state and inputs, and every port but
busy_o is the same function of them. The prove task then shows with abc pdr that busy_o
equals the unchanged expression, evaluated by the wrapper on the copy's own state, in
every reachable state. The invariant behind it is asserted and proved beside it.

============ ==============================================================================
Property     Statement
============ ==============================================================================
merge_live   while a pair is in a merge stage (the unchanged merge busy), a slot context
             is live
busy         busy_o of the mutated scheduler equals the OR of the live contexts, the
             enumeration busy, the unchanged merge busy, ``rec_valid_o`` and the
             emitter's activity
busy_apart   cover: the mutated merge busy is low while the unchanged one is high
============ ==============================================================================

The cover task (smtbmc with yices, depth 12) shows that the case the mutant changes is
reachable, so the proof is not vacuous. It is reached at step 8, with a pair alone in the
first merge stage.

``python3 dv/scripts/mutants.py prove m48`` passed in 22 s of wall time on the shared
machine, with the tasks of revision b6c4c2b, whose scheduler RTL is that of revision
a205319. The prove task took 18 s, of which abc pdr took 15 s on 776 latches, and the
cover task took 2 s. A second run on the committed revision passed in 15 s. An earlier form of the wrapper, which left the other scheduler ports
unconnected, took 183 s in abc pdr.

Two checks show that the tasks can fail. In a Yosys run of the same script with the
cone taken from a merge stage register (``p1_valid_q``) instead of the changed net, the
first ``select`` assertion failed. With the changed line replaced by ``assign busy_o = !p1_valid_q;`` in the copy,
pdr found a counterexample in frame 1. The task then ended in ERROR, not FAIL, because
sby's trace conversion stopped with an assertion of its own, so that run gave no trace.

A miter of the unchanged and the mutated scheduler with shared free inputs, which
compared all 13 outputs, was also run with abc pdr on the same instance. It needed the
RAM, FIFO and RAM read registers of the two copies, which have no reset, to start equal,
and had 8,410 latches. pdr must relate every register of one copy to its twin, and it was
stopped after 16 minutes in frame 14, with one of the 13 comparisons proved (trivially,
in frame 0). The proof therefore rests on the fan-out check and the single-copy proof.

The sizes of the builds are not proved. There, m48 rests on the argument of the
verification chapter (section Mutants), which does not depend on the sizes. The two
properties have no simulation counterpart, because the mutated copy is built only in the
mutant flow, where ``make mutants`` runs the scheduler unit testbench on it with the
design's own assertions.

Scheduler tasks
---------------

Every task starts in reset. The tasks of the scheduler wrapper run the reduced instance
of the section Scheduler, except the hold tasks, which run that of the section
Enumeration hold, and the merge stage tasks that of the section Merge stage. Depth is the
number of steps of the trace, and a property sampled at step k sees the values of step k
- 1.

================= ========================== =============================== ======== =====
Task              Properties                 Instance                        Engine   Depth
================= ========================== =============================== ======== =====
safety_prove      no_dispatch_at_tick,       1 descriptor, ``TICK_MIN`` 4    abc pdr  proof
                  one_offer,
                  dispatch_in_range,
                  record_type, record_order
safety            every property but         1 descriptor, ``TICK_MIN`` 12   abc bmc3 28
                  end_in_time and merging
progress          end_in_time                2 descriptors, ``TICK_MIN`` 4,  abc bmc3 44
                                             ``ENGINE_BOUND`` 2,
                                             ``READY_BOUND`` 1,
                                             ``END_BOUND`` 24
merge             merged_once, merged_rntis  2 descriptors, ``TICK_MIN`` 14, abc bmc3 19
                                             ``FREE_RUN``
cover             end_with_skip, merged_end, 1 descriptor, ``TICK_MIN`` 4,   smtbmc   28
                  two_slots, end_with_abort, ``FREE_RUN``                    yices
                  pbch_end, pbch_abort
slot_cover        next_after_abort           1 descriptor, ticks exactly 13  smtbmc   28
                                             cycles apart (``TICK_MIN`` and  yices
                                             ``TICK_MAX`` 13), ``FREE_RUN``
merge_cover       merged_job,                as merge                        smtbmc   20
                  merged_pbch_job
                                                                             yices
merge_stage       decided, written           merge stage wrapper, 8          abc bmc3 9
                                             decodes, 32 CCEs, 8 classes,
                                             RNTIs below 4
merge_stage_cover five covers                as merge_stage                  smtbmc   9
                                                                             bitwuzla
hold_prove        walker_not_held and the    4 descriptors, 4 candidates,    smtbmc   12
                  six hold invariants        ``TICK_MIN`` 1                  yices
stall_cover       store_stalled,             4 descriptors, 2 candidates,    smtbmc   30
                  store_near_stall           ``TICK_MIN`` 1                  yices
hold_cover        walker_held, expected      as stall_cover                  smtbmc   28
                  unreached                                                  yices
================= ========================== =============================== ======== =====

The pdr task proves its five properties for every depth, and hold_prove proves
walker_not_held for every depth by k-induction of length 12. The safety, progress, merge
and merge_stage tasks are bounded. The safety task leaves the engines and the record
output free, and the merge task runs them at full speed (``FREE_RUN``), because a job's
merged fields do not depend on when the engines take it. The progress task checks
end_in_time alone, because the safety properties of the same run cost far more solver
time per step.

A whole slot runs as follows in the trace of slot_cover, with reset at step 0. The tick
comes at step 1, the walk of the one descriptor and the merge follow, and the slot's
first job is taken by the engine at step 13. The next tick, at step 14, is the slot's
deadline and aborts the job in the engine's setup stage. The ABORT record leaves the
record FIFO at step 20 and the SLOT_END at step 22, and the next slot's first job is taken
at step 26, which the cover reports at step 27. Depth 28 of the safety task therefore
covers the tick, the enumeration and merging, the dispatch, the deadline abort, the
SLOT_END record and the next slot's first dispatch. The covers are reached with the ticks
and engines of the cover tasks, which the safety task also allows.

A slot whose job completes takes longer, because the engine needs three cycles and a tick
before the verdict stage would abort the job. By the cycle counts of the scheduler
chapter, its next slot's first job comes at step 28 or later, so depth 28 checks such a
slot through its SLOT_END but not the next dispatch. That trace was not run. With two
descriptors the walk takes two cycles more, so the first job comes at step 15. The
progress task at depth 44 checks the bound for every slot whose deadline tick comes by
step 17, which includes a deadline after the first dispatch. The merge task at depth 19
checks the first job of the first slot, but not the later jobs, the SLOT_END or the next
slot.

``END_BOUND`` 24 allows the verdict in flight at the deadline under ``ENGINE_BOUND`` 2, up
to four SKIP records (the pair budget of the instance) and two ABORT records, each slowed
by ``READY_BOUND`` 1, and the closing pipeline.

The results below come from one run of ``make formal FORMAL_JOBS=2 JOBS=2`` on a clean
clone of revision a205319 (section Run time). That RTL holds the PBCH pairs, the read
register of umt_sched_merge and the registered table reads. Every time is a wall time,
with two tasks running at once on an eight-core machine shared with layout and synthesis
runs. The scheduler simulations also check walker_not_held and its six invariants.

=================== =====================================================================
Run                 Result
=================== =====================================================================
safety_prove        PASS in 18 s, all five properties proved
safety              PASS, bounded at depth 28, in 626 s, within its limit of 2,700 s
progress            PASS, bounded at depth 44, in 58 s
merge               PASS, bounded at depth 19, in 45 s
cover               PASS in 186 s, within its limit of 1,200 s: pbch_abort at step 13,
                    end_with_skip at step 14, merged_end at step 16, two_slots at step
                    19, pbch_end at step 21, end_with_abort at step 25
slot_cover          PASS in 42 s, next_after_abort at step 27
merge_cover         PASS in 18 s, merged_job and merged_pbch_job at step 17
merge_stage         PASS, bounded at depth 9, in 340 s
merge_stage_cover   PASS in 11 s, index forward and pbch_pdcch_apart at step 4, decode
                    forward at step 5, older decode forward at step 6, three descriptors
                    at step 7
hold_prove          PASS in 10 s, base case and induction step of length 12 both pass
hold_cover          FAIL as expected in 244 s, within its limit of 900 s, walker_held
                    unreached at every step up to 27, the last of depth 28
stall_cover         PASS in 284 s, within its limit of 600 s: store_stalled at step 26
                    and store_near_stall at step 28
simulation,         PASS, 400,000 cycles, 433 SLOT_END records, 365 PBCH jobs and 185
scheduler           ABORT records of PBCH decodes
simulation,         PASS, 400,000 cycles, 433 SLOT_END records
scheduler merge
simulation, merge   PASS, 200,000 cycles
stage
=================== =====================================================================

Every depth and the step of every cover that was there before the PBCH pairs is the same
as in the earlier runs of these tasks. Only the times differ, with the load of the
machine.

hold_cover reaches two steps past the first step at which the store can stall (step 26
in stall_cover). Its bounded result adds nothing to the proof and is kept as a check that
the cover is still unreached when the RTL changes.

Merging over a whole slot was tried with two engines and not decided. At depth 32 on the
same instance with ``TICK_MIN`` 14, abc bmc3 finished step 18 after 66 s and was stopped
after two more minutes in step 19. At depth 20, a later run of abc bmc3 finished step 18
after 70 s and was stopped after four more minutes in step 19. smtbmc with bitwuzla, in a
copy of the task that differs only in its engine line, was stopped after two minutes in
step 19. The solver time per step grows about fourfold from step 17 on, where the first
job is compared with the reference merge, so depth 32 is far out of reach of the task's
time limit. The merge stage itself is checked by the merge_stage task, and merging over
long slots by the merge simulation.

abc pdr was also run on all eleven safety properties of a two-descriptor instance with
``TICK_MIN`` 12 and 16-bit slot numbers. It proved the five properties of the pdr task
within two minutes and left the other six open after four minutes, when it was stopped.
Those six relate the wrapper's records of jobs and slots to the scheduler's own
bookkeeping, and pdr did not find the invariants that link the two.

Tasks and results
-----------------

Each sorter task is listed with the configuration that ``formal/umt_pm_sort.sby`` now
holds. The sorter tasks list2 and list4 are proofs for all cycles (section Sorter). The
scheduler tasks and their results are given in the section Scheduler tasks.

================= =========================== =============================== ========== =====
Task              Properties                  Instance                        Engine     Depth
================= =========================== =============================== ========== =====
sorter list2      the nine sorter properties  list 2, 6-bit metrics, from     smtbmc     7
                                              reset, k-induction              yices
sorter list4      the nine sorter properties  list 4, 6-bit metrics, any      abc bmc3   10
                                              state
sorter cover      full, short and saturated   list 4, 6-bit metrics, from     smtbmc     11
                  survivor lists              reset                           yices
================= =========================== =============================== ========== =====

The results below come from the run of ``make formal FORMAL_JOBS=2 JOBS=2`` in section
Scheduler tasks, on revision a205319 at a load of 11 to 14. Every time is a wall time.

========================== ============================================================
Run                        Result
========================== ============================================================
sorter list2               PASS in 2 s, within its limit of 120 s, base case and
                           induction step both pass
sorter list4               PASS in 74 s, within its limit of 1,800 s: 3 s of Yosys,
                           then abc bmc3, all but a fraction of a second in step 9
sorter cover               PASS in 4 s, within its limit of 300 s, all three covers
                           at step 10
simulation, sorter         PASS, 20,000 cycles
simulation, sorter list 4  PASS, 20,000 cycles
simulation, sorter list 2  PASS, 20,000 cycles
========================== ============================================================

list4 is the sorter task that follows the load most. Run alone on one core with
``taskset``, at a load of 20 to 27, it took 833 s.

Sorter attempts
~~~~~~~~~~~~~~~

A run that was stopped or timed out before its last step gives the steps it finished,
which is not a pass of the task.

Before the list-4 task took its present form, list 4 was tried with the same wrapper
started in reset, on the unit before it was split into modules. A k-induction with
smtbmc and yices (depth 10) passed its base case in 3 s and was stopped after 26 minutes
in the induction step. abc pdr was stopped after about 5 minutes, still timing out on
single properties in frame 10. The bounded check from any state needs one solver call on
the same logic, and abc bmc3 finished it in 390 s on that unit.

The same bounded check was also tried once at list 8 with 4-bit metrics (depth 16), from
a copy of the task. Yosys took 5 minutes and abc bmc3 then spent the rest of the
2,400 s time limit in step 15, the first checked step, without a result. A second try
with 2-bit metrics, otherwise the same, took 1 minute of Yosys and also spent the rest of
its 2,400 s in step 15. The list-8 instance is therefore not proved.

The simulations run the same checks with random stimulus. The sorter simulations are
described in section Sorter. The scheduler testbench runs 400,000 cycles
with full-size random tables drawn for every tick, few distinct sizes and scrambling inits
so that candidates repeat, a third of the cells PBCH cells with most descriptors in the
mode of their cell and random V_MASK bits, ticks 40 to 6,000 cycles apart, engine stages that hold a job
for up to 64 cycles, record stalls of up to 8 cycles, and a reset in mid-traffic followed
by a tick. It checks end_in_time with a bound of 2,400 cycles, which covers the verdict in
flight at the deadline and up to 128 SKIP and ABORT records at 11 cycles each. The merge
check is built separately (``UMT_FV_MERGE``), so a failure of it does not hide the others.
The merge stage testbench runs 200,000 cycles with up to 60 pairs per slot, a third of
them PBCH pairs of v = 0 or 1 on the same CCEs and A as PDCCH pairs.

Run time
--------

``make formal FORMAL_JOBS=2 JOBS=2`` ran the twelve scheduler tasks, the three sorter
tasks and the six wrapper simulations from an empty build folder on a clean clone of
revision ff179e8, which holds the ENUM_BUDGET mend of umt_sched, in 1,003 s (17 minutes)
and passed, on an eight-core machine that it shared with synthesis, layout and test runs
at a load of about 4 to 6. The scheduler safety task took 641 s, merge_stage 349 s,
stall_cover 234 s, hold_cover 222 s (it fails as expected, section Enumeration hold) and
cover 184 s, and the other tasks ran beside them two at a time. stall_cover, at 234 s of
its 600 s limit, has the least margin, and a time-out fails the target (known issues).
On revision a205319 the same target took 1,083 s at a load of 11 to 14, and an earlier
tree 1,969 s at a load of about 20, so the times follow the load of the machine far more
than the task list.

``make formal-ci`` runs the sorter's list2 and cover tasks, the scheduler's
merge_stage, safety_prove and merge_stage_cover tasks and the pm_sort_list2 and
sched_merge_stage simulations. Run alone with ``make formal-ci JOBS=2`` on the shared
machine, on scheduler, sorter and wrapper sources that are the same as those of revision
a205319, it passed in 267 s, with merge_stage (265 s) as its longest task. merge_stage
took 340 s in the run above.

Counterexamples
---------------

No task of the present wrappers has given a counterexample of the design. The cases below
were found on earlier versions of the scheduler and are kept because each became a check.

1. SLOT_END out of order. A slot without tables closes early and its SLOT_END is queued
   in the cycle of the next tick, after which the oldest context was taken from a stale
   register. The oldest context is now derived from the start order.
2. Hang after the same start, with the next slot closing early as well. The scheduler
   simulation runs 400,000 cycles with end_in_time and passes.
3. No merging. Two pairs with the same cell, first CCE, AL, DCI size and scrambling init
   were decoded twice. The merge simulation passes with merged_once and merged_rntis on
   every job.

An earlier version of the scheduler wrapper left the tables free in every cycle. The
merge task on the build's sizes then failed merged_rntis at step 28 on two sizes of one
candidate whose first CCE and CORESET base both changed between the two reads. The interface specification
holds the tables and the CORESET copy for a slot, so the wrapper now holds them too.

What the proofs leave out
-------------------------

* The sorter is proved at list 2 and list 4 with 6-bit metrics. The design's instance
  (list 8, 16-bit metrics) is the same RTL with other parameter values, and it rests on
  the list-8 simulation of the wrapper and on the pm_sort unit test.
* Of the scheduler properties, only the five of the pdr task and walker_not_held are
  proved for every depth. The others are bounded, at the depths in the table, on the
  reduced instance. The sizes of the builds, slots with more than four pairs, and slots
  longer than the depth are left to simulation. walker_not_held is proved on an instance
  of 4 candidates and 2 decodes, and the build sizes rest on the counting argument of the
  scheduler chapter and on the wrapper simulation.
* Merging is checked by the tool only for the jobs of the first slot of a trace. Its
  SLOT_END and the next slot's jobs rest on the merge simulation.
* RNTIs are limited to 2, scrambling inits to 1 bit, hypotheses to v = 0 and 1 and slot
  numbers to 3 bits, and the fields that only ride on the job are 0. The other six
  hypotheses differ only in the value of v, which the merge key compares as a whole. Job fields other than the merge key, the RNTI
  masks, owners and multiple flags and the descriptor mask are not checked.
* Ticks are at least 4 cycles apart in the pdr, progress and cover tasks, 12 in the safety
  task and 14 in the merge tasks, and exactly 13 in slot_cover, far closer than the
  71,875-cycle slot. This widens the check, since every larger spacing is included, but a
  failure found with close ticks must be checked for a realistic spacing.
* The merge tasks run the engines and the record output at full speed.
* Whether a DCI record is written only on a CRC match is decided in the engine, which the
  scheduler wrapper models and does not check.
* The engine model reports every job exactly once, so the proofs do not cover an engine
  that loses or repeats a report.
* Record contents other than type, slot and counts are not checked, and the RTL's own
  assertions are not part of the proofs.
* The merge stage wrapper fixes two cell bases and two values each of A and CINIT, RNTIs
  below 4 and at most six merge keys per slot.
* The equivalence of mutant m48 at the ports of umt_sched is proved on the reduced
  instance of section Mutant m48 only.
