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
(``cand_key_t``: cell, first CCE, AL, DCI size and scrambling init) is defined once, in the
package ``umt_fv_pkg``, for the reference merge and the scheduler wrapper.

``make formal`` builds and runs the six wrapper simulations in Verilator and runs every
SymbiYosys task listed in ``FORMAL_TASKS``, ``FORMAL_JOBS`` at a time (``JOBS`` unless
set), longest first. It prints one line per run and fails when a simulation fails or a
task ends in anything but PASS (a counterexample, a time-out or an error). Work files go
to ``build/formal``.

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

``make formal-ci`` runs the subset that fits CI: the list2 and cover tasks and the list-2
simulation (``FORMAL_CI_TASKS`` and ``FORMAL_CI_SIMS``). ``make formal-ci JOBS=2`` took
53 s from an empty build folder on the eight-core machine at a load of about 21.

Scheduler
---------

The wrapper drives the scheduler as the rest of the block would, with these models:

* Slot numbers count ticks, so every started slot has its own number. Ticks are at least
  ``TICK_MIN`` cycles apart.
* The descriptor, candidate and RNTI set tables, the RNTI pool, the screen settings, the
  CORESET copy and the CCE flags are free at every tick and held until the next one, as
  the interface specification keeps them for a slot. Descriptors from ``DESC_LIMIT`` on
  are invalid, and a descriptor has at most ``CAND_LIMIT`` candidates.
* Each engine has a setup, a decode and a verdict stage. It accepts a job only into a free
  setup stage and moves a job on only into a free stage, at times chosen by the solver.
  The verdict stage reports done. At ``abort_o`` the setup and decode jobs are dropped and
  reported aborted one cycle later, as the engine does, and the verdict job runs on. With
  ``ENGINE_BOUND`` set, a stage passes its job on at the latest after that many cycles
  once the next stage is free.
* ``rec_ready_i`` is free. With ``READY_BOUND`` set, it is never low for more than that
  many cycles in a row.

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

Together, merged_once and merged_rntis state that each unique pair of a slot is decoded at
most once, and that each RNTI of each of its pairs is in exactly one job's mask with the
right owner. The reference merge takes the pairs that passed validation from the
enumeration's output (``u_enum``), as the merge stage sees them, in a table of
``TRACK_DEPTH`` keys cleared at the start of each enumeration. A slot with more distinct
keys than the table holds is not checked. Validation is therefore not part of this
property, and pairs skipped with CLASS_BUDGET or LIST_FULL never reach a job.

The proofs instantiate the scheduler with its size parameters at 2 descriptors, 4
candidates, 4 decodes, 32 bank CCEs (a 62-word merge index) and 2 classes, so its tables
are the instance's full tables and every RAM is held in flops. Up to 16 pairs per slot
meet a list of 4 decodes and a budget of 8 pairs, so LIST_FULL, the budget and the class
limit are reachable. A slot started by a tick at step 1 offers its first job at step 16.

Merge stage
-----------

A second wrapper (``umt_sched_merge_fv``) holds umt_sched_merge alone with the decode list
RAM of one context, so that pairs reach the merge in the first cycles of a trace instead
of after the descriptor walk. The pair, its take and the slot start are free in every
cycle, within these assumptions:

* cells 0 and 1 lie in the two halves of the bank, first CCEs are below ``CCE_LIMIT``
  (half the bank) and aligned to the AL, and the global first CCE agrees with the cell,
* descriptors do not decrease within a slot and are below NUM_DESC,
* A is 39 or 57 and CINIT is 0 or 1, so a cell has at most four classes,
* RNTI masks use the RNTIs below ``RNTI_LIMIT`` only,
* a slot starts only while the stage is empty and no pair is taken,
* a slot has at most ``TRACK_DEPTH`` (6) distinct merge keys.

The reference merge runs two cycles behind the take, so that each pair meets the stage's
write. The tasks use 8 decodes, 32 bank CCEs and 4 classes, and RNTIs below 4.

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

Three covers show that the index forward and the decode forward are used on a hit and
that a decode collects pairs of three descriptors. The class budget and a full list cannot
occur under these assumptions and are not checked here.

Tasks and results
-----------------

Each task is listed with the configuration that ``formal/umt_pm_sort.sby`` and
``formal/umt_sched.sby`` now hold. The sorter tasks list2 and list4 are proofs for all
cycles (section Sorter). A scheduler task is a bounded check of the depth given.

================= =========================== =============================== ========== =====
Task              Properties                  Instance                        Engine     Depth
================= =========================== =============================== ========== =====
sorter list2      the nine sorter properties  list 2, 6-bit metrics, from     smtbmc     7
                                              reset, k-induction              yices
sorter list4      the nine sorter properties  list 4, 6-bit metrics, any      abc bmc3   10
                                              state
sorter cover      full, short and saturated   list 4, 6-bit metrics, from     smtbmc     11
                  survivor lists              reset                           yices
scheduler safety  every property but          2 descriptors, 4 candidates,    abc bmc3   25
                  end_in_time and merging     4 decodes, 32 CCEs, 2 classes,
                                              ``TICK_MIN`` 32
scheduler         end_in_time                 as safety, ``TICK_MIN`` 4,      abc bmc3   44
progress                                      ``ENGINE_BOUND`` 2,
                                              ``READY_BOUND`` 1,
                                              ``END_BOUND`` 24
scheduler merge   merged_once, merged_rntis   as safety                       abc bmc3   18
scheduler cover   five covers of the          as safety, ``TICK_MIN`` 4       smtbmc     30
                  wrapper                                                     yices
merge_stage       decided, written            8 decodes, 32 CCEs, 4 classes,  abc bmc3   8
                                              RNTIs below 4
merge_stage_cover three covers                as merge_stage                  smtbmc     9
                                                                              bitwuzla
================= =========================== =============================== ========== =====

The results below come from ``make formal FORMAL_JOBS=1 FORMAL_TASKS=<unit>:<task>``
(one task at a time), started on one core with ``taskset`` on a six-core machine at a
load of about 7 from other builds. The sorter tasks ran the same way on an eight-core
machine at a load of 20 to 27 from other builds, on the present wrapper and RTL. Every
time is a wall time. A run that was stopped or timed
out before its last step gives the steps it finished, which is not a pass of the task.

========================== ============================================================
Run                        Result
========================== ============================================================
sorter list2               PASS in 10 s, within its limit of 120 s; base case and
                           induction step both pass
sorter list4               PASS in 833 s, within its limit of 1,800 s: 21 s of
                           Yosys, then abc bmc3, nearly all of it in step 9
sorter cover               PASS in 18 s, within its limit of 300 s, all three covers
                           at step 10
scheduler safety           PASS, bounded at depth 25, in 184 s
scheduler progress         PASS, bounded at depth 44, in 210 s
scheduler merge            PASS, bounded at depth 18, in 131 s
scheduler cover            PASS in 1,039 s, within its limit of 1,200 s: end_with_skip
                           at step 14, merged_end at step 16, merged_job at step 17,
                           two_slots at step 19 and end_with_abort at step 27
merge_stage                PASS, bounded at depth 8, in 143 s
merge_stage_cover          PASS in 13 s, index forward at step 4, decode forward at
                           step 5, three descriptors at step 6
simulation, sorter         PASS, 20,000 cycles
simulation, sorter list 4  PASS, 20,000 cycles
simulation, sorter list 2  PASS, 20,000 cycles
simulation, scheduler      PASS, 400,000 cycles, 397 SLOT_END records
simulation, scheduler      PASS, 400,000 cycles
merge
simulation, merge stage    PASS, 200,000 cycles
========================== ============================================================

The six scheduler tasks and the three scheduler simulations ran as one
``make formal FORMAL_JOBS=1`` in 1,885 s, after the merge key type moved to
``umt_fv_pkg``. Every one of them gave the result listed before the move, except the
scheduler cover task, which had earlier reached its time limit with end_with_abort
unreached on the loaded eight-core machine and now reaches all five covers. Its margin
under the limit is small, so it can still time out on a loaded machine.

Sorter attempts
~~~~~~~~~~~~~~~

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

The simulation figures are from ``make formal-sim-pm_sort``, ``formal-sim-pm_sort_list4``,
``formal-sim-pm_sort_list2``, ``formal-sim-sched``,
``formal-sim-sched_merge`` and ``formal-sim-sched_merge_stage`` (the simulations of
``make formal``) on the present wrappers and RTL.

Depth is the number of steps of the trace, and a property sampled at step k sees the
values of step k - 1. A scheduler slot started by a tick at step 1 offers its first job at
step 16 (found by a one-off abc bmc3 run that asked for a job), so the safety and merge
tasks check the first jobs of a slot and the engine reports for them, but no SLOT_END
after a deadline, which needs a second tick at least ``TICK_MIN`` (32) cycles after the
first. A one-off run that asked for a SLOT_END with an ABORT record found none in steps 0
to 31.

The progress task checks end_in_time alone, because the safety properties of the same
run cost far more solver time per step. It uses ticks as close as 4 cycles and
``END_BOUND`` 24, which allows up to eight SKIP and ABORT records at two cycles each under
``READY_BOUND`` 1 and the engine and pipeline delays under ``ENGINE_BOUND`` 2. At depth 44 the bound is checked for every slot closed by a tick up to step 19, which
includes a deadline after the first dispatch (step 16). A slot closed later rests on the
simulation.

The simulations run the same checks with random stimulus. The sorter simulations are
described in section Sorter. The scheduler testbench runs 400,000 cycles
with full-size random tables drawn for every tick, few distinct sizes and scrambling inits
so that candidates repeat, ticks 40 to 6,000 cycles apart, engine stages that hold a job
for up to 64 cycles, record stalls of up to 8 cycles, and a reset in mid-traffic followed
by a tick. It checks end_in_time with a bound of 2,400 cycles, which covers the verdict in
flight at the deadline and up to 128 SKIP and ABORT records at 11 cycles each. The merge
check is built separately (``UMT_FV_MERGE``), so a failure of it does not hide the others.
The merge stage testbench runs 200,000 cycles with up to 60 pairs per slot.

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
* The scheduler tasks are bounded, at the depths in the table, on the reduced sizes above.
  The sizes of the builds, long slots and the SLOT_END after a deadline in the safety and
  merge tasks are left to simulation.
* Progress is checked by the tool only for slots closed in their enumeration.
* Ticks in the safety and merge tasks are at least 32 cycles apart and in the progress
  task at least 4, far closer than the 71,875-cycle slot. This widens the proof, since
  every larger spacing is included, but a failure found with close ticks must be checked
  for a realistic spacing.
* The engine model reports every job exactly once, so the proofs do not cover an engine
  that loses or repeats a report.
* Record contents other than type, slot and counts are not checked, and the RTL's own
  assertions are not part of the proofs.
* The merge stage wrapper fixes two cell bases and two values each of A and CINIT, RNTIs
  below 4 and at most six merge keys per slot.
