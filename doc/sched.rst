Scheduler
=========

umt_sched turns each slot's search-space tables into decode jobs and closes the slot
with its SKIP, ABORT and SLOT_END records. It enumerates the pairs at one per cycle (one
per candidate and size of a PDCCH descriptor, one per candidate and hypothesis v of a PBCH
descriptor), validates them, merges pairs with the same merge key into one decode, keeps
the decodes in per-level lists, dispatches them to the engines from the highest
aggregation level down and the PBCH decodes last, and reports what was skipped, merged
and aborted. The rules
seen at the ports (walk order, SKIP reasons and their order, merging, dispatch order,
record fields and record order) are those of the interface specification, sections
Scheduling, PBCH decoding, Records and Record order.

Structure
---------

The scheduler holds two slot contexts, so the closing of one slot overlaps the
enumeration and dispatch of the next. A context owns a decode list RAM, its counters
and its per-decode state bits. Enumeration and merging work on one context at a time
(the one started last), dispatch on the context in RUN, and closing on the oldest
context.

=================== ===== ==============================================================
Module              Lines Contents
=================== ===== ==============================================================
umt_sched           458   slot contexts, decode list RAMs, engine reports, errors, busy
umt_sched_enum      323   descriptor and candidate walk, validation
umt_sched_merge     339   class table, merge index and its layout, decode list updates
umt_sched_dispatch  188   per-level and PBCH lists, dispatch and job assembly
umt_sched_close     273   skip store, SKIP, ABORT and SLOT_END records, record FIFO
umt_sched_pkg       60    context, decode word and skip entry types
=================== ===== ==============================================================

The line counts are lines of logic, which excludes blank lines and comments.

The sizes are parameters of umt_sched, passed down to the submodules that use them. They
default to the build's sizes, and a proof can use a smaller instance. Record and job
fields keep the widths of the shared package, so a smaller instance zero-extends them.

============= ============ ==========================================================
Parameter     Default      Sets
============= ============ ==========================================================
DESC_COUNT    NUM_DESC     descriptors walked
CAND_COUNT    NUM_CAND     candidate table end, pair budget, skip store depth
DECODE_COUNT  NUM_DECODES  decode list depth and the per-decode state bits
CCE_COUNT     BANK_CCES    CCE flag inputs, CCE range check, merge index words
CLASS_COUNT   8            (size, CINIT) classes per cell
============= ============ ==========================================================

Slot contexts
-------------

============ ===================================================================
State        Meaning
============ ===================================================================
FREE         not in use
START        tick seen, waiting one cycle for the active tables
ENUM         pairs being enumerated and merged
RUN          decodes being dispatched and decoded
CLOSE        deadline passed or every decode finished, waiting for the engines
EMIT         closing records being queued
============ ===================================================================

At a tick the running context moves to CLOSE and is marked as past its deadline, and
a new slot starts in the other context unless ENABLE is low or a context that is
already past its deadline is still closing (an overrun). When the running context is in
START with tables, or in ENUM while the walk has not ended, the tick also marks it as
cut short (the ENUM_DEADLINE flag) and raises the ENUM_DEADLINE error. A tick in the
START cycle wins over the move to ENUM or RUN that the cycle would otherwise make. In the cycle after the tick
the slot number and the tables' valid flag are sampled. Without tables the context
goes straight to RUN with no decodes and the NO_TABLES flag. A context in RUN closes
early once every listed decode has been dispatched and reported.

Per context the scheduler keeps one bit per decode for dispatched, verdict done,
aborted and aborted in the decode stage. The engines report through three lanes each
(verdict done, setup aborted, decode aborted), and a report addresses its context by
the job's slot parity.

Enumeration
-----------

umt_sched_enum walks the descriptors and their candidates in the order of the
interface specification and has two pipeline stages. Stage 1 registers the
descriptor, the candidate read from the table and the pair's position. The register
block registers the candidate read, so ``cand_idx_o`` always carries the index of the
next cycle's pair, computed from the walker's next offset. The walker holds the current
descriptor in a register and reads the next one in the cycle before that descriptor's
LOAD cycle (the cycle that starts the walk for descriptor 0, and NEXT for the others), so
that the first candidate index of a descriptor comes from a register too. Stage 2
validates the pair and registers it with its first failing SKIP reason, its global
first CCE, RNTI mask and the CCE flag summary. The all-valid, any-zero and
any-saturated flags of an AL-aligned CCE group are read from five reduction trees of
the bank's CCE flags, one per aggregation level, so a candidate's CCEs are never
scanned. The walk spends one cycle loading a descriptor and one moving to the next,
so a descriptor with n pairs takes n + 2 cycles and an invalid one takes 2. It
counts pairs, and in the cycle in which the next pair would be past 2 x NUM_CAND it
stops and goes to DRAIN.

A PBCH descriptor walks each candidate once per set bit of V_MASK. The walker loads
V_MASK into a hypothesis register at LOAD and again at each new candidate, takes the
lowest set bit as the pair's v and clears it after the pair, so the candidate's last pair
is the one that leaves a single bit. A PBCH descriptor with V_MASK 0 is passed over like
an invalid one and takes 2 cycles. PDCCH pairs carry v = 0 whatever V_MASK holds.

Stage 2 validates a PBCH pair as a pair of AL8 and A = 32 with an empty RNTI mask, so the
CCE range, alignment and CCE valid checks and the flag summary use the AL8 reduction
tree, and the AL, A, K and RNTI set checks are switched off. CELL_MODE compares the
descriptor's PBCH bit with the PBCH bit of the cell's CORESET copy in the decode bank (0
for a cell at or above NUM_CELLS) and is checked right after CELL_OVERLAP, for both
modes.

After the last descriptor the walker spends one cycle in DRAIN and then waits in FLUSH
until both pipeline stages are empty. Without a stall the pipeline is empty after that
one cycle, whatever the last descriptor held, so the enumeration always ends three
cycles after the walk (the cycle counts of the interface specification, section
Scheduling). A tick clears the walker and both stages, so the pairs still in them are
not enumerated. The pairs that have entered merging complete in their own context.

The ENUM_BUDGET flag and error are set in the first DRAIN cycle after a stop at the
budget, from one signal and once per slot. A deadline during the drain therefore leaves
the slot with both, and a deadline in the stop cycle itself leaves it with neither.

Class table
-----------

Each cell has eight class registers of (mode, DCI size, CINIT, v) with a valid bit. A pair
that passed validation is compared with the eight classes of its cell in parallel. A
hit gives the class number. A miss takes the lowest free class, so classes are
numbered in order of first use, and a miss with no free class skips the pair with
CLASS_BUDGET. The class is written in the cycle of the lookup, so the next pair sees
it. The valid bits are cleared in the first cycle after a tick that starts a slot.

Merge index
-----------

The merge index is direct-mapped on (global first CCE, AL, class). Because a first
CCE is a multiple of its AL, the (CCE, AL) part has 256 + 128 + 64 + 32 + 16 = 496
values, and every class has an entry for each, 3,968 entries in all. The index RAM
(umt_ram_1r1w) has one 496-word address per (CCE, AL) and holds the eight class
entries of that address side by side. An entry holds the decode index and the cell,
and its valid bit is a flop. The 3,968 valid bits are cleared in one cycle together
with the class table.

=========== ============ =========================================================
Field       Bits         Meaning
=========== ============ =========================================================
cell        log2 cells   cell of the decode, checked on every hit
decode      log2 decodes index of the decode in the context's list
=========== ============ =========================================================

The word address is the level's first word (0, 256, 384, 448 and 480 for AL1 to AL16)
plus the global first CCE divided by the AL. A hit needs a set valid bit and an equal
cell. Firmware must keep cells apart, but the cell is stored and compared so that two
cells with overlapping CCE ranges are never merged. A pair that finds its entry held by
a decode of another cell becomes a new decode of its own and leaves the entry as it
is, so later pairs of the cell that created the entry still merge with it.

Merging
-------

A pair passes four stages, one per cycle, and a new pair can enter every cycle.

===== ========== ===================================================================
Stage Name       Work
===== ========== ===================================================================
P0    lookup     class compare and allocation, index word read, valid bits sampled
P1    decide     hit or miss, LIST_FULL, list append, index write, SKIP store write,
                 read of the decode word on a hit
P2    read       decode word registered, with the writes not yet landed forwarded
P3    update     decode word written: a new decode, or the merged fields of a hit
===== ========== ===================================================================

The decode word is registered at P2 before the update, so that the read-modify-write
never runs from the decode RAM's output through the update logic to its input in one
cycle. The decode is written two cycles after the pair's lookup. The last pair taken
before a tick therefore writes in the cycle after the next slot has become the
enumerating context, and the decode write goes to the context that was enumerating in
the cycle before. That write lands in T + 2 for a tick in cycle T, before the closing
slot's first ABORT read in T + 3 at the earliest.

P1 gives every pair exactly one outcome, in this order: its SKIP reason from
validation, CLASS_BUDGET, merged (a hit), LIST_FULL, or a new decode. A merged pair
is therefore never checked against LIST_FULL. The context counts PAIRS, DECODES,
SKIPS and MERGED at P1, so PAIRS = DECODES + SKIPS + MERGED holds for every slot,
including one cut short by its deadline. A new decode gets the next free index,
which is the context's decode count, and is appended to the list of its AL, or to the
PBCH list.

A decode list word holds the pair's fields (cell, first CCE, global first CCE, AL, A,
CINIT, mode, v, first descriptor, RNTI mask, CCE flags) and the fields that later pairs
update:

============ ================ ====================================================
Field        Bits             Meaning
============ ================ ====================================================
desc_mask    NUM_DESC         one bit per descriptor that contributed a pair
rnti_multi   16               a pair of another descriptor also carried the RNTI
rnti_owner   16 x 5           lowest descriptor that brought the RNTI into the mask
============ ================ ====================================================

A new decode starts with the pair's RNTI mask, every owner set to the pair's
descriptor, no multiple flag and the descriptor's bit in desc_mask. A hit ORs the
pair's mask in. For each RNTI of the pair that was not yet in the mask the owner
becomes the pair's descriptor, and for each that was, the multiple flag is set when
the owner is another descriptor. Descriptors are walked in increasing order, so the
first descriptor that brings an RNTI is the lowest one. The decode's descriptor
(DESC of its DTX and ABORT records) stays that of its first pair.

Forwarding
----------

The index is read one stage before it is written and a decode word two stages before,
so back-to-back pairs can meet a write that has not landed.

* An index write at P1 lands at the end of the cycle in which the next pair reads the
  same word at P0. A register keeps the last written word, its valid bits and its
  address for one cycle, and P1 takes the word from it when the addresses match.
* A decode write at P3 lands at the end of the cycle in which the pair two behind reads
  the decode at P1, and one cycle after the next pair has read it. P2 takes the old
  value from the pair at P3 when the indices match, and otherwise from a register that
  keeps the last written decode word and its index for one cycle. The newer of the two
  wins.

Older writes have landed before the read. A pair that misses and the pair after it that
hits the entry just created is the case that needs the index forward and the forward
from P3.

Decode lists and dispatch
-------------------------

umt_sched_dispatch keeps, per context, six linked lists of decode indices in creation
order (head, tail, and one next pointer per decode, in flops). List 0 holds the PBCH
decodes and lists 1 to 5 the PDCCH decodes of AL1 to AL16. Dispatch starts once
enumeration has ended and the last merge has been written, because a merged RNTI mask
is complete only then. The enumeration's end is delayed by two cycles for this. Dispatch
then walks the lists from the highest number down, so AL16 goes first and the PBCH
decodes follow the AL1 list.

For each decode it reads the decode word (READ), builds the job (LOAD) and offers it
(OFFER) to the lowest-numbered engine whose setup stage is free. The job carries the
slot number and parity, the decode index, the candidate, the mode and v, the first
descriptor, the
merged RNTI mask with owners and multiple flags, desc_mask (zero-extended to 32 bits),
the RNTI values of the active pool, the cell's CORESET registers of the decode bank
and the CCE flag summary. The screen settings are taken from ``screen_i`` at the
handshake. At a tick, and when the context leaves RUN, dispatch stops.

Closing and records
-------------------

The oldest context in CLOSE is emitted once every dispatched decode has been
reported. umt_sched_close then queues the slot's SKIP records, one ABORT record for
each listed decode without a verdict, and the SLOT_END record, in that order, into a
two-entry record FIFO.

SKIP records come from the skip store, a RAM of 4 x NUM_CAND entries written at P1
in enumeration order and read in the same order. Two slots never hold more than
4 x NUM_CAND pairs between them. The store still stalls the enumeration when it has
one free entry left, which keeps a place for the pair at P1.

The stall never holds a pair. While the walker has a pair to pick or either stage holds
one, that pair is at most the slot's 2 x NUM_CAND-th, so the slot has at most
2 x NUM_CAND - 1 entries in the store. The other context's slot can have all of its
2 x NUM_CAND pairs in the store only when it has no decode. Such a slot has no job in the
engines, and the closing logic is idle at the tick that starts the next slot, so with the
tick in cycle T the slot starts closing by T + 1 and reads its first entry by T + 2,
before the new walker reaches its first pair in T + 3. The store
therefore holds at most 4 x NUM_CAND - 2 entries while a pair is in the walker or its
stages, and it reaches the stall level only after the slot's last pair has left stage 2.
The hold logic of umt_sched_enum is kept as a guard. The formal chapter (section
Enumeration hold) gives the proof.

An ABORT record is built from the decode word and carries the first descriptor, the
merged RNTI mask (empty for a PBCH decode), desc_mask, the mode and v. A SKIP record
carries the mode and v of its pair from the skip store. Its stage is 0 for a decode never dispatched, 2 when
the engine reported it aborted in the decode stage and 1 otherwise. ABORT records
leave in decode index order, which is the order of creation.

SLOT_END carries DECODES, SKIPS, PAIRS and MERGED from the context counters, ABORTS
from the records just queued, the overrun count, and the flags. DECODES and ABORTS
include the PBCH decodes. DCIS, DTXS and PBCHS are left 0 here and filled in by umt_out. A slot whose
enumeration was cut by its deadline closes like any other. Its decodes were never
dispatched, so each gets an ABORT record of stage 0. While SLOT_END is
queued the context becomes FREE and ``cur_slot_o`` moves to the next slot.
``cur_slot_o`` and ``cur_slot_valid_o`` come from registers. They are loaded from the
next state of both contexts, so they change in the same cycle as the context state
they describe.

The ENUM_DEADLINE and ENUM_BUDGET flags are set from the condition that raises their
error and in the same cycle. The LATE_COMMIT flag is looked up when SLOT_END is queued,
so a refusal in that cycle or later leaves the record without it. The overrun count of
SLOT_END is counted in the tick's cycle from the signal that raises the OVERRUN error.

============= ======================================== ====================================
Flag          Set in                                   Error
============= ======================================== ====================================
NO_TABLES     first cycle after the tick, without      none
              tables
LATE_COMMIT   the cycle in which SLOT_END is queued,   LATE_COMMIT, raised by umt_regs in
              when ``late_valid_i`` is set and         the cycle of the refused write,
              ``late_slot_i`` names the slot           which sets ``late_slot_i`` from the
                                                       next cycle
ENUM_DEADLINE the tick's cycle, for a context in START ENUM_DEADLINE, same cycle
              with tables or in ENUM before the
              enumeration's end
ENUM_BUDGET   first DRAIN cycle after the stop         ENUM_BUDGET, same cycle
DEADLINE      the cycle in which SLOT_END is queued,   none
              past the deadline with ABORTS not 0
============= ======================================== ====================================

ENUM_DEADLINE and ENUM_BUDGET are raised at the latest in the tick's cycle of the slot's
deadline, before the tick has moved the slot counter, so ERR_FIRST records the counter
value of the slot's decode, the slot number of its records plus one.

Timing
------

The cycle counts below follow from the RTL, with the tick in cycle T. They assume no
record backpressure and a free engine.

=================================================== ================================
Step                                                Cycles
=================================================== ================================
tables sampled, walk started                        T + 1
first descriptor loaded (its LOAD cycle)            T + 2
walk, per descriptor                                2 + pairs
walk of W cycles to the end of enumeration          T + W + 3
pair from its walk cycle to P0                      2
P0 to P3                                            3
last pair's walk cycle to RUN                       6
RUN to the first job offered                        3
per further job                                     3
closing start to the first record queued            2
per SKIP record                                     2
per ABORT record                                    3
SLOT_END after the last ABORT record                2
=================================================== ================================

For a walk of W cycles (the sum of 2 + pairs over all descriptors) the first job is
offered in cycle T + W + 9. A full large-build slot of 32 descriptors and 512 pairs
therefore offers its first job 585 cycles after the tick.
