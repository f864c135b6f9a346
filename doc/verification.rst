Verification
============

The block is checked against one transaction-level reference model, written from the
decoding algorithm chapter and the interface specification by engineers who did not read
the RTL. The class-based top-level testbench drives the real ports, plays firmware, and
compares every record with the model bit for bit and every DCI payload with the payload
that was encoded. The hardest units also have testbenches of their own: the SCL core at
engine level, the path-metric sorter and node units, rate recovery, code configuration,
CRC, screen and the scheduler. A FIFO and arbiter testbench covers the library. Formal proofs of the
sorter and scheduler are described in their own chapter.

Every test prints one line, ``TEST <name> PASSED`` or ``TEST <name> FAILED: <reason>``.
``make test BUILD=<build>`` runs the suite of the build (``dv/tests/suite_<build>.txt``
and the unit testbenches that ``dv/unit/units.txt`` names for the build) and ends with
the line ``N passed, N failed``. Tests listed in ``dv/tests/known_failures.txt`` still run, and
their failures are counted apart. Each of them stands in the known-issues list.

All simulations start from a random state (``+verilator+rand+reset+2``) with assertions
on, and a cycle watchdog fails a test that stops making progress.

A protocol or response error seen by a driver or monitor (the AXI4 write port monitor,
an AXI4-Lite access that must succeed, a refused CORESET commit, a slot counter that
differs from the ticks) is written to the error log, and the watchdog process ends the
run at the next clock with that message as the reason of the FAILED line. A failed
design assertion, or a consistency check of the reference model, prints its ``%Error``
line and counts in the simulator's error count. The testbench raises the simulator's
error limit to 1,000 at the start, so the run goes on, and the watchdog process ends it
at the next clock with a FAILED line that gives the count and points to the first
``%Error`` line. A run that reaches the limit is stopped by the simulator without a
TEST line. Every unit testbench holds a guard module that raises the limit in the same
way and ends the run with the unit's FAILED line within a nanosecond of the first error.
``run_tests.sh`` counts a run as failed when its log has no TEST line or more than one,
when the TEST line names another test than the one asked for (a misspelt ``+UMT_TEST``
falls back to blind_slot), or when the exit code is nonzero, and gives the first error
line of its log as the reason.


Reference model and top-level testbench
---------------------------------------

Reference model
~~~~~~~~~~~~~~~

The transaction-level model is written from the decoding algorithm chapter and the
interface specification, without reference to the RTL. It lives in ``dv/model`` and has
two layers. ``umt_scl_model`` implements the fixed-point decoder of one candidate, and
``umt_model`` predicts every record of a slot from a ``umt_slot_txn``. Both builds use
the same model, because the decoder gives bit-identical results in both.

The constant tables (the TS 38.212 reliability sequence below 512 and the input-bit
interleaver pattern for K_IL_max = 164) are generated from py3gpp by
``dv/model/gen_model_tables.py`` into ``umt_model_tables.svh``. The RTL's own tables are
never read, so the model stays an independent implementation. The sub-block interleaver
pattern and the CRC-24C polynomial are typed in from the standard.

The decoder walks the node tree recursively and keeps a full copy of the LLRs and partial
sums of every path, so it has no lazy copy and no pointer tables. A selection copies the
state of each survivor's parent for the stages at and above the current node.

``umt_scl_model`` has these entry points, which the unit testbenches call directly.

================= ======================================================================
Function          Result
================= ======================================================================
code_params       N (and its log2), K, E and the rate-matching mode for (A, AL)
frozen_mask       one bit per u position, 1 when frozen
node_classes      class of every node, heap indexed from node 1
candidate_regs    global REG addresses (global CCE x 6 + REG slot) in mapping order
gather_llrs       the E received LLRs of a candidate from a CCE-indexed bank
rate_recover      quality sums and the channel LLRs in code order
decode            active bits, 16-bit metrics, 20-bit offset and the information bits
                  of the eight slots, bit j being the j-th decided bit
select            survivors of one 2L-to-L selection from per-path proposals, with
                  parent, rank, normalised metric and the subtracted minimum
crc_syndrome      the block c in natural order and its 24-bit syndrome, with or without
                  the 24 leading ones
rnti_decide       the winning path of every matching RNTI of a mask
pbch_gather       the 864 LLRs of a PBCH candidate, its eight CCEs in bank order
pbch_decide       the matching path of a PBCH decode (zero syndrome without leading
                  ones, smallest reported metric, lowest slot on a tie)
screen            fail bits, reliability figure and saturated fraction
================= ======================================================================

``gold_sequence`` and ``rate_recover`` take the offset of the first scrambling bit, which
is 0 for a PDCCH candidate and 864 v for a PBCH decode.

After each decode the model also holds the number of visits per node class and the
number of selections, which give the node-visit count of the budget. For N = 512 and
K = 164 it finds 10 or 11 rate-1 nodes, 11 or 12 SPC nodes and 11 or 12 repetition
nodes at AL4, AL8 and AL16.

Slot prediction
~~~~~~~~~~~~~~~

``umt_model::predict`` builds the decode bank from the cells' streamed LLRs, walks the
descriptors in the scheduler's order, validates each (candidate, size) pair in the
interface specification's check order, merges pairs with the same cell, first CCE, AL,
size and scrambling init, and decodes every unique decode. Cells are dropped as the interface
specification's section Overlapping cells states, judged on the slot's CORESET set. A
dropped cell's stream is left out of the decode bank, and every pair of it is skipped
with CELL_OVERLAP before any other check. A CORESET DURATION of 0 is mapped as one
symbol. The result is a
``umt_model_slot`` holding the SKIP records in enumeration order, the unique decodes
with their DCI and DTX records, the pair and merge counts and the flags. Sequence
numbers are left at 0 because the writer assigns them.

Merging follows the Scheduling section of the interface specification. A valid pair is
looked up among the slot's decodes before the list is checked, so a pair that hits an
existing decode is merged even when the list holds NUM_DECODES decodes, and only a miss
is skipped with LIST_FULL. A hit ORs the pair's RNTI mask into the decode and sets the
descriptor's bit of DESC_MASK. An RNTI new to the mask is owned by the pair's
descriptor, and an RNTI already in it gets the multiple flag when the pair's descriptor
is not its owner. The decode keeps the descriptor of its first pair. Every DCI record
names the owner of its RNTI and carries its multiple flag in FLAG, and the DTX and
ABORT records carry DESC_MASK. ``umt_model_slot::dispatch_order`` lists the decodes
from AL16 down to AL1, in creation order within a level.

A PBCH descriptor gives one pair per set bit of V_MASK, in increasing v, with A = 32,
AL8 and an empty RNTI mask, and is checked for CELL_OVERLAP, CELL_MODE, CCE_RANGE, ALIGN,
CCE_MISSING, CLASS_BUDGET and LIST_FULL in that order. A PDCCH pair is checked for
CELL_MODE right after CELL_OVERLAP. The merge key and the per-cell class add the mode and
v, and a PDCCH pair has v = 0 whatever its V_MASK holds. PBCH decodes come after every
PDCCH decode in ``dispatch_order``, in creation order. Each PBCH decode that reaches the
verdict gives one PBCH record, whatever DTX_EN says, and its SKIP and ABORT records carry
the PBCH bit and v.

Records that depend on timing are not predicted. The slot-end record is built by
``slot_end_record`` once the scoreboard knows which decodes were aborted at the
deadline, and ``umt_model_decode::abort_record`` gives the ABORT record of a decode for
any stage.

Testbench
~~~~~~~~~

``umt_tb`` instantiates ``umt_top`` with a 575 MHz clock and releases the reset after a
random number of cycles. Two AXI4-Lite masters share the slave port through a
transaction-level arbiter in the testbench, one for the slot sequencer and one for the
firmware model. A watchdog ends the test after ``+UMT_MAX_CYCLES`` cycles (3,000,000
unless given). Every cycle in reset, the testbench checks that every ready and valid
output of the block is low.

The firmware model polls RING_WR_IDX after random delays, reads each new record from
the ring memory, compares it with the write that the memory saw for that index, and
writes RING_RD_IDX after a random batch, so the ring fills and backpressure reaches the
engines. A write that was answered with an error must leave a record whose sequence
number differs, which is how firmware sees the gap. A test that reads the ring with its
own firmware holds the firmware model (``fw_hold``) and hands it its read index when it
releases it (``fw_release``), so that the model does not wait for records that the test
has already taken.

Every record then goes to two checkers.

============================ =============================================================
Checker                      Checks
============================ =============================================================
umt_order_checker            consecutive sequence numbers from 0 after reset, slot order,
                             engine records before SKIP before ABORT before SLOT_END,
                             SLOT_END counts and DEADLINE flag against the records written,
                             and PAIRS = DECODES + SKIPS + MERGED in every SLOT_END
umt_scoreboard               SKIP records in order and bit-exact, every DCI and DTX record
                             bit-exact against the model in any order among decodes, each
                             decode giving either all its verdict records or one ABORT,
                             the SLOT_END record, at most one DCI record per decode and
                             RNTI and only for an RNTI of the merged mask, the job trace,
                             and every DCI payload that names a transmitted DCI against
                             the transmitted payload
============================ =============================================================

Each slot is closed by its SLOT_END record. A test fails when a slot that was issued
never closes.

The job monitor ``umt_job_monitor`` is instantiated in ``umt_tb`` and watches the job
handshake between the scheduler and the engines (``job_valid``, ``job_ready`` and
``job`` of umt_top, at the hierarchy given by the ``UMT_SCHED_JOB_PATH`` macro). It logs
every accepted job in ``umt_job_log`` with the testbench cycle and the engine, and
clears the log while the block is in reset. When a slot closes, the scoreboard takes
that slot's jobs from the log, which marks them as checked, and checks the following
against the model. The throughput timing reads the same log.

* Every job belongs to a decode of the model, found by cell, first CCE, AL, size and
  scrambling init, and no decode is dispatched twice.
* A decode with verdict records, or with an ABORT record of the setup or decode stage,
  was dispatched exactly once. A decode aborted as never dispatched has no job.
* Jobs are accepted one per cycle, in the model's dispatch order.
* Every job carries the decode's descriptor, DESC_MASK, merged RNTI mask and global
  first CCE, and for each RNTI of the mask its owner, its multiple flag and the pool
  value of the slot. Owners and flags outside the mask are not compared, because
  nothing reads them.

Software view
~~~~~~~~~~~~~

The model and the RTL both pack records through the record structs of umt_pkg, so a
field at a wrong position in a struct would still pass the bit-exact comparison. Every
record read from the ring is therefore decoded a second time, as firmware would decode
it, by C functions (``umt_sw_view.cpp``) compiled with the register header and called
through DPI-C. They use the header's own accessors (``UMT_REC_GET``,
``umt_dci_payload_bit`` and ``umt_pbch_payload``). Each decoded field is compared with
the value of that field in the model record that the scoreboard pairs with the record,
taken by struct member name. A record without a model record already fails the test.
The header's codes for record types, skip reasons, abort stages, PBCH results, AL codes
and SLOT_END flags are compared with the enums and flag bits of umt_pkg, and the
sequence number is compared with the one that umt_order_checker expects next.

Register reads are decoded through ``UMT_FIELD_GET`` and ``UMT_ERR_BIT`` in the same
way. The testbench checks these reads:

* every RING_WR_IDX poll of the firmware model, against the index that it takes from
  the read;
* every ``rd_expect`` read of BUILD, TABLE_STATUS, ERR_STATUS, ERR_FIRST, RING_WR_IDX,
  RING_RD_IDX, RING_ISSUE_IDX and RING_ERR_IDX, field by field against the expected
  value, for each field that the mask covers whole;
* BUILD against NUM_ENGINES, NUM_CELLS / 2, NUM_PE, NUM_DESC and NUM_CAND / 4;
* ERR_STATUS and ERR_FIRST in every error check of the directed tests, against the
  expected codes and slot, and the three error bits that pbch_errors expects.

A difference fails the test with the header's field name, the value read, and the
model's member and value. A test that closed slots without decoding any record this way
also fails. The table windows and the CTRL, IRQ, SCREEN and ring configuration
registers are compared with the header by ``make check-header`` only.

``make check-header`` runs ``dv/scripts/check_header.py``. It reads the register map,
the record tables, the candidate fields, the error table and the skip reason tables of
the interface specification, and the defines of the header. It fails on a field whose
position or width differs, on a field or code that only one of them has, on an offset,
window stride, reset value, range or code that differs, and on a table row that it
cannot parse. ABORT_COUNT and OVERRUN_COUNT have no header field by design, because
each count is read as the whole register. CI runs it before lint. Its first run found
that the header had no field for DESC_MASK of the DTX record (bits 159:128 in section
Records of the interface specification), and ``UMT_DTX_DESC_MASK`` was added.

The checks were tried on a planted fault in a copy of the repository outside it, which
swaps ``first_cce`` and ``dci_size`` in ``rec_cand_t`` of umt_pkg. blind_slot with seed
12 of the small build passes on that copy with the testbench before the software view
and fails with it, at the first SKIP record: ``UMT_REC_A reads 24, model cand.dci_size
is 140, UMT_REC_FIRST_CCE reads 140, model cand.first_cce is 24``.

The tests below passed with the software view on the suite seeds.

================== ===== ===== ======================================================
Test               Seed  Build Records, register reads and fields decoded
================== ===== ===== ======================================================
blind_slot         12    small 71 records, 576 register reads, 1,624 fields
blind_slot         12    large 118 records, 1,461 register reads, 3,215 fields
pbch_basic         61    small 91 records, 1,289 register reads, 3,283 fields
pbch_basic         61    large 87 records, 776 register reads, 2,714 fields
pbch_errors        65    small 137 records, 1,452 register reads, 3,805 fields
pbch_errors        65    large 330 records, 1,665 register reads, 7,104 fields
noise_only_short   32    small 364 records, 4,188 register reads, 9,992 fields
noise_only_short   32    large 466 records, 1,476 register reads, 8,924 fields
regs_access        21    small 6 records, 74 register reads, 318 fields
regs_access        21    large 6 records, 71 register reads, 315 fields
error_codes        43    small 18 records, 400 register reads, 835 fields
error_codes        43    large 18 records, 413 register reads, 848 fields
================== ===== ===== ======================================================

The rest of both suites was not run with the software view.

Tests
~~~~~

Tests are selected with ``+UMT_TEST``, take their seed from ``+UMT_SEED`` and read the
case files from ``+UMT_CASES``. Each prints one line, ``TEST <name> PASSED`` or
``TEST <name> FAILED: <reason>``. The tests below are in ``umt_tests``, and a name that
it does not know is passed to ``umt_dir_tests``, then to ``umt_corner_tests``, to
``umt_edge_tests`` and then to ``umt_acc_tests``.

=================== ======================================================================
Test                Stimulus
=================== ======================================================================
blind_slot          four random slots from ``umt_rand_slot_builder`` (see Random slots),
                    with AXI4 backpressure, response latency and firmware pace redrawn
                    for every slot and a random ring size. Every DCI sent at 12 dB or
                    more on CCEs that are neither all zero nor saturated must be
                    reported with its payload
blind_slot_cases    the build's blind_slot cases, two slots that mix a case's DCIs with
                    fresh noise and extra descriptors, and one noise-only slot, with
                    random AXI4 backpressure, response latency, ring size and firmware
                    delays
encoder_check       the testbench transmitter against ``encoder_vectors.txt``: the
                    scrambled bits of every valid (A, AL) and the REG order of every
                    candidate of 16 CORESET shapes. The block is not driven
decode_time         the decode_time cases (A = 140 at AL4, AL8 and AL16, N = 512), each
                    decoded alone, then the slot of slot_throughput. Every time reported
                    by the engines' probe, alone and in the full slot, must be within
                    1,400 cycles (large) or 1,700 cycles (small)
slot_throughput     a full slot of 192 (large) or 40 (small) decodes of N = 512 and
                    A = 140, see Slot throughput and decode time
coreset_shapes      two and three-symbol and interleaved CORESETs
css_uss             CSS and USS descriptors on the same CCEs and size with different
                    scrambling init
clipped             DCIs at 25 dB whose LLRs saturate
bank_end            a cell whose CCEs run past global CCE 255: its beats there raise
                    STREAM_RANGE, its candidates past the bank are skipped with
                    CCE_RANGE, one ending at CCE 255 decodes, and no overlap is counted
stream_ready        a beat offered in every cycle over six slots, some blocks starting in
                    the tick's cycle and the CORESET set changing at every tick, while
                    the engines decode. In every test the testbench fails a run in which
                    ``s_axis_tready_o`` is low in a cycle with ENABLE set
clear_meets_event   writes that clear ERR_STATUS, ABORT_COUNT, OVERRUN_COUNT and
                    IRQ_STATUS bit 0 swept over the cycles around the hardware event
                    that sets them, which must win
rnti_duplicates     RNTI pools with repeated values, invalid copies and the values
                    0xFFFF, 0xFFFE and 0x0000: one DCI record per matching RNTI index,
                    in index order
overrun_saturation  about 300 overrun slots under a full ring: the next SLOT_END carries
                    255 and OVERRUN_COUNT the full count
ring_config         ring registers written while enabled, while busy and with sizes 0
                    and 17 to 31 (SLVERR, nothing changes), a reconfigured ring whose
                    indices restart at 0 while SEQ continues, rings across a 4 KB
                    boundary and into address bit 32, and a read index more than one
                    ring behind the issue index
axil_timing         AXI4-Lite response timing and the one-request-at-a-time rule with
                    BREADY and RREADY held, resets while a response waits, and a random
                    run of 300 accesses
screen_settings     40 slots of case and built DCIs, each with its own SCREEN_THRESH,
                    SCREEN_QUALITY and DTX_EN (0, the largest value or random), so that
                    each screen test alone rejects a true CRC match, then settings
                    rewritten while decodes wait, each decode judged with the settings
                    in force when its job was accepted
cand_window_end     descriptor windows that run past the candidate table's end or are
                    empty: pairs only for the candidates inside it, and deadlines at
                    every cycle of the walk at 2 + n cycles per descriptor
reset_alone         a slot, a reset with the block idle, a read and a write in the first
                    cycle after the reset ends, register values after reset, then a
                    slot that must match the model again
reset_mid_traffic   a reset aimed at traffic under backpressure, then first-cycle
                    accesses and a clean slot. The seed modulo 3 picks a record burst
                    between its address handshake and its write response, a stream beat
                    offered, or a slot closing 8 to 14 cycles after a deadline tick of
                    the test's own that cuts its decodes, see Reset under traffic. The
                    slot sequence is cancelled, not killed, and the transfer it has in
                    flight is cut by the reset
=================== ======================================================================

coreset_shapes, css_uss and clipped also fail when a DCI that the floating-point
reference decoded is not reported with its payload. The model follows the same
specification of mapping, scrambling and screening as the RTL, so agreement with it alone
would not show that these cases decode.

The decode-time probe is read from ``decode_cycles_q`` and ``decode_cycles_valid_q`` of
each engine instance, at the hierarchy given by the ``UMT_ENGINE_PATH`` macro of the
testbench.

Reset under traffic
~~~~~~~~~~~~~~~~~~~

reset_mid_traffic watches the ports at every clock and resets the block at the clock it
aims at, so the reset falls before the next one. A burst counts from its address
handshake to its write response. The burst and the stream beat must be seen at two
clocks in a row, because the reset cover points of the coverage build (section Cover
points of the test plan) sample the cycle before the reset falls. The search for a
burst starts 10 to 1,000 cycles after the tick that starts the first slot's decode, and
the search for a stream beat at that tick, which finds the second slot's block. The
reset comes 0 to 7 cycles (burst) or 0 to 60 cycles (stream beat) after the condition is
first seen, at the first clock from then on at which it holds.

For a closing slot the test shortens the slots to 20,000 cycles, lets the sequence tick
the start of its last slot, and ticks that slot's deadline 200 to 600 cycles later, while
its decodes run. The reset comes 8 to 14 cycles after the deadline tick, and the slot
counts as closing while its SLOT_END record has not been written.

The test fails when its condition is not reached within 60,000 cycles, when the slot
closes before its deadline or before the reset, and when the condition did not hold at
the last clock before the reset.

A design assertion that compares with ``$past`` looks back across a reset. Where the
reset changes the value that it compares, the check starts two cycles after the reset
(``valid_after_grant`` of umt_llr_in). ``ptr_own_after_write`` of umt_scl_pe needs no such
start. Reset puts every path pointer at its own path, which is the value that the check
expects after a pointer write, and the SCL controller issues no step while it is in reset.
A probe on a copy of the small build's RTL showed the reset falling in the cycle after a
pointer write in reset_mid_traffic (seed 9) and 7 cycles after one in pbch_deadline (seed
71), and the assertion held. Without the probe, reset_mid_traffic (seed 9) and
pbch_deadline (seed 66) passed in both builds and pbch_deadline (seed 71) in the small
build. With it, seeds 10 and 11 of reset_mid_traffic and seed 8 of reset_alone also passed
in the small build.

Merge tests
~~~~~~~~~~~

The tests of merging are in ``umt_merge_tests``, which ``umt_tests`` tries after the
directed and accuracy tests. They run with DTX records enabled, so every decode that
gives no DCI shows its DESC_MASK, and with random AXI4 backpressure. The case tests run
on slots of 30,000 cycles, which is ample for their few decodes.

================= ========================================================================
Test              Stimulus
================= ========================================================================
shared_candidate  the merge_shared cases: three slots whose descriptors share candidates
                  with overlapping, disjoint and empty RNTI sets, including a decode
                  whose creating descriptor holds none of the transmitted RNTIs and the
                  same candidate in another cell. DCIs are sent to RNTIs that one set
                  holds and that several hold
merge_cinit       the merge_cinit case: two descriptors on the same candidates and size
                  with different scrambling init, which must be decoded apart, and a
                  third with the first one's init that merges with it
merge_sizes       the merge_sizes case: one descriptor's second size equal to another's
                  first, a descriptor whose two sizes are equal, a descriptor that lists
                  the same candidate twice, and a descriptor with the first one's two
                  sizes in the other order on its candidates, so two back-to-back pairs
                  of one candidate hit two decodes created long before
merge_deadline    four noise slots of 98 pairs and 56 decodes (28 candidates at AL16 to
                  AL4, four descriptors, merges of two and three descriptors) on slots
                  of 3,000 cycles, so the deadline aborts merged decodes in every stage,
                  with a ring of 16 records and the firmware not reading through every
                  other slot, so the engines stall on their output. Before each tick the
                  firmware reads until the slot whose deadline was the previous tick has
                  closed, because a tick while that slot is still closing makes the new
                  slot an overrun. The last slot is not cut and decodes in full
merge_list_full   a noise slot of three descriptors on the same 100 (large) or 30
                  (small) AL1 candidates, more pairs than NUM_DECODES that merge into
                  fewer decodes, then a slot of NUM_DECODES - 8 decodes in which eight
                  misses fill the list, eight more misses are skipped with LIST_FULL and
                  24 hits are merged, 16 of them after the list filled
================= ========================================================================

Besides the scoreboard, each merge test checks every slot's records against the tables
without the model. For every DCI, DTX and ABORT record it finds the contributing
descriptors, which are those with an enumerated pair of the record's cell, first CCE,
AL and size, with the scrambling init of the record's descriptor, that no SKIP record
names. DTX and ABORT records must name the lowest of them and carry them all in
DESC_MASK, and an ABORT record must carry the OR of their RNTI masks. A DCI record must
name the lowest contributor whose mask holds its RNTI, with FLAG set when more than one
does. The SLOT_END record must count every pair, as many decodes as there are distinct
(cell, first CCE, AL, size, scrambling init) keys among the pairs not skipped, and the
rest of those pairs as MERGED. The case tests also require exactly one DCI record for
every transmitted DCI. merge_deadline fails when no ABORT record and no DTX record of a
merged decode was written, and merge_list_full checks the SLOT_END counts above and that
the LIST_FULL error bit stays clear after the first slot and is set after the second.

In the small build, shared_candidate, merge_cinit, merge_sizes and merge_list_full pass
with their suite seeds, as do blind_slot (seeds 11 and 12) and css_uss (seed 6), and
merge_deadline passes with seeds 44 to 48. The
known-issues list gives the status of merge_deadline and of the large build.

PBCH tests
~~~~~~~~~~

The PBCH tests are in ``umt_pbch_tests``, which ``umt_tests`` tries last. They build
their slots in the testbench: a PBCH cell carries its PBCHs back to back, each encoded by
the testbench transmitter (``encode_pbch``: CRC-24C over a' alone, K = 56, N = 512,
repetition to 864 bits and scrambling from c(864 v) with c_init = N_ID) and sent at 6 dB
over noise, so every PBCH sent decodes. The mapping fields of a PBCH cell and the
RNTI_SET, sizes, TWO_SIZES and candidate AL (0 to 7) of a PBCH descriptor are drawn at
random, because the block ignores them. The scoreboard compares every record with the
model and checks the payload of every decoded PBCH record of a sent PBCH (cell,
FIRST_CCE, N_ID and v) against the transmitter's a'. The case slots run on slots of
30,000 cycles with random AXI4 backpressure.

================ ========================================================================
Test             Stimulus and checks
================ ========================================================================
pbch_basic       three slots with N_ID 0, 1007 and a random one, each with eight PBCHs on
                 a cell of 64 CCEs at a random base, PBCH j sent with v = j and asked for
                 by descriptor j with V_MASK bit j only. Each PBCH gives one decoded
                 record with its payload, and SLOT_END counts eight pairs, decodes and
                 PBCH records
pbch_two_ssb     two SSBs with consecutive v in one block of a 16-CCE PBCH cell, asked
                 for by a descriptor with both bits on both candidates and a second
                 descriptor with one of them (five pairs, four decodes, one merged): each
                 PBCH decodes with its own v and fails the CRC with the other. Then a
                 second block of eight CCEs over the first in the same slot, and a second
                 block of 16 CCEs, where no decoded record carries an overwritten payload
pbch_hypotheses  one PBCH asked for with V_MASK FFh: one decoded record and seven CRC
                 failures. Then four descriptors on one PBCH, two with overlapping masks
                 of one N_ID, one of another N_ID and one repeating a hypothesis: one
                 decode per (N_ID, v), DESC_MASK naming every descriptor that asked for it
pbch_mixed       six random slots in which half of the cells are PBCH cells (one to four
                 PBCHs, PBCH descriptors with random V_MASK including 0, random ignored
                 fields, one RNTI set in three with no member) and PDCCH descriptors carry
                 random V_MASK bits. One slot, drawn at random, also has a PDCCH
                 candidate shared by two descriptors of one cell, which the model must
                 merge before the run, and another a clean PBCH.
                 Every clean DCI and PBCH must be reported, and the run must merge at
                 least one PDCCH pair
pbch_errors      every PBCH skip reason: CELL_MODE for a PBCH descriptor on a PDCCH cell,
                 on a cell past the build's cells (small build) or an unconfigured one
                 (large build) and for a PDCCH descriptor on a PBCH cell; CCE_RANGE on a cell of seven CCEs, past the bank's end and (large
                 build) on a PBCH cell with no CCEs; ALIGN at FIRST_CCE 4; CCE_MISSING on
                 a block shorter than the cell; CLASS_BUDGET for a ninth (N_ID, v) class;
                 LIST_FULL after NUM_DECODES - 2 PDCCH decodes, with a merged hypothesis
                 that is not skipped; CELL_OVERLAP for a PBCH cell over a PDCCH cell; a
                 V_MASK of 0 with no record; ENUM_BUDGET with 2 x NUM_CAND PBCH pairs and
                 one more. ERR_STATUS must show DESC_INVALID, LIST_FULL and ENUM_BUDGET
pbch_deadline    three slots under backpressure, each with 12 (large) or 4 (small) PDCCH
                 decodes (A = 140, AL8) dispatched ahead of 16 PBCH decodes. The next
                 slot's tables are written first, then the deadline comes 0 to 64 cycles
                 after the job monitor sees one of the first three PBCH decodes that
                 start from then on (its engine accepts the next job), and must abort
                 that decode in its decode stage; a slot of
                 PDCCH decodes (A = 140, AL8) and 16 PBCH decodes whose deadline is aimed
                 from a learning run between the last PDCCH verdict and a later PBCH
                 verdict, so that no PDCCH decode and at least one PBCH decode is
                 aborted; a reset while PBCH decodes run, accesses in the first cycle
                 after it and a slot decoded after it; and a slot whose PBCH and PDCCH
                 cells swap roles, with its tables written while the slot before decodes
================ ========================================================================

slot_throughput and decode_time also run a second full slot built in the testbench:
192 (large) or 40 (small) PDCCH decodes of A = 140 at AL4 to AL16 over every cell but
the last, which is a PBCH cell with one PBCH and a descriptor with V_MASK FFh. Both tests
fail when a decode of that slot is aborted, when the last verdict falls at or after cycle
71,875 or when any decode time, PBCH decodes included, exceeds the build's target.

pbch_noise and bler_pbch run outside CI. pbch_noise runs the generator's noise-only PBCH
cells (section PBCH vectors) with all eight hypotheses: 2,000 decodes of Gaussian noise
and 160 of all-zero, saturated, all +127, all -127 and all -128 input. It prints, per
input, the decodes, the reference's CRC passes from the summary, the block's CRC passes
(decoded and screened-out records) and the decoded records. It fails on any decoded
PBCH record, on a count of PBCH records other than the summary's decodes, on fewer than
2,000 Gaussian decodes, on a frame file whose groups differ from the summary's or on an
input with no decode.

bler_pbch reads the generator's PBCH summaries and frames (section PBCH vectors), scores
a frame as decoded when a decoded PBCH record of its candidate, N_ID and v carries its
payload, and fails when the 1% BLER point lies more than 0.25 dB above the reference's or
a point has fewer than 2,000 frames.

Stimulus
--------

Slot stimulus comes from three places. Random slots are drawn and encoded in the
testbench by ``umt_rand_slot_builder`` and its transmitter ``umt_encoder``. Coded slots
are written by the vector generator (``dv/scripts/gen_vectors.py``) into case files under
``dv/tests/cases``, and the testbench reads them with ``umt_case_reader``. Noise-only
slots, and slots that mix a case file's DCIs with fresh noise and extra search spaces, are
built by ``umt_slot_builder``. All of them produce a ``umt_slot_txn``, which
``umt_slot_seq`` programs and streams and which the reference model consumes.

Random slots
~~~~~~~~~~~~

Each random slot comes from a few constrained classes, each randomized once per cell or
set, with the lists (candidate positions, pool values, payloads and LLRs) filled after the
solver from ``$urandom``. A seed therefore gives a new slot configuration, and the same
seed gives the same slots.

======================== ===============================================================
Class                    Draws
======================== ===============================================================
umt_rand_slot_builder    cells (1 to NUM_CELLS), sets per cell (1 to 4), whether the cell
                         has a common set, the share of candidates that carry a DCI (20
                         to 90%), invalid pool entries (0 to 3)
umt_rand_coreset         duration 1 to 3, interleaved or not, bundle size (6, or 2 or 6
                         for one symbol, D or 6 otherwise), interleaver size 2, 3 or 6,
                         shift 0 to 274, NUM_CCE a multiple of D with L R dividing the
                         REG count, up to 48 CCEs (large) or 96 (small)
umt_rand_channel         Es/N0 per cell: 12 to 20 dB (45%), 2 to 11.9 dB (35%) or -4 to
                         1.9 dB (20%), the percentage of special CCEs (none in half the
                         cells, else up to 30%), and in one cell of ten a block cut short
umt_rand_search_space    one or two sizes from 1 to 140 bits (weighted towards the ranges
                         1 to 12, 13 to 70 and 71 to 140), up to 3 candidates at AL1 and
                         AL2, 2 at AL4 and AL8 and 1 at AL16 (at most 8), RNTI set size,
                         UE-specific scrambling, size alignment and candidate sharing with
                         the common set, and in one set of 20 only invalid pool entries
umt_rand_traffic         AWREADY and WREADY rate (always ready in 30% of slots, else 10
                         to 99%), write response delay 0 to 40 cycles, firmware poll delay
                         up to 2,000 cycles and batch 4 to 64 records
======================== ===============================================================

Cells are placed from global CCE 0 or 16 upwards, each at the next multiple of 16 CCEs
after the previous one and sometimes 16 further, so they never overlap. A cell's common
set scrambles with c_init = N_ID (a random value below 1,008, n_RNTI = 0). A UE-specific
set either uses the same c_init, as when no DMRS scrambling ID is configured, or
(n_RNTI 2^16 + n_ID) mod 2^31 with n_RNTI a pool value and a random 16-bit n_ID. A
UE-specific set can take some of its candidates from the common set's positions at the
same level and its first size from the common set's first size, so common and
UE-specific pairs on the same CCEs and size occur both with equal and with different
c_init. Other candidates are distinct AL-aligned positions. Every set has its own RNTI
set of 1 to 6 random pool entries while sets last.

Pairs per slot are held to 120 (large) or 36 (small), which the engines finish well
before the deadline, and four sets per cell of at most two sizes stay within the eight
(size, c_init) classes of a cell, so every DCI sent is on a pair that is decoded. DCIs
are placed on candidates of the sets in random order, on CCEs that no other DCI uses and
that are streamed, with a size that fits (K <= E), an RNTI from the set's valid members
and a random payload.

Every LLR of a cell is noise at the cell's Es/N0, and the bits of each DCI replace the
noise on its REs. Special CCEs then overwrite whole CCEs, chosen among all streamed CCEs
of the cell, with one of: all zero, random +127, -127 or -128, all +127, all -127. A DCI
is clean when its cell is at 12 dB or more and none of its CCEs is special. At 12 dB the
raw bit error rate is below 1e-8, so even the uncoded worst case (AL1, K = E = 108)
decodes, and blind_slot fails when a clean DCI is not reported. This keeps a broken
transmitter from passing on noise alone. Every other expectation comes from the model.

A test can ask the builder for PBCH cells (``pbch_percent``, the share of cells drawn as
PBCH cells) and for random V_MASK bits on PDCCH descriptors (``pdcch_v_mask``). Both are
off by default, so blind_slot draws the same slots as before. A PBCH cell holds one to
four PBCHs of eight CCEs and is searched by up to four PBCH descriptors with the cell's
N_ID, each with a random V_MASK (0 in one of 20), random RNTI_SET, sizes and TWO_SIZES,
and in one of three an RNTI set with no member. Their candidates sit on PBCH positions,
with a random AL code, and one in ten anywhere in or just past the cell. A PBCH is sent on
some asked positions with a hypothesis that a descriptor asks for, and is clean under the
same rule as a DCI. The cell keeps one N_ID, so it never needs more than eight classes.

A test can also ask for a shared PDCCH candidate in a slot (``shared_pdcch``, off by
default). The cells are then drawn again until one is a PDCCH cell with a streamed CCE,
and two descriptors of that cell come first in the tables. Both hold one candidate on
streamed CCEs, with a size that fits it, the same c_init and RNTI sets of valid pool
entries, so both pairs pass every check and the second is merged into the first. Each of
them has up to two more random candidates of that size, and both get V_MASK bits when
``pdcch_v_mask`` is set. The cell then takes at most three further sets, which keeps it
within eight classes. A test can likewise ask for a clean PBCH (``clean_pbch``). The cells
are then drawn again until one is a PBCH cell, which is given 12 to 20 dB, no special CCE
and its whole block, and gets its descriptors first. Its first descriptor has V_MASK bits
and its first candidate on a PBCH position, and a PBCH is always sent on the first such
position that a descriptor asks for.

The builder prints each slot's configuration and DCIs, and the traffic of every slot, in
the log.

Testbench transmitter
~~~~~~~~~~~~~~~~~~~~~

``umt_encoder`` follows TS 38.212 clauses 7.3.2, 5.3.1 and 5.4.1 and TS 38.211 clauses
7.3.2.2 to 7.3.2.5: the payload padded to 12 bits, CRC-24C over 24 ones and the payload
with the RNTI on the last 16 parity bits, the input-bit interleaver, the polar transform on
the frozen set, sub-block interleaving, bit selection by repetition, puncturing or
shortening, and Gold-sequence scrambling from c_init. Its LLRs are those of the vector
generator (QPSK of unit symbol energy, noise of variance N0/2 per component, LLR
2 sqrt(2) x / N0, streamed as clip(round(8 LLR), -128, 127)), and ``candidate_slots``
gives the stream REG slots of a candidate in mapping order from the interface
specification's section LLR order. Code parameters, the frozen set and the input-bit
interleaver pattern are taken from the reference model's ``code_params``,
``frozen_mask`` and ``il_pattern``. The CRC, polar transform, sub-block interleaver,
bit selection, Gold sequence and REG mapping are its own.

encoder_check compares it with ``dv/tests/cases/encoder_vectors.txt``, written by
``gen_vectors.py encoder`` from the generator's encoder (py3gpp ``nrPolarEncode`` and
``nrRateMatchPolar`` for repetition, the generator's own puncturing and shortening
encoder otherwise) and its CORESET mapping. The file holds all 644 valid (A, AL) pairs
with a random payload, RNTI and c_init, and the REG order of every aligned candidate at
every level of 16 CORESETs (the eight coreset_shape shapes and eight random ones). The
test fails unless every line matches and the vectors cover every level and all three
rate-matching modes.

Vector generator
~~~~~~~~~~~~~~~~

The generator follows the decoding algorithm chapter for the transmit chain. CRC
attachment uses py3gpp ``nrCRCEncode`` (CRC-24C over 24 ones and the padded payload, RNTI
mask on the last 16 bits). For repetition it encodes with ``nrPolarEncode`` and rate
matches with ``nrRateMatchPolar``. py3gpp 0.6.0 does not implement puncturing or
shortening, and its encoder does not freeze the rate-matching positions, so for those
modes the generator builds the information set itself from the py3gpp reliability
sequence and interleaver pattern. The code parameters, frozen sets and sub-block
interleaver pattern are those of ``gen_tables.py``, whose functions the generator
imports. A self test runs before every invocation. It checks
the Gold sequence against ``nrPRBS``, the generator's encoder against ``nrPolarEncode``
in repetition, and a noiseless decode of every mode at sizes on both sides of
K/E = 7/16.

Scrambling (TS 38.211 clause 7.3.2.3), QPSK, the CORESET REG mapping (clause 7.3.2.2),
the candidate's RE order (clause 7.3.2.5) and the CCE-ordered stream are done in NumPy,
exactly as the interface specification's section LLR order states them. The channel is
AWGN at the stated Es/N0 with unit symbol energy. The float LLR of each bit is
2 sqrt(2) x / N0 for the received component x, and the streamed value is
clip(round(8 LLR), -128, 127), so values of -128 reach the port and exercise the clamp.
REs outside the transmitted candidates carry noise only.

The floating-point reference is a min-sum CA-SCL decoder with list size 8, LLR-based path
metrics and bit-by-bit splitting, run on the unquantized LLRs of each candidate after
descrambling and float rate recovery. py3gpp's ``nrPolarDecode`` is a successive
cancellation decoder that ignores the list size and the rate matching, so it cannot
serve as the list-8 reference. The reference decoder is part of the generator script.

====================================================== ==================================
Command                                                Output
====================================================== ==================================
``gen_vectors.py cases``                               every case file listed below but
                                                       the merge cases
``gen_vectors.py merge``                               the merge cases
``gen_vectors.py bler``                                one BLER summary per Es/N0 point
``gen_vectors.py bler --frames-only --frames-dir DIR`` BLER frame files in DIR, checked
                                                       against the committed summaries
``gen_vectors.py corners``                             the punct_bound and
                                                       repetition_al16_edges cases
``gen_vectors.py encoder``                             ``encoder_vectors.txt`` for encoder_check
``gen_vectors.py pbch``                                the directed PBCH cases
``gen_vectors.py pbch-bler``                           one PBCH BLER summary per Es/N0
                                                       point
``gen_vectors.py pbch-noise``                          the noise-only PBCH summary
``gen_vectors.py selftest``                            self test only
====================================================== ==================================

The script runs from the repository root with py3gpp and NumPy installed. Every file
starts with a comment line that names the command that wrote it.

Cases
~~~~~

Each case is one slot for one build. The name ends in the build (``large`` or
``small``), and the reader refuses a case written for the other build.

================== ===================================================================
Case               Content
================== ===================================================================
blind_slot         random CORESETs (1 to 3 symbols, interleaved or not), one to four
                   descriptors per cell with CSS or USS scrambling, one or two sizes
                   from 1 to 140 bits, candidates at AL1 to AL16, random RNTI pool and
                   sets with one invalid entry, DCIs on about half of the candidates
                   with the others left as noise, one candidate shared by a second
                   descriptor with another RNTI set, and the last CCE of the last cell
                   all zero. A USS descriptor that follows a CSS descriptor of its cell
                   is, in six cases of ten, one without its own scrambling ID: it takes
                   the CSS c_init and first size, and about 60% of the CSS candidates,
                   so those pairs merge. Es/N0 is drawn per cell from 1 to 6 dB. Seeds
                   11 to 13 (large) and 111 to 113 (small)
decode_time        one DCI of A = 140 at AL4, AL8 and AL16 (N = 512), 4 dB
punct_al1          AL1 with A = 14 to 25, across the puncturing range 15 to 23 and
                   into shortening, 8 dB
punct_al2          AL2 with A = 38 to 71, across the puncturing range 39 to 70, 6 dB,
                   split into several slots where the build's tables require
punct_al4          AL4 with A = 60, 100, 139 and 140, 4 dB
repetition_al16    AL16 with A = 1, 5, 11, 12 and 13, -4 dB
punct_bound        the rate-matching boundary sizes of every AL (section Rate-matching
                   boundaries), one candidate and one size per descriptor, a DCI on
                   every pair with K <= E, 12 dB, one slot (large) or three (small)
repetition_al16\_  AL16 with A = 1, 2, 139 and 140, -4 dB
edges
coreset_shape0-7   five DCIs (AL16 to AL1) in CORESETs of 2 and 3 symbols, and
                   interleaved with (L, R) of (2, 2), (6, 3), (2, 6), (3, 2), (6, 2)
                   and (6, 3) over 1 to 3 symbols with various shifts, 6 dB
css_uss_css        CSS and USS descriptors on the same CCEs and size with different
                   c_init, DCIs sent with the CSS c_init
css_uss_uss        as above, DCIs sent with the USS c_init
clipped            DCIs at 25 dB, where nearly every LLR saturates
merge_shared       three cases (overlap, disjoint, creator) of descriptors that share
                   candidates, 7 dB, as the shared_candidate test describes
merge_cinit        CSS and USS descriptors on the same candidates and size, plus a
                   second CSS descriptor, 7 dB
merge_sizes        descriptors whose sizes partly agree, 7 dB
================== ===================================================================

Every ``tx`` line carries whether the floating-point reference decoded that DCI. At the
stated noise levels the directed cases decode in the reference and a few blind slot
candidates at low Es/N0 do not.

Case file format
~~~~~~~~~~~~~~~~

A case file holds one or more cases. Lines starting with ``#`` are comments. Numbers are
decimal unless marked hex. A case starts with ``case`` and ends with ``end``. The
``coreset`` line of a cell must come before its ``block``.

============================================ ============================================
Line                                         Fields
============================================ ============================================
``case NAME``                                case name
``build B``                                  ``large`` or ``small``
``seed S``                                   generator seed
``scale Q``                                  LLR quantization, LSBs per unit LLR
``coreset C BASE16 NUM_CCE D IL L R SHIFT``  CORESET registers of cell C
``desc I C SET TWO SIZE0 SIZE1 CINIT F N``   descriptor I, CINIT in hex, candidates F to
                                             F + N - 1
``cand I CCE AL``                            candidate I, first CCE in the cell, AL code
                                             0 to 4
``rnti I VALID VALUE``                       pool entry, VALUE in hex
``set S MASK``                               RNTI set mask in hex, absent sets are 0
``tx C CCE AL A RNTI CINIT OK BITS``         transmitted DCI, RNTI and CINIT in hex, OK 1
                                             when the reference decoded it, BITS the
                                             payload a_0 first as 0 and 1
``block C COUNT ESN0``                       COUNT LLRs for cell C follow, at ESN0 dB
beat line                                    32 hex digits, one 128-bit beat as
                                             ``tdata`` carries it (lane 0 in the last two
                                             digits), unused lanes of the last beat 0
============================================ ============================================

BLER summaries
~~~~~~~~~~~~~~

``bler_esn0_X.ref`` holds the reference result at Es/N0 = X dB. Each ``point`` line gives
the AL, A, the number of frames, the frames the reference decoded wrongly or not at all,
the BLER, the seed and the first 16 hex digits of the SHA-256 of the streamed LLRs. The
points are AL2 with A = 40, AL4 with A = 60 and AL8 with A = 100, 2,000 frames each, at
Es/N0 steps of 0.5 dB that bracket each 1% point. Each ``point`` line is followed by a
``decoded AL BITS`` line with the reference's decision on every frame of that level, one
bit per frame in frame order, 1 when decoded, written as hex with frame 0 in the top bit
of the first digit. The frame files are not committed. ``--frames-only`` regenerates
them, one multi-case file per point and AL in which every case fills one cell with
AL-aligned candidates of one descriptor, fails when a digest differs from the summary,
and sets the OK field of every ``tx`` line from the ``decoded`` line. The scoreboard
therefore counts a frame that the block missed against the reference only when the
reference decoded it.

PBCH vectors
~~~~~~~~~~~~

A PBCH is built from its 32-bit payload a' (TS 38.212 clause 7.1.3). The generator
attaches CRC-24C with no leading ones and no RNTI, encodes with the input-bit interleaver
at K = 56 and N = 512 on the frozen set of a PDCCH pair of A = 32 at AL8, repeats the
sub-block interleaved codeword to E = 864 bits, and scrambles them with the Gold sequence
of c_init = N_ID from bit 864 v (TS 38.211 clause 7.3.3.1). The 432 QPSK symbols go
through AWGN, and their LLRs are computed and quantized as for a PDCCH. In the block of a
PBCH cell, PBCH j takes LLRs 864j to 864j + 863 in the order of the scrambled bits, which
are CCEs 8j to 8j + 7. The reference descrambles the float LLRs of a PBCH under its own v,
decodes them with the list-8 decoder of the PDCCH frames and keeps the smallest-metric
path whose whole 24-bit CRC is zero.

The self test checks each PBCH step against py3gpp: the CRC against ``nrCRCEncode``, the
encoder against ``nrPolarEncode``, the rate matching against ``nrRateMatchPolar``, the
scrambling sequence of every v against ``nrPBCHPRBS`` and the scrambled symbols against
``nrPBCH``, at N_ID 0, 1007 and random values. It also re-encodes the a' that
``nrBCHDecode`` takes out of four ``nrBCH`` codewords and compares the result with those
codewords. Noiseless PBCHs must decode in ``nrBCHDecode`` and in the reference, and must
fail the reference's CRC under the next hypothesis.

The PBCH lines below extend the case file format. A PDCCH case has none of them, and a
reader that does not know them stops on them.

====================================================== ================================
Line                                                   Fields
====================================================== ================================
``pbch_cell C``                                        cell C is a PBCH cell (the PBCH
                                                       bit of CORESET_CFG1), given
                                                       after its ``coreset`` line, whose
                                                       NUM_CCE is 8 per PBCH
``pbch_desc I C SET TWO SIZE0 SIZE1 N_ID F N V_MASK``  PBCH descriptor I, the fields of
                                                       ``desc`` with N_ID as CINIT in
                                                       hex, and V_MASK in hex
``pbch_tx C CCE N_ID V OK BITS``                       PBCH sent on CCEs CCE to CCE + 7
                                                       of cell C with hypothesis V, OK
                                                       1 when the reference decoded it
                                                       under V, BITS a'_0 first as 0
                                                       and 1
====================================================== ================================

A PBCH candidate's ``cand`` line gives AL8 (code 3) unless the case says otherwise. The
block of a noiseless cell carries the Es/N0 that sets its LLR scale, 0 dB, which gives
LLRs of +16 and -16.

``gen_vectors.py pbch`` writes the directed cases for both builds. pbch_basic_large holds
two cases and pbch_basic_small six.

=============== =======================================================================
Case            Content
=============== =======================================================================
pbch_basic      PBCH cells of eight PBCHs at N_ID 0, 1007 and a random one, three cells
                in one case (large) or one cell per case (small). The eight PBCHs of a
                cell carry v = 0 to 7 in a random order, and each PBCH has a descriptor
                of its own with the one V_MASK bit of its v. Every cell is noiseless in
                one case and at -5 dB in the other.
pbch_two_ssb    two cases with the same tables. Cell 0 is a PBCH cell of 16 CCEs with
                PBCHs at CCEs 0 and 8, v = 2m and 2m + 1, each found by its own
                descriptor of one hypothesis, at -5 dB. The descriptors carry random
                RNTI_SET, TWO_SIZES, SIZE0 and SIZE1, the candidates a random AL, and the
                CORESET line an interleaved mapping, all of which a PBCH ignores. The
                second case holds new payloads and noise, the block that overwrites the
                first.
pbch_hypotheses one PBCH at -5 dB searched by descriptors 0 and 1 with V_MASK FF on the
                same FIRST_CCE and by descriptor 2 with V_MASK 0F and the bit of the
                right v
=============== =======================================================================

The BLER and noise frames are built at make time from committed summaries, as the PDCCH
frames are. ``make test TEST=bler_pbch`` and ``make test TEST=pbch_noise`` first run
``gen_vectors.py pbch-bler`` or ``pbch-noise`` with ``--frames-only --frames-dir
build/<build>/pbch_frames --build <build>``, which regenerates the frames of the build,
fails when a digest differs from the summary, and gives the frames the reference's
decisions. ``run_tests.sh`` passes that folder in ``+UMT_FRAMES``.

``pbch_bler_esn0_X.ref`` holds a ``point`` line with the fields of the PDCCH summaries
(AL 8, A 32) and a ``decoded`` line with the reference's decision on every frame, written
as in the BLER summaries but without the AL field. The points run from -9.5 dB to
-6.5 dB in 0.5 dB steps with 2,000 frames each. The frame file
``pbch_bler_esn0_X.case`` holds one case per 32 frames (the last one 16): one PBCH cell
at base 0 holding one PBCH per frame, a random N_ID, one descriptor with one candidate
per PBCH, and v equal to the case index modulo 8, the only bit of V_MASK.

The committed summaries hold these reference results. Interpolated on a log scale
between -8.0 dB and -7.5 dB, as bler_awgn interpolates, the reference BLER reaches 1% at
-8.0 dB.

============ ============================ ======
Es/N0 (dB)   Frames in error (of 2,000)   BLER
============ ============================ ======
-9.5         518                          25.9%
-9.0         240                          12.0%
-8.5         95                           4.75%
-8.0         20                           1.00%
-7.5         5                            0.25%
-7.0         0                            0
-6.5         0                            0
============ ============================ ======

``pbch_noise.ref`` describes 68 groups of noise-only PBCHs, one ``group I KIND ESN0
PBCHS N_ID FALSE`` line each, and ends with ``noise PBCHS DECODES FALSE DIGEST``, whose
digest is taken over the LLRs of every group in order as in the BLER summaries. The
first 63 groups hold 250 PBCHs of Gaussian noise, four per group and two in the last, at
the Es/N0 of -14, -9, -4, 0, 4, 8, 14 and 20 dB in turn, which is the level at which a
unit-energy signal would have been received (LLR standard deviations of 3.2 to 160
LSBs). They
give the 2,000 decodes of all eight hypotheses. Five groups of four PBCHs follow with
fixed values: zero, saturated (127, -127 and -128 at random), plus (127), minus (-127)
and min (-128), whose ESN0 field is 0. FALSE counts the reference's CRC passes over the
eight hypotheses of the group's PBCHs. The frame file ``pbch_noise.case`` gives every
group a PBCH cell of its own, four cells per case at base16 0, 2, 4 and 6 in the large
build and one in the small build, with one descriptor of V_MASK FF and one candidate
per PBCH. pbch_noise takes the descriptors of the frame file, in order, as the groups of
the summary, and checks the N_ID and PBCH count of each against its ``group`` line.

Note that the reference passes the CRC of the all-zero group under every hypothesis. With
no leading ones and no RNTI, the all-zero block is a codeword whose CRC is zero, and an
LLR of zero decides a 0 bit under any scrambling. The screen alone can then keep
all-zero PBCH input from giving a decoded record.

Testbench classes
~~~~~~~~~~~~~~~~~

The interfaces in ``dv/tb/umt_if.sv`` are ``umt_axil_if``, ``umt_axis_if``,
``umt_axi_if`` and ``umt_slot_if`` (``slot_tick`` and ``irq``). Each takes ``clk`` and
``rst_n`` as ports and has the top-level signals without the prefix and the ``_i`` or
``_o`` suffix. Drivers assign on the clock edge with nonblocking assignments and sample
right after it.

===================== ==================================================================
Class                 Use
===================== ==================================================================
umt_slot_txn          one slot as the model sees it, with ``set_cell_llrs``,
                      ``convert2string`` and ``print``. ``llr`` holds the clamped LLRs
                      of complete CCEs within the cell's count, ``stream_llr`` the raw
                      streamed values
umt_dci_tx            a transmitted DCI (``cell_id``, ``first_cce``, ``al``,
                      ``dci_size``, ``rnti``, ``payload``, ``cinit``, ``ref_ok``)
umt_axil_driver       ``write(address, data, resp, strobe)``, ``read(address, data,
                      resp)``, ``write_ok`` and ``read_ok``. AW and W start after
                      independent random delays, so either may lead. Both channels are
                      driven from one loop, so the driver forks no process
umt_axis_driver       ``send_block(cell, llrs, cut_beats)``, ``finish_block``,
                      ``send_orphan_beats``, ``send_long_block``, ``send_unconfigured``.
                      Random gaps between blocks, random tvalid drops, junk in
                      ``tuser`` after the first beat
umt_axi_mem           sparse byte memory with random AWREADY and WREADY, response
                      latency, ``stall``, SLVERR (or ``error_resp``) on chosen burst or
                      beat ordinals, the written records in response order
                      (``records`` mailbox) and the protocol monitor
umt_case_reader       ``open(path)``, ``next(txn)`` until it returns 0, then ``error``
                      is empty at the end of the file or names the faulty line
umt_slot_builder      ``build_noise()`` and ``build_mixed(base)``, one ``randomize()``
                      per slot
umt_rand_slot_builder ``build()`` gives a random slot with its DCIs encoded and its LLRs,
                      ``must_decode`` the clean DCIs of that slot, ``summary(txn)``
umt_encoder           ``encode(payload, rnti, al, cinit, bits)``, ``candidate_slots``,
                      ``channel_llr(sign, n0)``
umt_encoder_check     ``run(path)`` checks the transmitter against a vector file
umt_error_log         ``add(source, text)``, ``count`` and ``first``, shared by the
                      drivers, the memory monitor and the sequencer
umt_slot_seq          ``configure``, ``start(first)``, ``run_slot(txn, next)`` (or
                      ``fill_slot`` and ``end_slot`` for a test that acts before the
                      tick), ``run(slots)``, and the steps ``write_coresets``,
                      ``commit_coresets``, ``write_tables``, ``commit``, ``stream`` and
                      ``tick`` for directed tests. Setting ``cancel`` makes a running
                      sequence return after the transfer it has in flight
===================== ==================================================================

The memory monitor flags a valid or ready that is not low in reset, an unknown
handshake, a valid dropped or a payload changed while stalled, AWID, AWSIZE, AWBURST,
AWCACHE or AWPROT other than the interface specification's values, an address that is
not record aligned, a length that is not one to four whole records, a burst that crosses
4 KB or leaves the ring (when ``ring_records`` is set), WSTRB other than all ones and a
WLAST that does not match AWLEN. A burst with an injected error leaves the memory
unchanged.

``umt_slot_seq`` writes the complete tables for every slot and arms the commit for the
slot whose LLRs are filling (the late case), so each slot is decoded with its own
tables. CORESET settings that differ from the running slot's are committed one slot
ahead. The sequencer tracks the slot counter and reads SLOT at the start of every slot
to check it. Slots are pushed into the ``issued`` mailbox at their tick, with ``slot``,
``screen``, ``tables_applied`` and ``late_commit`` filled in.

Every driver drops its valid signals and returns with ``aborted`` set when reset
asserts in the middle of a transfer. A reset test asserts ``rst_n`` during traffic,
releases it, and calls the driver at once with ``max_valid_delay`` (AXI4-Lite) or
``max_gap`` and ``drop_percent`` (stream) at 0, so the first transfer is offered in the
first cycle after reset.

At the end of a run the testbench kills its background workers before ``$finish``.
A variant that let the workers leave their loops, served the reset by polling and ended
with ``disable fork`` made every run of the small build end with a segmentation fault
after its verdict, so it was not kept. Every issued slot is held to the end of the run,
and queues of slot handles and loop indices that are used across a wait or by a forked
process are class members, because Verilator 5.052 crashed on such locals. It also
crashed while it freed member and static queues of class handles at the end of a run
(exit code 139 after the TEST line), so the run ends from a final block through a DPI-C
call (``umt_quick_exit``) that prints the simulator's summary and exits without tearing
the model down. The coverage build writes its coverage file from a final block of its
coverage module and then exits the same way.

Directed top-level tests
------------------------

The directed tests drive the block through its ports as firmware and the demodulator
would, and check what the interface specification states for registers, commits, stream
framing, the record ring and reset. They live in the class ``umt_dir_tests``, which takes
the environment and runs one test by name. Slots that produce decodes are handed to the
scoreboard, so their records are compared with the reference model. Tests that measure the
ring itself hold the environment's firmware and read the ring with their own, which checks
each record's ring place and content and passes it to the ordering checker.

A monitor inside the class stamps every AXI4-Lite handshake, every tick and every stream
beat with its cycle. Outcomes that depend on when a write lands relative to a tick are
judged from these stamps, so a change in the slave's latency moves a case from one side of
the tick to the other but never makes the expectation wrong. The tests that aim at a
particular cycle fail if the cycle was not reached.

The ring monitor follows the AXI4 write port and the firmware's writes of RING_RD_IDX. At
every burst it checks that the burst starts at the ring place of the issue index and that
the records issued never exceed one ring size ahead of the read index.

====================== ===================================================================
Test                   Checks
====================== ===================================================================
regs_access            reset value of every register and table entry, read-back of every
                       field, read-only registers, unmapped offsets (SLVERR, read 0, no
                       change), partial write strobes (SLVERR, no change), ERR_STATUS
                       write-one-to-clear and ERR_FIRST, AW before W and W before AW, a read
                       and a write of one register, candidate entry or descriptor word
                       accepted in the same cycle or a few cycles apart, an access in the
                       first cycle after reset. Then, with no reset, the CSS case decoded
                       after a CORESET commit and a late table commit. The committed pool
                       is rotated and holds the RNTI of one of the case's two DCIs and not
                       the other's. The shadow entry of the held RNTI is rewritten with
                       the other one by a write handshaken in the tick's cycle that
                       applies the commit, the first cycle in which a table write is
                       accepted, and the test fails if the write lands in another cycle.
                       Exactly one DCI record must come back, for the held RNTI at its
                       committed index
commit_races           late and early commits, a commit for a slot with pending tables, a
                       table write and a second commit while armed, commits refused at
                       once with the tables still writable, a commit accepted before, in
                       and after the tick's cycle (the cycle after ``slot_tick_i``, at
                       offsets -5 to 3), slots with no tables and with a refused
                       commit, the RNTI pool rewritten while the previous slot drains under
                       output stall
coreset_commit         CORESET shadow written without a commit, refused CORESET commits,
                       writes and a second commit while armed, the set applied at the tick
                       of the named slot and not before, a tick between two CORESET writes
stream_framing         beats with no start-of-block, a start-of-block inside an open block,
                       a block past the CCE count, blocks for an unconfigured cell and (small
                       build) a cell index at or above NUM_CELLS, a block open at a tick, a
                       block whose first beat is accepted with ``slot_tick_i``, disable in
                       mid-block and a block in the first cycle after enable, all-zero and
                       saturated CCEs with -128 inputs, each with ERR_STATUS and ERR_FIRST
ring_full              rings of 2 and 4 records placed across a 4 KB boundary, slow write
                       responses and slow firmware, RING_WR_IDX, RING_ISSUE_IDX and the wrap
                       bit at empty and full, the fill interrupt bit
ring_read_ahead        ring of 8 records with the write responses held, the read index
                       written one past the write index and below the issue index, then
                       a slot of five records: no burst may be issued until the read index
                       is valid again, after which every record is written and read once
write_error            SLVERR and DECERR responses on chosen bursts, EXOKAY as success,
                       AXI_WRITE, RING_ERR_IDX, the index advancing, the sequence gap in the
                       ring
overrun                ring of 2 held full across 40 ticks then released, the SLOT_END
                       overrun field against the gap in slot numbers, slot ends plus
                       overruns against ticks, OVERRUN_COUNT and the OVERRUN error
reset_alone_regs       reset with the registers, tables and both commits away from reset,
                       every register and table after it, first-cycle access, a decoded
                       slot after recovery
reset_mid_traffic_regs reset in an AXI4-Lite write, in a stream block and in a record
                       burst, each followed by a first-cycle access, the reset values and a
                       decoded slot
irq                    each interrupt source with and without its enable, SLOT_END written
                       cleared by writing 1, the fill and error bits following their
                       conditions, a fill threshold of 0
====================== ===================================================================

The large build has eight cells, so a cell index at or above NUM_CELLS cannot be sent on
its 3-bit ``tuser`` field and that case runs in the small build only.

Two expectations rest on readings of the specification that are not spelled out in it. A
commit refused while another is armed is taken to leave the armed commit in place. A
refused commit flags the SLOT_END of the slot it named.

Corner and error tests
----------------------

The corner cases of the requirements and the errors of the interface specification are
tested by the class ``umt_corner_tests``. It extends ``umt_dir_tests`` and uses its
firmware, monitor and slot bookkeeping, so every slot it ticks is checked by the
scoreboard. A second monitor records every record on the AXI4 write port with the cycle
of its second beat, which lets a test place a record relative to a tick.

====================== ================================================================
Test                   Stimulus and checks
====================== ================================================================
punct_sizes            the punct_bound, punct_al1, punct_al2 and punct_al4 cases. Before
                       the run the test recomputes the state of every size at every AL
                       (section Rate-matching boundaries) and fails when the cases lack
                       either side of a step. Every DCI that the floating-point
                       reference decoded must come back, and the scoreboard checks its
                       payload
repetition_al16        the repetition_al16 and repetition_al16_edges cases (A = 1 to 13,
                       139 and 140 at AL16), with the same payload check. The cases must
                       hold pairs and DCIs decoded by the reference at A = 1 and A = 140
deadline_in_enum       the same slot with its deadline every third cycle from 4 cycles
                       after its start, then at every cycle from 7 before to 7 after the
                       end of its enumeration, and twice in the START cycle, each time
                       followed by a slot decoded in full, see Deadline in enumeration
deadline_mid_decode    a slot of ten decodes (the CSS case and a descriptor of A = 100
                       and 140 on three more candidates) with its deadline swept over
                       the slot, then a deadline under output stall with the next
                       slot's SKIP records and decodes waiting, then a slot decoded in
                       full, see Deadline sweep
tables_rewrite_drain   RNTI pool, RNTI sets and descriptors rewritten and committed for
                       the next slot while the last slot's records are held by an output
                       stall and at least one of its decodes has not reported its
                       verdict done (from the verdict probe), with that slot's deadline
                       falling after the new tables are applied, then the old tables
                       again
error_codes            error codes 0 to 6, 10 and 11 in turn
skip_reasons           one slot for each SKIP reason 1 to 6, 8 and 9
list_full              a decode list filled exactly, then 2 x NUM_CAND - 1 pairs over
                       NUM_CAND candidates
enum_budget            exactly 2 x NUM_CAND pairs, then one pair more
budget_deadline        a slot whose walk meets the pair budget in its second
                       descriptor, with its deadline at every cycle from 20 before to 20
                       after that stop, see Deadline at the budget stop
====================== ================================================================

Every test of the table is in the CI suite of the small build. punct_sizes and
repetition_al16 are in the full list of the large build, because rate recovery and the
frozen sets do not depend on the build, and the others are in the CI suite of both
builds. Each passed with its suite seed in both builds in ``make test-full`` on revision
e20f7df, which completed budget_deadline and holds the ENUM_BUDGET mend of umt_sched
(section Continuous integration). The clean-clone CI runs of revisions ebea6f9, 0ea194f,
6d564d0 and a3e9a7e, whose RTL and testbench are those of e20f7df, passed every test of
the table again in the small build, and every one but punct_sizes and repetition_al16,
which its CI suite does not hold, in the large build.

Rate-matching boundaries
~~~~~~~~~~~~~~~~~~~~~~~~

The boundary sizes come from ``boundary_sizes`` in the vector generator, which applies
the code parameters of the decoding algorithm chapter to every size from 1 to 140. The
state of a size at one AL is its validity (K <= E), N, the rate-matching mode, the
pre-freeze limit of TS 38.212 clause 5.4.1.1 and whether that limit removes a position
that would otherwise carry information. Both sizes of every step in this state are
taken, together with A = 1 and A = 140.

punct_sizes finds the steps again on its own, from the reference model's code
parameters, the sub-block interleaver and the reliability sequence: a punctured size is
bound by the pre-freeze when one of the K most reliable positions left by puncturing
lies below the limit. The limit is fixed for a given AL while puncturing, so the steps
are those of validity, N, the mode and this binding.

=== ================================ =================================================
AL  Sizes                            Steps
=== ================================ =================================================
1   1, 14, 15, 23, 24, 84, 85, 140   pre-freeze binds from 15, shortening from 24,
                                     K > E from 85
2   1, 38, 39, 70, 71, 140           pre-freeze binds from 39, shortening from 71
4   1, 80, 81, 140                   pre-freeze binds from 81
8   1, 140                           repetition at every size
16  1, 140                           repetition at every size
=== ================================ =================================================

A pair with K > E carries no DCI and gives a SKIP record.

Deadline sweep
~~~~~~~~~~~~~~

The deadline is placed by cycle offsets from the tick that starts the slot's decode, as
the class's monitor sees both ticks. A first slot with its deadline 30,000 cycles away
gives the offset of each decode's first record. The sweep then uses, in random order,
offsets every 28 cycles over 420 cycles from 24 cycles past the end of enumeration, 10,
22, 34 and 50 cycles before the first record of each of the first NUM_ENGINES decodes,
and evenly spaced offsets up to the last record. The slot after each swept slot has no
tables, and every slot closes before the next one starts. From the records the test
finds what became of each decode at each offset (ABORT with its stage, or done) and
checks that:

* the dispatched decodes are a prefix of the dispatch order;
* at most NUM_ENGINES decodes are aborted in setup and at most NUM_ENGINES in decode;
* a decode whose first record came more than 24 cycles before the offset in the first
  slot is not aborted;
* the state of a decode never goes back as the offset grows;
* ABORT_COUNT equals the ABORT records, and ERR_STATUS and IRQ_STATUS bit 2 stay clear.

The engine of every dispatched decode is taken from the job monitor's log, and each
decode other than one aborted as never dispatched must have exactly one job. Every
engine is free at the start, so in the first slot decode k of the first NUM_ENGINES goes
to engine k. The test fails unless every engine of the build had a decode aborted in
setup at one offset, a decode aborted in decode at another, and at a third a deadline
that fell while one of its decodes was in the verdict stage. A probe of every engine logs
each verdict from the cycle its job enters the stage to the cycle it reports done, with
the job and whether a slot tick came strictly between the two. A decode whose verdict
took the deadline must end in its records, not in an ABORT record. The test also needs
an offset with a decode queued behind busy engines. Both ticks are moved alike when the tick is registered at the port, so the
offsets keep their meaning.

After the sweep, a slot of ten decodes is cut by its deadline while the AXI4 port is
stalled. The slot started by that tick has the tables of the CSS case, but only its
CCEs 0 to 7 are streamed, so its two AL8 pairs are skipped as missing and its two AL4
pairs are decoded, with their records behind the stalled slot's SLOT_END. ABORT_COUNT
must equal the stalled slot's ABORT records, and the next slot must give no ABORT
record, at least one SKIP record and a DCI record for each DCI sent on its streamed
CCEs. A slot of the ten decodes with a distant deadline must then decode in full.

Deadline in enumeration
~~~~~~~~~~~~~~~~~~~~~~~

The slot of deadline_mid_decode is run with its deadline D cycles after the tick's cycle
T of its start. Its walk takes W cycles (two per descriptor of the table and one per
pair), so the interface specification ends its enumeration in cycle T + W + 3. For D
below W + 3 the test expects the ENUM_DEADLINE flag in SLOT_END and the ENUM_DEADLINE
error with the slot counter of the deadline's cycle in ERR_FIRST, and otherwise neither.
The specification fixes only that the enumerated pairs are the first PAIRS of the walk,
so the number is taken from SLOT_END and must lie in a window derived from the scheduler
chapter's walk timing: every pair walked by cycle T + D - 3 and none walked from T + D
on. The scoreboard then predicts the slot with the model cut after that many pairs and
compares every record, and every decode of the slot must be aborted as never
dispatched. ABORT_COUNT must equal the ABORT records. The test fails unless one deadline
cut the walk between two pairs, one fell after the last pair but before the end of the
enumeration and one fell after the end.

The first and the last deadline come 1 cycle after the start, with ``slot_tick_i`` high
in two consecutive cycles, so the second tick falls in the START cycle of the slot. The
class's tick helper cannot place them, because the sequencer drops ``slot_tick_i`` for a
cycle after each pulse, so a variant drives both cycles and keeps the same slot
bookkeeping. The first pair would be walked in cycle T + 3, so no pair is enumerated.
The test expects a SLOT_END with the ENUM_DEADLINE flag alone and PAIRS, DECODES,
SKIPS, ABORTS and MERGED all 0, no other record of the slot, ABORT_COUNT 0, the
ENUM_DEADLINE error with ERR_FIRST and the error interrupt, and SLOT advanced by both
ticks. Each of the two is followed by the same slot with its deadline 30,000 cycles after
its start, which must enumerate every pair and give no ABORT record, and whose records
the scoreboard compares with the model.

Deadline at the budget stop
~~~~~~~~~~~~~~~~~~~~~~~~~~~

budget_deadline uses one cell of 32 CCEs and the candidates FIRST_CCE 4 (i mod 8) at
AL4. Descriptor 0 has NUM_CAND - 2 of them at two sizes and descriptor 1 eight more, so
the walk meets pair 2 x NUM_CAND + 1 in cycle T + 2 NUM_CAND + 5 (T + 133 in the small
build and T + 517 in the large one), T being the tick's cycle of the slot's start. Every
deadline ends a slot of its own, with ERR_STATUS cleared before the slot and read with
ERR_FIRST after its SLOT_END. A deadline up to the stop cycle must give ENUM_DEADLINE
without ENUM_BUDGET, and one from three cycles after it ENUM_BUDGET without
ENUM_DEADLINE. In the two cycles between, the interface specification's walk timing
fixes neither flag, so the scoreboard takes both from the record and predicts the slot
as cut only when it has ENUM_DEADLINE. At every deadline the ENUM_BUDGET, ENUM_DEADLINE
and LATE_COMMIT flags and a nonzero overrun field must match their ERR_STATUS bits, no
other bit may be set, and ERR_FIRST must be valid exactly when ERR_STATUS is not 0, with
a set code and, for codes 9 and 12, the slot number plus one. The test fails unless some
deadline gave no ENUM_BUDGET flag, one gave it with the enumeration cut and one without.

Error codes
~~~~~~~~~~~

Every error code is raised by a top-level test that checks its ERR_STATUS bit with no
other bit set, ERR_FIRST, IRQ_STATUS bit 2 and ``irq_o`` with only the error interrupt
enabled, and that both clear again with ERR_STATUS. The slot in ERR_FIRST is checked
where the rule fixes it: the counter value of the register write for codes 0 to 4 and 6,
and the slot number plus one for codes 7 to 9, which enumeration raises after the tick
that starts the slot's decode, and for code 12, which the deadline raises in its tick's
cycle, before the counter moves on. For code 13 it is the counter value after the tick
that copies the overlapping CORESET set, the slot whose LLRs fill the bank. Codes 5, 10
and 11 are checked without the slot.

==== ==================== ======================= =======================================
Code Name                 Tests                   Response or record also checked
==== ==================== ======================= =======================================
0    TABLE_WR_ARMED       error_codes,            SLVERR, table entry unchanged
                          commit_races
1    LATE_COMMIT          error_codes,            SLVERR, armed commit kept, LATE_COMMIT
                          commit_races            flag in the named slot's SLOT_END
2    CORESET_COMMIT       error_codes,            SLVERR, nothing armed
                          coreset_commit
3    CORESET_WR_ARMED     error_codes,            SLVERR, CORESET shadow unchanged
                          coreset_commit
4    STREAM_RANGE         error_codes,            slot decoded from the CCEs in range
                          stream_framing
5    STREAM_OPEN_AT_TICK  error_codes,            complete CCEs kept, the rest skipped
                          stream_framing
6    STREAM_FRAMING       error_codes,            beats discarded
                          stream_framing
7    DESC_INVALID         skip_reasons            SKIP records with reasons 1, 2, 4, 5,
                                                  6, 8 and 9, and reason 3 with no error
8    LIST_FULL            list_full               SKIP records with reason 7, none when
                                                  the list is filled exactly
9    ENUM_BUDGET          enum_budget,            SLOT_END with the ENUM_BUDGET flag and
                          budget_deadline         2 x NUM_CAND pairs, no flag at exactly
                                                  2 x NUM_CAND, flag and error together
                                                  at every deadline around the stop
10   AXI_WRITE            error_codes,            RING_ERR_IDX valid and cleared with the
                          write_error             bit, a record lost to firmware
11   OVERRUN              error_codes, overrun,   OVERRUN_COUNT, SLOT_END overrun fields
                          overrun_at_close        against the missing slot numbers, a tick
                                                  in the cycle of the last SLOT_END queued
12   ENUM_DEADLINE        deadline_in_enum        SLOT_END with the ENUM_DEADLINE flag, the
                                                  pairs cut off give no record
13   CELL_OVERLAP         cell_overlap            raised again at the next overlapping
                                                  tick, SKIP records with reason 10, no
                                                  STREAM_RANGE
==== ==================== ======================= =======================================

commit_races, coreset_commit, stream_framing, write_error and overrun check the bit and
ERR_FIRST but not the interrupt. The SKIP, DTX, DCI and SLOT_END records of every slot
are compared with the reference model by the scoreboard.

Edge tests
----------

The class ``umt_edge_tests`` extends ``umt_corner_tests`` and holds the tests aimed at
single cycles of the scheduler and at rules of the CORESET set.

================== ====================================================================
Test               Stimulus and checks
================== ====================================================================
overrun_at_close   a tick swept over every cycle around the queueing of the last
                   SLOT_END of a closing slot past its deadline, see Overrun at the
                   close
skip_store_full    three slots behind a stalled write port, so that the SKIP records of
                   two slots fill the skip store, see SKIP records held back
coreset_duration0  the coreset_shape2 and coreset_shape3 cases (one symbol, interleaved,
                   L = 2 and L = 6), each in a slot with DURATION 0 and then in a slot
                   with DURATION 1. CORESET_CFG1 must read back 0, every DCI that the
                   floating-point reference decoded must come back in both slots, and
                   both slots must give the same records
cell_overlap       overlapping cells in two slots between a slot of one cell and a slot
                   with every cell apart, see Overlapping cells
early_close_tick   a slot that closes early, with its deadline swept over the cycles
                   in which its last records are queued and written and the next slot
                   decoding from that tick, see Early close
slot_boundaries    deadlines while decodes run, a slot that closed early held behind a
                   stalled write port across its own deadline and the next tick, and
                   ``slot_tick_i`` high in two consecutive cycles with and without a
                   slot decoding, under random backpressure, see Slot boundaries
held_verdict       a verdict held by the stalled write port while its engine sets up a
                   decode of another K, see Held verdict
held_verdict_high  the same with held verdicts at AL8 and AL16, see Held verdict
================== ====================================================================

Overrun at the close
~~~~~~~~~~~~~~~~~~~~

The memory model holds AWREADY and WREADY low while slots without tables are ticked 300
cycles apart, until OVERRUN_COUNT is no longer 0. Both slot contexts then hold a slot
past its deadline that cannot queue its SLOT_END. The port is released, with both ready
signals always high and a fixed write response delay, and ``slot_tick_i`` follows k
cycles later. The test's own firmware reads the records. A first tick 1,500 cycles
after the release calibrates the sweep: the last SLOT_END before the tick is written
after it was queued, so k runs from 0 to two cycles past that write. At every k the test
checks the SLOT_END records (NO_TABLES, no other record, overrun fields against the
missing slot numbers), OVERRUN_COUNT against the overrun fields, and the OVERRUN error
with its interrupt, and it finds where the tick's overrun went:

* into a SLOT_END queued after the tick, when the slot that the tick would start is
  missing and the SLOT_END records before it count one overrun more than OVERRUN_COUNT
  held before the release;
* into the following SLOT_END, the rule for an overrun counted in the cycle in which a
  SLOT_END is queued, when the slot is missing and the SLOT_END of the next slot
  carries it;
* nowhere, when the slot is decoded.

The outcomes must come in this order as k grows, k = 0 must be overrun, the last k must
start a slot, and exactly one k must give the second outcome.

SKIP records held back
~~~~~~~~~~~~~~~~~~~~~~

The scheduler holds back a pair while it has no room for a SKIP record (interface
specification, section Scheduling). The scheduler chapter gives the skip store 4 x
NUM_CAND entries, which two slots can just fill, because a slot enumerates at most 2 x
NUM_CAND pairs. The test fills it with the write port stalled (AWREADY and WREADY low)
from before the first of three slots:

* a fill slot of ten AL1 decodes with DTX reporting and one pair on a CCE that is never
  streamed. Its verdict records take the record writer's buffer of eight and part of
  the engine record FIFOs, and its SKIP and SLOT_END records the scheduler's record
  FIFO of two, so the slot closes and the next slot's records cannot leave the store;
* a slot of 2 x NUM_CAND pairs on a cell that streams nothing, every pair skipped as
  CCE_MISSING;
* a last slot of 2 x NUM_CAND pairs, enumerated while the second slot's records are held.

The port is released 4 x NUM_CAND + 600 cycles after the last slot starts, and the slots
must then close. The test runs two rounds. In the first the last slot skips every pair,
and in the second its last pair in walk order is a decode on another cell. The
scoreboard compares every SKIP record in enumeration order and every SLOT_END with the
model, and the order checker checks the record order. The test requires 4 x NUM_CAND + 1
SKIP records in the first round and 4 x NUM_CAND in the second, one job for the decode
and no error. It prints whether the job of the last pair was accepted only after the
release, which would show that pair held back.

Overlapping cells
~~~~~~~~~~~~~~~~~

cell_overlap takes the CSS case, one cell of 16 CCEs at global CCE 0, and copies its
descriptors onto cell 1 and, in the large build, cell 2. It runs four slots:

1. the case on cell 0 alone, the reference;
2. two slots in which cell 1 covers global CCEs 0 to 31 and cell 2 covers 16 to 31,
   which meets cell 1 but not cell 0. Cell 0 streams the case first and every other cell
   streams noise after it, which would overwrite cell 0's CCEs if it were kept;
3. a slot with cell c at global CCE 16 c, every cell streaming the case.

The test requires the CELL_OVERLAP error, with ERR_FIRST naming the slot whose LLRs fill
the bank and with the error interrupt, after each tick into the overlapping set, and no
error after the tick into the set without overlap, so the discarded blocks set no
STREAM_RANGE. In both overlapping slots the verdict records of cell 0 must equal those
of the reference slot, every SKIP record must name a dropped cell with reason
CELL_OVERLAP, one for each pair of the dropped cells, no other record may name a dropped
cell, and SLOT_END must count those pairs in SKIPS and PAIRS with no flag. Cell 2 is
dropped although the lower cell of its pair is dropped too. In the last slot every cell
must report every DCI that the floating-point reference decoded, with as many verdict
records as cell 0 alone. The scoreboard compares every record with the model.

Each test of the class was run alone with its suite seed on the top-level testbench of
revision b88767e, in both builds. overrun_at_close, skip_store_full and coreset_duration0
pass. In both builds the calibration tick found the last SLOT_END written 25 cycles after
the release, and the tick 6 cycles after the release was the one whose overrun went into
the following SLOT_END. Over its two rounds skip_store_full matched 513 SKIP records in
the small build and 2,049 in the large one, and in both builds the job of the last pair
was accepted before the release, so no pair was seen held back. The hold of the walker
and its two stages is unreachable, which the formal chapter (section Enumeration hold)
proves, so the store reaches its stall level only after the last slot's last pair has
left the walker.
The wall times, two runs at a time on a machine at a load average of 25 to 38, were
17 s to 33 s per test in the small build and 58 s (coreset_duration0) to 209 s
(overrun_at_close) in the large one.

Early close
~~~~~~~~~~~

early_close_tick decodes the CSS case on cell 0 with a descriptor of three AL1
candidates on cell 1, which is configured and never streamed, so each slot ends with
three SKIP records of reason CCE_MISSING behind its verdict records. The large build
adds the six decodes of deadline_mid_decode, because its four engines would otherwise
finish before the next slot's tables are written. DTX reporting is on, the write port
is always ready and every write response takes two cycles, so a slot's records leave at
the same cycles in every point.

Each point ticks the start of the slot, writes the same tables and LLRs for the next
slot, and ticks the deadline at a chosen offset from the start. The next slot decodes
from that tick, and its deadline comes 2,000 cycles after the calibration slot's
SLOT_END, so it decodes in full. A slot without tables follows. A first point with
its deadline 20,000 cycles after the start gives the cycles of the slot's last verdict
record and of its SLOT_END. The sweep then places the deadline every eighth cycle from
400 cycles before that verdict record, every fourth cycle from 24 cycles before it to
24 cycles before the SLOT_END, and at every cycle from there to 3 cycles after the
SLOT_END.

The scoreboard compares every record with the model. At every point the next slot
must give no ABORT record, OVERRUN_COUNT must stay 0, ABORT_COUNT must equal the ABORT
records and ERR_STATUS must stay clear. The number of ABORT records must not grow as
the deadline moves later, and at least one deadline must abort a decode. A deadline at
or after the calibration slot's last verdict record must abort nothing, because every
verdict was done by then. At least eight points must place the deadline within 16
cycles before the SLOT_END write, which is where the scheduler queues the slot's
closing records.

Slot boundaries
~~~~~~~~~~~~~~~

slot_boundaries uses a ring of eight records, the CSS case on cell 0 and an empty
cell 1, and DTX reporting throughout. Outside the stalled part AWREADY and WREADY are
high in 15% to 70% of cycles, write responses take 0 to 48 cycles and the firmware
reads at most eight records after up to 600 cycles, drawn again for each part. The
parts run in this order:

1. Three rounds of the ten decodes of deadline_mid_decode with the deadline 300 to
   6,000 cycles after the start, so it falls while decodes run in the small build, and
   the next slot decoding the same tables from that tick behind the cut slot's records.
   The next deadline waits until the cut slot's SLOT_END has been written, so it is no
   overrun.
2. A slot of the CSS case and a descriptor of eight AL1 candidates and two sizes on
   cell 1, whose 16 SKIP records fill the writer's buffer and the scheduler's record
   FIFO, with the write port stalled from before its start. Its decodes all finish,
   as the verdict probe shows, so it closes early, but its SLOT_END cannot be queued.
   Its deadline comes 200 cycles after the last verdict and starts a slot of the CSS
   case. A second tick 600 to 2,000 cycles later finds the first slot past its
   deadline and still closing, so the slot that tick would start is overrun. The port
   is released 300 cycles after that tick.
3. ``slot_tick_i`` high in two consecutive cycles, 300 to 1,000 cycles after the start
   of a slot of the ten decodes. The first tick is that slot's deadline and starts a
   slot of the CSS case. The second cuts the new slot in its START cycle and, with the
   first slot still closing, overruns the slot it would start.
4. The same two ticks after a slot without tables has closed, so the second tick only
   cuts the new slot, and the slot after it starts without tables.
5. One more round of the first part.

Parts 2 to 5 run twice.

The expectations follow the interface specification's sections Slot timing, Record
order and Scheduling. A slot that closed early does not overrun at its own deadline, a
tick while a slot past its deadline is still closing does, and the overrun is counted in
the next SLOT_END queued. The scoreboard compares every record with the model, with an
overrun of 1 in the SLOT_END of the early-closed slot of part 2 and of the decoding
slot of part 3. In parts 3 and 4 the cut slot is predicted with no pairs, and its only
record is a SLOT_END with the ENUM_DEADLINE flag. A slot that was overrun must write no
record. Part 2 also requires no ABORT record and all 16 SKIP records of the slot that
closed early, and no record on the port while it is stalled. After each part
ABORT_COUNT must equal the ABORT records, OVERRUN_COUNT must be 1 after parts 2 and 3
and 0 otherwise, and ERR_STATUS must hold exactly OVERRUN after part 2, OVERRUN and
ENUM_DEADLINE after part 3, ENUM_DEADLINE after part 4 and nothing after the others.
SLOT must count both ticks of a pair.

Both tests were run alone with their suite seeds (``make test BUILD=<build> TEST=<test>
SEED=<seed> JOBS=2``) on the testbench of revision 4ab5f95 and pass in both builds.

================ ====== ===================================================== ========
Test             Build  Outcome                                               Run
================ ====== ===================================================== ========
early_close_tick small  last verdict record 3,035 and SLOT_END 3,046 cycles
                        after the start, deadlines from 2,635 to 2,987 cycles
                        abort the last decode, 78 points                      45 s
early_close_tick large  last verdict record 2,934 and SLOT_END 2,945 cycles
                        after the start, ABORT records falling from 3 to 1 as
                        the deadline moves from 2,534 to 2,886 cycles and 0
                        from 2,894 cycles, 78 points                          278 s
slot_boundaries  small  34 slots, 59 ABORT records, both overruns in each of   7 s
                        the two passes as expected
slot_boundaries  large  34 slots, 47 ABORT records, both overruns in each of   33 s
                        the two passes as expected
================ ====== ===================================================== ========

The run times are those of the simulation alone on the shared machine. Because of its
run time in the large build, early_close_tick is in the small CI suite and in the large
build's full list, and slot_boundaries is in both CI suites.

Held verdict
~~~~~~~~~~~~

held_verdict makes an engine's verdict wait for the record writer while the same engine
takes a decode of another K through its setup stage. umt_crc and umt_screen then hold
the verdict's results while the code tables of the next K are built. Each round is one
slot with DTX reporting:

* cell 0 carries 8 + 4 NUM_ENGINES noise decodes at AL8, which are dispatched first
  because of their level. Their DTX records fill the writer's buffer of eight records
  and the record FIFO of four in every engine;
* the other cells carry 3 NUM_ENGINES + 4 decodes at the round's level, one candidate and
  one size per descriptor, each with a DCI at 14 dB to an RNTI of its set. No two
  decodes of the slot have the same size, and every size is at least 12, so no two
  have the same K.

The rounds run at AL1, AL2 and AL4 in random order, and sizes, RNTIs, payloads and the
backpressure outside the stall are drawn for every round. The write port is stalled
once the SLOT_END of the slot that the round's tick closes has been written, before
the round's first verdict. After 3,000 cycles without a job, longer than any decode,
every engine holds a verdict, a finished decode and a job in setup, and the port is
released. The verdict probe stamps the cycles at which every verdict starts and ends,
and the test reads them with the job monitor's log. It requires:

* no record on the port while it is stalled, and decodes left undispatched at the
  release;
* on every engine, a verdict that started at least 512 cycles before the release and
  ended after it;
* in every round, on at least one engine, a job of another K than the held verdict's,
  accepted after that verdict started and at least 512 cycles before the release. This
  is longer than a setup stage at any AL;
* over the run, a held verdict that wrote a DCI record;
* every DCI sent reported with its payload, every record equal to the model's,
  ABORT_COUNT and OVERRUN_COUNT 0 and ERR_STATUS clear.

held_verdict_high runs the same rounds at AL8 and AL16, in random order, on a CORESET
layout of its own. In the AL16 round the fill is at AL16 as well, because fill decodes at
AL8 would be dispatched after the round's decodes. Cell 0 takes the fill's six candidates
at AL16 (96 CCEs), and every other cell gets 16 CCEs in the large build and 112 in the
small one, which is what the bank leaves, up to one AL16 candidate per decode. The round's
candidates are dealt over those cells in descriptor order, 14 at AL8 and 7 at AL16 in both
builds. A decode past the last candidate shares one with an earlier decode at its own
size, and only the first decode on a candidate carries a DCI, so the first decodes after
the fill all carry one. These are the decodes whose verdicts normally wait, but in the
large build the engines share the writer's buffer unevenly, so an engine can hold the
verdict of a later decode. On top of the
checks above, every round must have an engine whose held verdict belongs to a decode at
the round's level and wrote a DCI record, with a job of another K accepted behind it at
least 512 cycles before the release.

``make test BUILD=small TEST=held_verdict SEED=54 JOBS=2`` passed, with 3 s of
simulation after a testbench build of 320 s, and the same testbench passed seeds 1 to 5
in 5 s to 6 s each. In every round of these six runs the verdict held was a DCI record
(A from 14 to 139 over AL1, AL2 and AL4), held for 3,053 to 3,071 cycles, and a job of
another K was accepted 3,008 to 3,023 cycles before the release. Seed 54 checked 21 DCI
and 36 DTX records against the model and found all 21 DCIs sent. ``make test
BUILD=large TEST=held_verdict`` passed with seeds 54, 1 and 2, with 18 s of simulation
each. Each checked 48 DCI and 72 DTX records in 7 slots against the model and found all
48 DCIs sent. On the testbench that adds held_verdict_high, seed 54 of held_verdict gave
the same figures again in both builds, because the stimulus of its rounds is unchanged.

held_verdict_high passed every run below, each ``make test BUILD=<build>
TEST=held_verdict_high SEED=<seed> JOBS=2`` on a machine shared with two layout runs and
other builds. The small testbench took 220 s to build and the large one 705 s. Every
run checked every record of its 5 slots against the model and found every DCI sent.

===== ============ ====== ===================== ========= ============ ================
Build Seeds        Run    Records per run       Held      Held for     Other K
                                                verdicts  (cycles)     accepted before
                                                with DCI               the release
===== ============ ====== ===================== ========= ============ ================
small 1 to 5, 54,  1 s to 14 DCI, 24 DTX        14 of 14  3,052 to     3,008 to 3,022
      55           4 s                                    3,073        cycles
large 1, 2, 54, 55 5 s to 21 DCI, 59 DTX        31 of 32  3,065 to     3,008 to 4,466
                   8 s                                    4,513        cycles
===== ============ ====== ===================== ========= ============ ================

A held verdict is counted once per engine and round, so a run gives two in the small
build and eight in the large one. The one held verdict without a DCI was that of engine
2 in the AL8 round of seed 2, a decode that shares its candidate. The run times are those
of the simulation alone.

Slot throughput and decode time
-------------------------------

``make test TEST=slot_throughput`` runs one slot written by ``gen_vectors.py
throughput`` (case ``slot_throughput_<build>``). Every cell holds 32 CCEs and is searched
by a CSS and a USS descriptor with different scrambling init over the same CCEs. Every
pair has A = 140 at AL4, AL8 or AL16, which is N = 512, and no two pairs merge. One DCI
per level and cell is sent at 4 dB on CCEs that no other DCI uses, and the rest of each
cell carries noise only.

======= ===== ============ ============ ============= ============
Build   Cells AL4 decodes  AL8 decodes  AL16 decodes  DCIs sent
======= ===== ============ ============ ============= ============
large   8     96           64           32            24
small   2     20           12           8             6
======= ===== ============ ============ ============= ============

The slot is ticked at the full spacing of 71,875 cycles and is followed by a slot with no
descriptors, whose tick is its deadline. The ring holds 2^16 records, the AXI4 port is
always ready and the firmware model reads often, so only the engines set the pace. DTX
reporting is on, so every decode writes a record that the scoreboard compares with the
model.

The ``UMT_PERF_PROBE`` macro, placed once in ``umt_tb``, logs the cycle of every tick
and every report of the decode-time probe, taken as the cycle before its pulse. The jobs
and their cycles come from the job monitor's log. The reports of an engine are matched to
its jobs in acceptance order. The test
prints the first dispatch after the slot's tick, the cycle of the last verdict counted
from that tick, the worst decode time, the worst and mean decode time per AL, and the
decodes per engine. It fails when any of these holds:

* a decode is aborted, fewer jobs than the slot's decodes are dispatched, or a decode
  reports no decode time;
* the last verdict falls at or after cycle 71,875 of the slot;
* a decode time exceeds 1,400 cycles (large) or 1,700 cycles (small);
* any scoreboard, order or protocol error.

decode_time times its isolated cases and then runs the throughput slot in the same
simulation, timing every decode of it with the same probe and the same target, because a
decode in a full slot waits for the decode stage with its recovered LLRs held back. It
prints each isolated time, the worst and mean full-slot time per AL and the worst of each.

In the CI run of revision ebea6f9 (section Continuous integration) both tests passed in
both builds with their suite seeds (``make test BUILD=large`` and ``make coverage
BUILD=small``).

================================ ============ ============ ============ ===============
Figure                           Large        Small        Target       Test
================================ ============ ============ ============ ===============
First dispatch after the tick    266 cycles   66 cycles                 slot_throughput
Last verdict of the slot         cycle 57,309 cycle 48,193 71,875       slot_throughput
Worst decode time, AL4           1,199 cycles 1,219 cycles 1,400, 1,700 both
Worst decode time, AL8 and AL16  1,228 cycles 1,248 cycles 1,400, 1,700 both
================================ ============ ============ ============ ===============

The isolated decodes give the same worst times as the full slot in both builds.

Both tests then run the slot with eight PBCH decodes (section PBCH tests) and report the
same figures for it. In the large build it holds 108 AL4, 56 AL8, 28 AL16 and 8 PBCH
decodes, and in the small build 10 AL8, 30 AL16 and 8 PBCH decodes. No decode was
aborted.

================================ ============ ============ ============
Figure, slot with PBCH           Large        Small        Target
================================ ============ ============ ============
First dispatch after the tick    274 cycles   74 cycles
Last verdict of the slot         cycle 58,512 cycle 54,047 71,875
Decodes per engine               50           48
Worst PBCH decode time           675 cycles   693 cycles   1,400, 1,700
Worst PDCCH decode time          1,228 cycles 1,248 cycles 1,400, 1,700
================================ ============ ============ ============

Accuracy and false-alarm tests
------------------------------

Two long tests measure the specification's accuracy and false-alarm targets. They run
the whole block with the scoreboard on, so every record they count has also been
compared bit for bit with the reference model. They are not part of the CI suite, which
runs a short form of each instead (see Short runs in the suite).

========================================== ==============================================
Command                                    Target
========================================== ==============================================
``make test BUILD=large TEST=noise_only``  at most two false DCIs in 20,000 noise-only
                                           decodes against a 16-RNTI set, and none from
                                           all-zero or fully saturated input
``make test BUILD=large TEST=bler_awgn``   Es/N0 at 1% BLER within 0.25 dB of the
                                           floating-point list-8 reference, at AL2, AL4
                                           and AL8, 2,000 frames per point
========================================== ==============================================

Both tests tick a slot as soon as its LLRs have been streamed and every earlier slot has
written its SLOT_END, and at the latest 71,875 cycles after the previous tick. The
interface specification does not fix the spacing of ticks, and a slot that has closed
has no decode left for its deadline to abort. A slot of AL8 frames, for example, is
then done in about a tenth of a slot, and any decode that still reaches a deadline is
caught by the abort checks below.

Both tests set RING_SIZE to 2^16 records. Neither test writes that many records, so
after the run every record is still in the ring memory where it was written, and the
tests count from the records that the block wrote. DTX reporting is enabled, so the
scoreboard also checks the metric and quality sums of every decode that gives no DCI.

Noise only
~~~~~~~~~~

Every slot configures all cells of the build with 24 CCEs each, at bases 32 CCEs apart,
with a random CORESET shape (one to three symbols, interleaved or not, any bundle and
interleaver size that the registers allow, random shift). Each cell is split into a
group of 16 CCEs and a group of 8. A group carries one kind of input and is searched by
one descriptor, so a candidate never spans two kinds.

=========================== ======= ==================================================
Input                       Share   LLRs
=========================== ======= ==================================================
Gaussian                    60%     zero mean, sigma 3, 6, 10, 16, 28, 51, 90 or 160
                                    LSBs, rounded and clipped to -128 to 127
all zero                    10%     0
saturated, random sign      10%     +127, -127 or -128 at random
all +127                    10%     +127
all -127                    10%     -127
=========================== ======= ==================================================

In the short run the first slot takes its first four groups as all zero, saturated with
random sign, all +127 and all -127, in that order, because the few dozen groups of a
short run, drawn at these shares, can miss a kind.

At the generator's scale of 8 LSBs per unit LLR, sigma 16 is pure noise at an Es/N0 of
0 dB, and sigma 160 saturates more than half of the LLRs.

Each descriptor has one or two distinct sizes drawn from 1 to 140 bits, a random
scrambling init and RNTI set 0, which holds all 16 pool entries. The pool is drawn anew
for every slot with 16 distinct values. Candidates are drawn at random without
repetition, first choosing an aggregation level among those that carry every size of
the descriptor (K <= E), so all levels appear. Every (candidate, size) pair is therefore
valid and unique, and the number of decodes is known before the run: 10 per group,
which is 160 per slot in the large build and 40 in the small one. Slots are added until
20,000 decodes are planned. The screen registers keep their reset values.

Every DCI record is a false DCI. The test prints each one with its slot, candidate,
RNTI, metric, reliability figure and input, and then a table of decodes and false DCIs
per input. It fails when any of these holds:

* more than two false DCIs;
* a false DCI from all-zero, saturated or all +127 or all -127 input;
* no decode of one of those four inputs;
* a SKIP record, or fewer decodes with a verdict (decodes minus aborts in the SLOT_END
  records) than planned;
* any scoreboard, order or protocol error.

BLER over AWGN
~~~~~~~~~~~~~~

The Es/N0 points and the reference's frame errors come from the committed BLER
summaries, and the frames themselves are regenerated with ``gen_vectors.py bler
--frames-only --frames-dir DIR``, which checks them against the summaries' digests.
The test reads them from the directory given by ``+UMT_FRAMES``. Each slot of a frame
file fills one cell with AL-aligned candidates of one descriptor, one DCI per
candidate, so a point is 16 slots at AL2, 32 at AL4 and 63 at AL8. The points run one
after another, each ended by a drain.

A frame is decoded when a DCI record of its slot carries its cell, first CCE, AL, size
and RNTI and its payload equals the transmitted one. Every other frame is a frame error,
and a DCI with a wrong payload is also printed. For each aggregation level the test
prints the BLER of every point beside the reference's and finds the Es/N0 at 1% BLER
for both. The 1% point lies between the two points around the last crossing of 1%,
interpolated linearly in log10(BLER) against Es/N0 in dB. A point with no frame error
counts as half an error there. When every point of the block is below 1%, its 1% point
is taken as the lowest Es/N0 tested. The test fails when any of these holds:

* the block's 1% point is more than 0.25 dB above the reference's;
* the block's BLER stays at or above 1% at every point, or the reference never
  crosses 1%;
* a wrong payload or an ABORT record at any point;
* a missing frame file, a frame file whose frames differ from the summary, or any
  scoreboard, order or protocol error.

Shortened runs
~~~~~~~~~~~~~~

These plusargs shorten the tests, or leave the block out, while it is brought up. Any of
them makes every accuracy test fail, sharded or not and whether the test reads it or not,
with a reason that starts with the plusarg (for example ``TEST noise_only FAILED:
+UMT_ACC_DECODES=480 given, so the run is not the specification's``). A shortened run
therefore never passes. The accuracy tests are noise_only, bler_awgn, their short forms,
pbch_noise and bler_pbch. The PBCH tests read none of the plusargs, and they fail at once
under ``+UMT_MODEL_ONLY``, for which they have no form. A test counts as an accuracy test
because the branch of its class's dispatcher that starts it marks it, so a new accuracy
test is added in that branch alone.

====================== ==================================================================
Plusarg                Effect
====================== ==================================================================
``+UMT_MODEL_ONLY``    the reference model decodes the slots and the block is not driven
``+UMT_ACC_DECODES=N`` noise_only plans N decodes instead of 20,000
``+UMT_ACC_FRAMES=N``  bler_awgn takes the first whole slots of N frames per point
``+UMT_ACC_ESN0=X``    bler_awgn runs only the points at X dB
====================== ==================================================================

Both tests check before they start that the testbench watchdog (``+UMT_MAX_CYCLES``)
allows the slots they will run, and fail at once when it does not.

Shards
~~~~~~

``make test BUILD=large TEST=noise_only SHARDS=N`` (and likewise bler_awgn) runs N
simulations in parallel and judges their counts together. Shard i gets ``+UMT_SHARD=i``,
``+UMT_SHARDS=N`` and the seed 100 x SEED + i. A noise_only shard plans its own
ceil(20,000 / N) decodes from its seed. A bler_awgn shard takes the frame slots i,
i + N, i + 2N and so on of every point, so the shards together decode every frame once.

A shard checks its own records and fails on any scoreboard, order or protocol error, a
SKIP record, a missing verdict, a wrong payload or an ABORT record, but it does not judge
the targets. It prints its counts on lines that start with ``ACC``. ``run_tests.sh``
collects the ``ACC`` lines of all shards into one file and runs the testbench once more
with ``+UMT_MERGE=<file>``, which sums the counts and judges them with the same code as
an unsharded run. The run fails when a shard fails, times out, crashes or prints no
count line, when the merge finds an unparsed line or fewer shard results than shards, or
when the merged counts miss a target. ``make test`` prints each shard's verdict, the
merged result and the wall time. When a shard has failed, the merged table holds the
other shards' counts only, so it is printed after a line saying so and with every line
marked ``partial``, and the run still fails. ``TEST_TIMEOUT`` applies to each shard.

pbch_noise and bler_pbch always run unsharded, in one simulation. Neither reads
``SHARDS``, and the testbench fails either test at once when it is given ``+UMT_SHARDS``
above 1, so ``make test`` fails them when it is run with ``SHARDS`` above 1.

Short runs in the suite
~~~~~~~~~~~~~~~~~~~~~~~

Two short forms run in the CI suite so that a break in the long tests is caught.

==================== ====== ============================================================
Test                 Builds Content
==================== ====== ============================================================
noise_only_short     both   noise slots of the noise_only kind up to 320 decodes
bler_awgn_short      large  the first frame slot of AL2 at -1 dB, AL4 at -3 dB and AL8
                            at -4.5 dB (128, 64 and 32 frames)
==================== ====== ============================================================

They check everything that the long tests check apart from the counts and the 1% points,
and print their figures with a note that they are not the specification's counts.
bler_awgn_short reads frames that ``make test`` regenerates for those three points
(about three minutes).

Results
~~~~~~~

Every run below passed. Every record matched the model, no decode was aborted and no run
wrote a SKIP record. The four tests run with a longer ``TEST_TIMEOUT`` (Makefile) and
``+UMT_MAX_CYCLES`` (``run_tests.sh``) than the defaults. Every run used the RTL of
revision a205319 and ``JOBS=2``, on an eight-core machine shared with coverage, mutant,
formal, layout and test runs. noise_only and the large build's bler_pbch ran on a clean
clone of that revision. pbch_noise, bler_awgn and the small build's bler_pbch ran later
with the testbench and generator of revision cecded7, in which pbch_noise runs the
generator's frames and the bler_awgn frames carry the reference's decisions. The wall
times below are those of the simulations.

================================================== ====== ===============================
Command                                            Result Wall time
================================================== ====== ===============================
``make test BUILD=large TEST=pbch_noise``          passed 90 s
``make test BUILD=small TEST=pbch_noise``          passed 136 s
``make test BUILD=large TEST=bler_pbch``           passed 567 s
``make test BUILD=small TEST=bler_pbch``           passed 495 s
``make test BUILD=large TEST=noise_only SHARDS=3`` passed 319 s (shards of 311 s to 319 s)
``make test BUILD=large TEST=bler_awgn SHARDS=3``  passed 1,270 s (shards of 1,227 s to 1,270 s)
================================================== ====== ===============================

pbch_noise (seed 1) ran the 68 groups of the noise summary, in 17 slots in the large build
and 68 in the small one, 2,160 PBCH decodes with all eight hypotheses. Both builds gave
the same counts. No decode gave a decoded PBCH record. 2,128 decodes failed the CRC, and
the 32 of the all-zero group passed it and were screened out, as many CRC passes as the
reference has for each input in the summary.

============================== ======= ============== ========== ===============
Input                          Decodes Reference CRC  Block CRC  Decoded records
                                       passes         passes
============================== ======= ============== ========== ===============
Gaussian, Es/N0 -14 to 20 dB   2,000   0              0          0
All zero                       32      32             32         0
Saturated, random sign         32      0              0          0
All +127                       32      0              0          0
All -127                       32      0              0          0
All -128                       32      0              0          0
============================== ======= ============== ========== ===============

bler_pbch (seed 1) ran 2,000 frames at each of the seven points, 14,000 in all, and both
builds gave the same frame errors at every point. No decoded record carried a wrong
payload. The block crosses 1% BLER at -7.97 dB, 0.03 dB above the reference's -8.00 dB.
Over all points the block missed 55 frames that the reference decoded and decoded 52
that the reference missed.

============ ============ ========== ================ ==============
Es/N0 (dB)   Block errors Block BLER Reference errors Reference BLER
============ ============ ========== ================ ==============
-9.5         520          26.0%      518              25.9%
-9.0         240          12.0%      240              12.0%
-8.5         94           4.70%      95               4.75%
-8.0         22           1.10%      20               1.00%
-7.5         5            0.25%      5                0.25%
-7.0         0            0          0                0
-6.5         0            0          0                0
============ ============ ========== ================ ==============

noise_only ran 20,028 noise-only decodes through the block. No decode gave a false DCI
or a CRC match that the screen rejected, and every decode ended in a DTX record. Each
shard plans its decodes from its seed, so the counts per input repeat from run to run.

=========================== ======= ===========
Input                       Decodes False DCIs
=========================== ======= ===========
Gaussian, sigma 3           1,418   0
Gaussian, sigma 6           1,470   0
Gaussian, sigma 10          1,710   0
Gaussian, sigma 16          1,470   0
Gaussian, sigma 28          1,530   0
Gaussian, sigma 51          1,445   0
Gaussian, sigma 90          1,449   0
Gaussian, sigma 160         1,411   0
All zero                    2,050   0
Saturated, random sign      2,173   0
All +127                    2,044   0
All -127                    1,858   0
=========================== ======= ===========

bler_awgn ran 2,000 frames per Es/N0 point, seven points per level, 42,000 frames in
all. No frame passed the CRC with a wrong payload. The block was in error on 1,281
frames and the reference on 1,269. The block missed 79 frames that the reference decoded
(26, 34 and 19 in the three shards) and decoded 67 that the reference missed.

============ ========= ============== ============== ===========
Level        A         1% point       reference      difference
============ ========= ============== ============== ===========
AL2          40        -0.92 dB       -0.88 dB       -0.04 dB
AL4          60        -2.97 dB       -3.02 dB       +0.05 dB
AL8          100       -4.29 dB       -4.28 dB       -0.02 dB
============ ========= ============== ============== ===========

The same counts run through the reference model alone (``+UMT_MODEL_ONLY``, seed 1) give
the same 1% points.

noise_only through the model planned 20,061 decodes in 129 slots. None gave a DCI and
none had a CRC match for any of the 16 RNTIs.

With the testbench of revision cecded7, every accuracy test was also run with shortening
plusargs (section Shortened runs), in shards and alone, in the large build, and
noise_only, noise_only_short and the PBCH tests in the small build. Every one of these
runs ended FAILED with a reason that names its plusarg, and the PBCH tests failed under
``+UMT_SHARDS=3`` with a reason that names the shards.

After the dispatchers took over marking the accuracy tests (revision d9c1740),
noise_only_short (seed 32) passed in both builds and bler_awgn_short (seed 33) in the large
build. These runs failed with the reasons shown:

===== ================ ==================================== ===================================
Build Test             Plusargs                             Reason starts with
===== ================ ==================================== ===================================
both  noise_only_short ``+UMT_ACC_DECODES=64``              ``+UMT_ACC_DECODES=64 given``
large bler_awgn_short  ``+UMT_ACC_FRAMES=10``               ``+UMT_ACC_FRAMES=10 given``
small noise_only       ``+UMT_MODEL_ONLY``,                 ``+UMT_MODEL_ONLY and
                       ``+UMT_ACC_DECODES=64``              +UMT_ACC_DECODES=64 given``
small noise_only_short ``+UMT_SHARDS=2``, ``+UMT_SHARD=5``, ``+UMT_ACC_DECODES=64 given, and
                       ``+UMT_ACC_DECODES=64``              shard 5 of 2``
both  pbch_noise       ``+UMT_MODEL_ONLY``                  ``+UMT_MODEL_ONLY given, and
                                                            pbch_noise has no model-only form``
large bler_pbch        ``+UMT_SHARDS=3``                    ``bler_pbch takes no shards``
small bler_pbch        ``+UMT_SHARDS=2``                    ``bler_pbch takes no shards``
===== ================ ==================================== ===================================

Tests that are not accuracy tests keep their verdict under these plusargs. regs_access
(seed 21, large, ``+UMT_ACC_DECODES=64``) and pbch_basic (seed 61, small,
``+UMT_MODEL_ONLY``) passed.

Scheduler unit testbench
------------------------

The scheduler testbench (``umt_sched_tb``) drives umt_sched alone. It stands in for the
register block, llr_in, the engines and umt_out, and checks every output against an
expectation that the testbench computes from the interface specification. The top module
holds the DUT, a bus interface and a few concurrent assertions. The stimulus, the
behavioural engines and the checks are plain classes. Run it with
``make unit UNIT=sched BUILD=large`` or ``BUILD=small``.

Stimulus
~~~~~~~~

Every tick draws new active tables, CORESETs and CCE flags, which are applied at the tick
edge, as the register block and llr_in do. As in the register block, the descriptor table
answers ``desc_idx_o`` in the same cycle, the candidate table answers ``cand_idx_o`` one
cycle later, and both read 0 past the build's table size. The RNTI tables reach the
scheduler one cycle after they change. Cells are placed one after another in the bank,
cut at its end, so they never overlap, because the interface specification leaves
overlapping cells to firmware and the merge index treats their pairs apart. Each slot
takes one of these table shapes:

=========== ==================================================================
Shape       Content
=========== ==================================================================
normal      random descriptors with pairs of every SKIP reason, one or two sizes,
            in half of the slots over shared candidates as in merge
merge       clean pairs of descriptors over one window of the candidate table
            whose entries repeat a few candidates, two cells, two scrambling
            inits and sizes from a palette of three, so most pairs merge
dense       clean pairs, more distinct pairs than NUM_DECODES (LIST_FULL), and a
            last quarter of descriptors that repeat descriptor 0 with other RNTI
            sets, so their pairs merge after the list has filled
budget      three descriptors spanning the candidate table (ENUM_BUDGET)
class       one cell with more than eight (size, c_init) classes (CLASS_BUDGET)
empty       no tables applied for the slot (NO_TABLES)
none        tables applied, every descriptor invalid
light       a few short descriptors, so the slot can close early
bank_end    the last configured cell moved to CCE 240 with 17 to 64 CCEs, named
            by half of the descriptors, so pairs past the bank's end are
            skipped with CCE_RANGE
pbch        PBCH cells and descriptors, with hypotheses from V_MASK
mixed       PBCH and PDCCH descriptors in one slot
=========== ==================================================================

The shape is drawn per slot, and bank_end is drawn in about one slot in 20. Tables are
therefore given the bank_end shape from the start of a run until a started slot has
skipped a pair past the bank's end, and the run fails when no pair was skipped there.
The testbench passed seed 1, its suite seed, and seeds 2 to 7 in both builds, each run
with 34 to 403 pairs skipped past the bank's end.

Ticks are spaced by at least 2 NUM_CAND + 4 NUM_DESC + 100 cycles, so enumeration ends
before the deadline. The spacing is the minimum, up to 400 cycles more, up to 6,000
cycles more, or a wait until every slot has closed. About one tick in 16 is taken with
``enable_i`` low. Record backpressure is drawn per slot: always ready, ready 70 % or
25 % of cycles, bursts, or held low until the next tick, which forces overruns. The
screen settings change at random cycles. The late-commit status changes only when
neither its old nor its new value names an open slot. The run starts from a random
slot number (sometimes just below the wrap) and applies one reset in the middle of
activity.

Each engine model has setup, decode and verdict stages with random latency. It is
ready while its setup stage is empty, with random idle cycles. At ``abort_o`` it
reports its setup and decode jobs aborted one cycle later, and its verdict job
reports done when it finishes. Some slots use long verdict times, so a slot is still
closing at the next tick. Report fields are random while their valid bit is low.

Expectation
~~~~~~~~~~~

At each slot start the testbench walks the tables as the Scheduling section of the
interface specification describes. It finds the SKIP reason of every pair, the class
budget per cell, the decode list with its merges, and the pair and merge counts under
the budget. A valid pair is compared with every decode of the slot on cell, first CCE,
AL, size and scrambling init. A hit is merged, even when the list is full: it ORs the
pair's RNTI mask into the decode, sets the descriptor's bit of DESC_MASK, makes the
descriptor the owner of every RNTI new to the mask, and sets the multiple flag of every
RNTI already in the mask whose owner is another descriptor. Only a miss is checked
against NUM_DECODES. Decode indices are given in creation order, and each decode keeps
the descriptor of its first pair. Dispatch order is AL16 down to AL1, in creation order
within a level.

===================== =============================================================
Check                 Rule
===================== =============================================================
Dispatch              one engine at a time, the lowest-numbered ready one, never in
                      a tick's cycle, never before the slot's pairs can have been
                      enumerated, and no engine left ready for 64 cycles while
                      decodes wait
Job                   every field of job_t, including DESC_MASK and, for the RNTIs
                      of the merged mask, the owners and multiple flags, the pool
                      values and CORESET of the slot, the screen settings of the
                      dispatch cycle
Slot parity           the same for all jobs of a slot, never that of another slot
                      with reports outstanding
abort_o               high exactly in the tick's cycles
Records               per slot in slot order: SKIP records in enumeration order,
                      ABORT records in decode index order with the stage the engine
                      reported (QUEUED when never dispatched), the merged RNTI mask
                      and DESC_MASK, then SLOT_END with every count including MERGED
                      and every flag, and DCI count, DTX count and sequence 0
Closing               no closing record of a slot before its deadline or its last
                      verdict, and never before all its dispatched decodes reported
Overrun               at a tick with ``enable_i`` high, when ``cur_slot_o`` names a
                      slot other than the one reaching its deadline, then
                      ``overrun_o`` and ERR_OVERRUN pulse within two cycles and the
                      named slot's SLOT_END counts it, unless that SLOT_END was queued
                      in the tick's cycle or earlier (shown on ``rec_o`` by the next
                      cycle), when the following SLOT_END counts it
cur_slot_o            never past a slot that cannot have queued its SLOT_END, never
                      on a slot whose SLOT_END has been shown, low only when no slot
                      is open
Errors                DESC_INVALID, LIST_FULL and ENUM_BUDGET pulse exactly for the
                      slots that need them, no other error bit is ever set
abort_rec_o           one pulse per ABORT record, never behind the records written
busy_o                high while a slot is open, low after the last slot closes
Record port           a stalled record is held unchanged
Reset                 every valid output and status pulse low during reset
===================== =============================================================

The late-commit flag is expected when ``late_valid_i`` is high and ``late_slot_i``
equals the slot. Disabled ticks start no slot and are not counted as overruns.

Results
~~~~~~~

The testbench prints each kind of failure once with its cycle, then a count per kind and
coverage counts (slots, overrun ticks, slots closed early and at the deadline, ABORT
stages, list-full and budget slots, merged pairs and those merged with the list full,
masked RNTIs with the multiple flag or owned by a later descriptor, SKIP records per
reason). It ends with
``TEST sched PASSED`` or ``TEST sched FAILED: <first failure>``. ``+UMT_TRACE`` prints
ticks, jobs, reports, records and ``cur_slot_o`` changes.

``+UMT_NO_CLASS_BUDGET`` drops the class budget from the expectation. It is for
diagnosis only and is not used by the suite.

With seed 1 (``make unit UNIT=sched``) the testbench passes in both builds. The large
build merged 4,119 pairs in 37 of its 61 slots, 803 of them with the list full, and the
small build 1,321 pairs in 55 of 97 slots, 139 of them with the list full.

Mutants
-------

The mutants are deliberate test bugs. Each changes one line of the RTL and is applied to a
copy of ``rtl/``, never to the product RTL, to show that a named test catches it. The
table ``dv/mutants/mutants.tsv`` holds every mutant with its unit, file, line, class,
operator, old text, new text, build, test, the reason for a waiver where one is accepted,
and its last result.

Drawing
~~~~~~~

``python3 dv/scripts/mutants.py draw --seed S --count N UNIT...`` appends N rows for the
named units. It lists every line of the units' RTL that one operator can change. Reset
branches, assertion and checker code, declarations, port connections and constant
defaults at the top of a combinational block are left out, the last because they are
nearly always overwritten. A line is control when it is a condition or a loop bound, or
when it assigns a state, handshake, count or index signal, and datapath otherwise. Each
class is shuffled by ``shuf`` with a random source derived from the seed, and half of
the rows are taken from the head of each class, so a draw can be repeated. With
``--class control`` or ``--class datapath`` all N rows come from one class, which is
used to restore the balance when rows of one class have left the table. With ``--since
REV`` only the lines that ``git diff REV`` shows as added or changed are drawn, which is
how a draw is confined to the RTL changed after an earlier draw. Lines already in the
table are not drawn again.

These files make up the units of a draw.

========= =========================================================== ==================
Unit      Files                                                       Default test
========= =========================================================== ==================
pm_sort   umt_pm_sort, umt_pm_sort_order, umt_pm_sort_merge           unit pm_sort
ratercv   umt_ratercv, umt_ratercv_order, umt_ratercv_scram,          unit ratercv
          umt_ratercv_ybuf
crc       umt_crc, umt_crc_paths                                      unit crc
screen    umt_screen                                                  unit screen
out       umt_out                                                     ring_full 25
llr_in    umt_llr_in                                                  stream_framing 24
sched     umt_sched, umt_sched_enum, umt_sched_merge,                 unit sched
          umt_sched_dispatch, umt_sched_close
nodes     umt_nodes, umt_nodes_pattern, umt_nodes_sum,                unit nodes
          umt_nodes_least
codecfg   umt_codecfg                                                 unit codecfg
regs      umt_regs, umt_regs_axil, umt_regs_status, umt_regs_tables,  regs_access 21
          umt_regs_desc, umt_regs_cand, umt_regs_rnti
scl_core  umt_scl_core, umt_scl_core_beta, umt_scl_ctrl, umt_scl_pe,  unit scl_core
          umt_scl_pe_chan, umt_scl_pe_mem, umt_scl_pe_lanes,
          umt_scl_pe_path, umt_scl_pe_xbar, umt_psum, umt_psum_group,
          umt_psum_info
engine    umt_engine, umt_engine_verdict                              blind_slot 11
========= =========================================================== ==================

The default test is the cheapest one expected to reach the unit's logic. A row's test
was chosen before its first run and is kept.

The fault of a line is taken from this fixed list. Among the operators that apply to
the line, stuck-at is used only when no other applies, and the line number modulo the
number of candidates picks one. Stuck-at is not applied to a line whose right side is an
enum constant, because ``'0`` or ``'1`` does not convert to an enum without a cast and
the copy would not build.

============= ==============================================================
Operator      Change
============= ==============================================================
invert_cond   ``if (c)`` becomes ``if (!(c))``
eq_ne         the first ``==`` becomes ``!=``, or ``!=`` becomes ``==``
relation      the first ``<``, ``<=``, ``>`` or ``>=`` of the expression
              becomes ``<=``, ``<``, ``>=`` or ``>``
off_by_one    the first constant of the expression, or index constant, plus
              one (minus one where plus one does not fit its width)
and_or        the first ``&&`` becomes ``||`` or the reverse, else ``&`` and
              ``|``
drop_term     the last operand of the first binary operator is removed
stuck_0       the right side becomes ``'0``
stuck_1       the right side becomes ``'1``
============= ==============================================================

The table is committed before it is run. A row leaves it only when its mutant does not
build or its line is gone, and later draws only add rows.

Running
~~~~~~~

``make mutants`` runs every row of the table, ``MUTANT_JOBS`` rows at a time (2 by
default), each build with ``MUTANT_BUILD_JOBS`` compile jobs (1 by default).
``MUTANTS="m01 m07"`` runs the named rows, ``MUTANT_SET=unit`` the rows whose test is a
unit testbench, and ``MUTANT_SET=ci`` the first of them in each unit whose recorded
result is a kill.

Each named test first runs on the unchanged RTL and must pass. A row is then applied to
its own copy of ``rtl/`` in ``build/mutants/work``. Its old text must stand on its line,
or on exactly one line of the file after an edit, otherwise the row is reported as gone.
The test runner (``dv/scripts/run_tests.sh``) builds the test's testbench against the
copy and runs the test, as ``make test`` or ``make unit`` would, and the row is judged
from its log. The reference and mutant testbenches are built with ``SIM_OPT=-O0``
instead of the suite's default, because their builds take far longer than their tests. A reference workspace whose RTL copy still equals ``rtl/`` is kept,
so its testbench is rebuilt only when Verilator finds a changed input, and every mutant
build starts from the reference build's Verilator runtime objects.

=========== =================================================================
Result      Meaning
=========== =================================================================
killed      the test printed its FAILED line, from a check or its cycle watchdog,
            or an assertion failed
survived    the test printed exactly one result line, PASSED, and exited with 0
crash       the run ended in any other way, for example a simulator crash or an
            exit without a result line, which is never a kill
no-build    the copy did not build, which is never a kill
timeout     the test ran past four times the unchanged run (at least 300 s)
            of wall-clock time, which is never a kill
gone        the old text was not found
error       the test failed on the unchanged RTL, so the row was not run
=========== =================================================================

The run prints one line per row and a summary, and ends with a non-zero status unless
every row was killed or survived with a reason in the table.

Equivalence proofs
~~~~~~~~~~~~~~~~~~

``python3 dv/scripts/mutants.py prove ID...`` runs eqy on a row's own module, the gold
design from ``rtl/`` and the gate design from the mutated copy, both read by
``read_slang`` with ``SYNTHESIS`` defined as the synthesis flow reads them, and proves
every eqy partition with the ``sat`` strategy at depth 5. A row counts as proved only
when eqy ends with PASS.

A row whose change reaches the ports only through a parent module is proved at the
parent's ports instead, by the SymbiYosys tasks that ``PARENT_PROOFS`` in the script
names for it. The script renames the mutated module and every module above it up to the
parent with a ``_mutant`` suffix, places them in ``build/mutants/prove/ID/mutant`` beside
copies of ``rtl/`` and ``formal/``, and runs each task there. Such a row counts as proved
only when every task ends with PASS. m48 is the only row of this kind, and its tasks are
described in the formal chapter (section Mutant m48).

Mutants in CI
~~~~~~~~~~~~~

``.ci/run`` runs ``make mutants MUTANT_SET=ci``, which is m03 (ratercv), m08 (pm_sort),
m10 (screen), m25 (sched), m29 (codecfg), m33 (nodes) and m41 (crc). Every row needs a testbench
build of its own copy besides the reference build of its testbench, and the unit
testbenches are the cheapest to build, so CI keeps one known kill per unit testbench as a check that the
flow and those testbenches still catch a planted fault. A waived or unrun row is not
taken, because it would check nothing or could fail CI on a result nobody has seen.
scl_core has no row in the table, because its only row (m35) left it with its line.
The top-level rows, the other unit rows and the equivalence proofs run only through
``make mutants`` and ``mutants.py prove``, outside CI.

A larger set does not fit the two-core CI time given under Continuous integration. On two
cores ``.ci/run`` gives the mutant step one lane of one core, where the seven rows already
need fourteen unit testbench builds, and every top-level row would add a build of the
small top-level testbench, about four minutes of one core at ``-O0`` on the shared
machine described under Results.

Results
~~~~~~~

The table holds 50 rows from eight draws: seed 1 over pm_sort, ratercv, crc, screen, out
and llr_in (m01 to m20), seed 2 over sched, nodes, codecfg and regs (m21 to m32), seed 3
over the redesigned node unit (m33, m34), three control-only draws over every unit, seed
4 (m35 to m38), seed 5 (m39) and seed 6 (m40), seed 7 over crc (m41 to m44), drawn
when the crc unit testbench was added, and seed 8 (m45 to m56). m22, m24 and m26 left the
table because the area redesign of the node unit removed their lines, m35 because the
step pipeline of the SCL core removed its line, and m23 and m36 because they do not build
(an enum assigned ``'1`` or ``'0``).

Seed 8 was drawn with ``--since cdd208e`` over regs, sched, scl_core, ratercv, crc,
screen, engine and out, the units that the registered feedthroughs and the PBCH decode
mode changed after release 1.0. It took six control and six datapath rows, so 25 of the
50 rows are control. The changed lines of umt_engine and umt_engine_verdict are port
connections and assertions, which the draw leaves out, and the draw took none of the five
changed lines of umt_scl_pe and umt_scl_pe_chan. Every earlier row still stands on its
recorded line. The rows of ratercv, crc, screen and out and rows m25, m28 and m30 had
been renumbered to their unchanged lines after the RTL moved them, and the line numbers
below are those of the RTL of revision a205319. The ENUM_BUDGET mend of umt_sched changed
no line that a row names and moved m25 to line 441, where it was run again on revision
23bf310.

The whole table ran as one ``make mutants MUTANT_JOBS=2`` (``MUTANT_BUILD_JOBS=1``) on a
clean clone of revision 3ad3634, whose RTL is that of revision a205319, in 45 minutes
(2,708 s) of wall time. The eight-core machine was shared with coverage, full-suite and
accuracy runs at a load average of 8 to 13. Every row applied its old text on its
recorded line. The reference runs of the eleven testbenches all passed (unit testbenches
30 s to 65 s to build, the small top-level testbench 170 s). A unit testbench row then
took 23 s to 83 s and a top-level row 135 s to 616 s to build and run, the longest while
the machine was most loaded.

======================== ====== =========== ===================================================
Run                      Rows   Wall time   Result
======================== ====== =========== ===================================================
``make mutants``,        38     48 min      35 killed, m42 survived and is proved equivalent,
release 1.0                                 m01 and m32 survived (waived), passed
``make mutants``,        50     45 min      45 killed, m42 survived and is proved equivalent,
3ad3634                                     m01 and m32 survived (waived), m48 and m56
                                            survived, failed
``MUTANTS=m56``,         1      9 min       killed, passed
4960b89
``prove m48``,           1      22 s        both sby tasks PASS, proved equivalent
b6c4c2b
``MUTANTS=m48``,         1      1 min       survived, proved equivalent, passed (reference
dce8fc4                                     build 24 s and run 5 s, mutant row 32 s)
``MUTANTS="m21 m27 m28``  5      9 min       5 killed, passed (reference build 112 s and run
``m38 m56"``, c78bab9                       7 s, each row 90 s to 156 s)
``MUTANT_SET=ci``        7      23 min      7 killed, passed (the mutant step of an earlier
                                            CI run, sharing its lane)
``MUTANT_SET=ci``,       7      6 min       7 killed with the messages the table records,
4960b89                                     passed (on the clone of the m56 run, after it)
``MUTANTS=m25``,         1      1 min       killed, assertion dispatch_once, passed
23bf310                                     (reference build 22 s and run 14 s, row 21 s)
======================== ====== =========== ===================================================

No row was gone, timed out, crashed or failed to build, and every result in the table
below is the one that the 3ad3634 run printed, except those of m56 and m48, which are
from their own runs on 4960b89 and dce8fc4. The scheduler RTL of dce8fc4 is that of
revision a205319. Six rows of the earlier draws (m10, m17, m37, m41, m43 and m44) were
killed by another first error than on release 1.0, because their unit testbenches gained
PBCH jobs since.

Both waived survivors are equivalent, each with its reason in the table. m01 extends a loop
by one iteration that writes only past the ends of its arrays, which SystemVerilog and
synthesis drop. m32 widens a cast whose extra top bit is always 0 and is cut off by the
assignment. Neither equivalence has been proved. ``mutants.py prove --jobs 1 m01`` split
``umt_ratercv_ybuf`` into 1,482 eqy partitions and proved 59 of them, none failing, in 20
minutes before it was stopped, and a variant that merges every partition into one gave a
SAT problem of 5.3 million variables that yosys did not finish. For m32, eqy was still
partitioning ``umt_codecfg`` when it was stopped after 11 minutes. The two waivers therefore
rest on argument, and no further row may be waived, so any new survivor needs a new test.
m42 in umt_crc is proved equivalent, not waived: ``mutants.py prove --jobs 1 m42`` proved
all 2,198 eqy partitions of umt_crc equal to the unchanged module in 1,057 s.

m48 changes the busy output of the merge stage so that, while its third stage is empty, a
pair in only one of the first two stages no longer counts. That output drives only busy_o
of umt_sched (the BUSY bit of TABLE_STATUS and the refusal of ring writes while busy),
where it is ORed with the live slot contexts, and the assertion
``merge_done_before_dispatch``. A pair is merged only for a slot whose context is live,
from its tick until its SLOT_END is written, so busy_o of umt_sched does not change. m48
is proved equivalent at the ports of umt_sched, not waived. ``mutants.py prove m48``
passed in 22 s. Its tasks check that the changed net reaches no register, memory or port
of umt_sched other than busy_o, prove with abc pdr that busy_o of the mutated copy
equals the unchanged expression in every reachable state, together with the invariant
behind it, and reach a state in which the two merge busy values differ (formal chapter,
section Mutant m48). The proof holds on the reduced instance of the scheduler tasks. eqy
with umt_sched_merge alone as its top had found the busy_o partition not equivalent, as
expected for that module's own port.

m56 holds the RNTI pool of the active tables at zero, so every RNTI reads as invalid and
no PDCCH candidate has an RNTI to check. On 3ad3634 its test, regs_access (seed 21), saw
the RNTI table only through register read-back, which comes from the shadow copies, and
decoded nothing, so m56 survived. blind_slot (seed 11) on the same mutated copy, run by
hand through the test runner, failed with "2 of 2 clean DCIs sent were not reported".
regs_access now ends with a decode of the CSS case with committed tables (section
Directed top-level tests). ``make mutants MUTANTS=m56`` on a clean clone of revision
4960b89, whose RTL is that of revision a205319, killed the row. Every pair of the slot was
skipped, the scoreboard found four SKIP records where the model had none, and the test
failed on its own check of the DCI record. The reference testbench took 312 s to build
and 13 s to run, and the mutant row 231 s.

When regs_access moved its RNTI write into the cycle of the tick (section Directed
top-level tests), the five rows whose test it is (m21, m27, m28, m38 and m56) ran again on
a clean clone of revision c78bab9, whose RTL is that of revision a205319, and each was
killed with the message that the table below records. m27 now fails first on an
assertion of the rate recovery during the test's decode, where it had failed on a table
read-back before.

``MUTANT_SET=ci`` takes only killed rows whose test is a unit testbench, so neither m48
nor m56 is in it. The first killed row of
each unit testbench is unchanged, so it still takes m03, m08, m10, m25, m29, m33 and m41,
as listed under Mutants in CI.

.. list-table::
   :header-rows: 1
   :widths: 6 22 36 10 14 12

   * - Row
     - Line
     - Change
     - Class
     - Test
     - Result
   * - m01
     - umt_ratercv_ybuf.sv:82
     - relation: ``for (int unsigned b = 0; b <= BANKS; b++) begin``
     - control
     - unit ratercv
     - survived, waived as equivalent by argument (eqy did not finish)
   * - m02
     - umt_out.sv:423
     - invert_cond: ``if (!(m_axi_bresp_i[1])) begin``
     - control
     - write_error, seed 26
     - killed: RING_ERR_IDX after write errors: 0068 reads 80000000, expected 80000002
   * - m03
     - umt_ratercv_order.sv:226
     - eq_ne: ``if (state_q != ST_DIVIDE) begin``
     - control
     - unit ratercv
     - killed: setup timed out: D=1 il=0 L=6 R=1 shift=0 cces=48 base16=2 first=47 AL=1 A=1
   * - m04
     - umt_ratercv.sv:406
     - relation: ``for (int unsigned l = 0; l <= BEAT_LLRS; l++) begin``
     - control
     - unit ratercv
     - killed: code position 20 is 0, expected 2 (mode RM_PUNCTURING): D=1 il=0 L=6 R=1 shift=0 cces=48 base16=2 first=47 AL=1 A=1
   * - m05
     - umt_ratercv_order.sv:229
     - stuck_1: ``step_q <= '1;``
     - control
     - unit ratercv
     - killed: reg read 2 at 480, expected 474: D=1 il=1 L=2 R=2 shift=0 cces=48 base16=2 first=47 AL=1 A=1
   * - m06
     - umt_ratercv_ybuf.sv:159
     - invert_cond: ``if (!(read_valid_q)) begin``
     - control
     - unit ratercv
     - killed: transfer timed out: D=1 il=0 L=6 R=1 shift=0 cces=48 base16=2 first=47 AL=1 A=1
   * - m07
     - umt_llr_in.sv:457
     - stuck_0: ``assign rd_valid_o = '0;``
     - control
     - stream_framing, seed 24
     - killed: assertion umt_tb.dut.u_llr_in.valid_after_grant failed (1 assertion or model errors by cycle 20601)
   * - m08
     - umt_pm_sort.sv:141
     - relation: ``for (int unsigned entry = 1; entry <= PATH_COUNT; entry++) begin``
     - control
     - unit pm_sort
     - killed: assertion umt_pm_sort_tb.dut.gen_request_check[0].proposals_contiguous failed (3 assertion or model errors)
   * - m09
     - umt_ratercv.sv:297
     - stuck_1: ``zero_count_q <= '1;``
     - control
     - unit ratercv
     - killed: sums 6730 2047 55 0, expected 6730 0 55 0: D=1 il=0 L=6 R=1 shift=0 cces=48 base16=2 first=47 AL=1 A=1
   * - m10
     - umt_screen.sv:88
     - invert_cond: ``if (!(start_i)) begin``
     - control
     - unit screen
     - killed: assertion umt_screen_tb.dut.a_match_in_mask_order failed (1 assertion or model errors)
   * - m11
     - umt_out.sv:280
     - and_or: ``assign pos = issue_idx_q | pos_mask;``
     - datapath
     - ring_full, seed 25
     - killed: axi write port: burst at 0080002040 of 32 bytes leaves the ring
   * - m12
     - umt_llr_in.sv:372
     - stuck_1: ``rd_addr |= '1;``
     - datapath
     - stream_framing, seed 24
     - killed: assertion umt_tb.dut.u_llr_in.g_bank[0].u_ram.addr_in_range failed (1 assertion or model errors by cycle 20599)
   * - m13
     - umt_ratercv.sv:194
     - stuck_0: ``k_base_q <= '0;``
     - datapath
     - unit ratercv
     - killed: code position 0 is 25, expected 49 (mode RM_REPETITION): D=1 il=0 L=6 R=1 shift=0 cces=48 base16=2 first=40 AL=8 A=57
   * - m14
     - umt_pm_sort_merge.sv:86
     - off_by_one: ``min_metric_q[stage] <= min_metric_q[stage-2];``
     - datapath
     - unit pm_sort
     - killed: assertion umt_pm_sort_tb.dut.gen_layer[2].gen_list[0].gen_merge.u_merge.merge_output_ascending failed (4 assertion or model errors)
   * - m15
     - umt_out.sv:272
     - stuck_1: ``assign pos_mask = '1;``
     - datapath
     - ring_full, seed 25
     - killed: ring held full: ring holds 1 records, expected 2
   * - m16
     - umt_llr_in.sv:70
     - eq_ne: ``lane_zero[lane] = (lane_llr[lane] != '0);``
     - datapath
     - stream_framing, seed 24
     - killed: slot 1: decode 0 cell 0 cce 0 al 4 size 41 cinit 000001f5 desc 0 mask ffff gave 0 of its 1 records
   * - m17
     - umt_screen.sv:242
     - and_or: ``assign out_free = !rec_valid_q && rec_ready_i;``
     - datapath
     - unit screen
     - killed: 20 errors, first: job 0 (AL16, 1 records): no done_o in the cycle after the last record was accepted
   * - m18
     - umt_llr_in.sv:346
     - stuck_1: ``cce_zero_q[dec_bank_q]  <= '1;``
     - datapath
     - stream_framing, seed 24
     - killed: assertion umt_tb.dut.u_llr_in.flags_need_valid failed (1 assertion or model errors by cycle 504)
   * - m19
     - umt_out.sv:287
     - stuck_0: ``assign unissued = '0;``
     - datapath
     - ring_full, seed 25
     - killed: after the first record: ring holds 0 records, expected 1
   * - m20
     - umt_ratercv_order.sv:250
     - stuck_1: ``emit_rank_q <= '1;``
     - datapath
     - unit ratercv
     - killed: assertion umt_ratercv_tb.dut.no_extra_regs failed (1 assertion or model errors)
   * - m21
     - umt_regs_axil.sv:127
     - invert_cond: ``if (!(!ar_held_q)) begin``
     - control
     - regs_access, seed 21
     - killed: assertion umt_tb.dut.u_regs.u_axil.ar_held_stable failed (1 assertion or model errors by cycle 20)
   * - m25
     - umt_sched.sv:436
     - invert_cond: ``if (!(job_fire)) begin``
     - control
     - unit sched
     - killed: assertion umt_sched_tb.dut.dispatch_once failed (1 assertion or model errors)
   * - m27
     - umt_regs.sv:481
     - stuck_1: ``cs_shadow_d[cs_cell].duration = '1;``
     - datapath
     - regs_access, seed 21
     - killed: assertion umt_tb.dut.g_engine[0].u_engine.u_ratercv.no_extra_regs failed (1 assertion or model errors by cycle 5889)
   * - m28
     - umt_regs.sv:644
     - stuck_1: ``rd_data[14:12] = '1;``
     - datapath
     - regs_access, seed 21
     - killed: reset value: 0804 reads 00007000, expected 00000000
   * - m29
     - umt_codecfg.sv:267
     - stuck_0: ``s_suffix_q <= '0;``
     - datapath
     - unit codecfg
     - killed: assertion umt_codecfg_tb.dut.a_k_fits failed (1 assertion or model errors)
   * - m30
     - umt_sched_merge.sv:202
     - stuck_1: ``p1_addr_q <= '1;``
     - datapath
     - unit sched
     - killed: assertion umt_sched_tb.dut.u_merge.u_index_ram.waddr_in_range failed (1 assertion or model errors)
   * - m31
     - umt_codecfg.sv:430
     - stuck_1: ``limit_d = '1;``
     - datapath
     - unit codecfg
     - killed: assertion umt_codecfg_tb.dut.a_k_fits failed (1 assertion or model errors)
   * - m32
     - umt_codecfg.sv:113
     - off_by_one: ``assign code_n = (LIMIT_W + 2)'(1'b1) << n_log2_q;``
     - datapath
     - unit codecfg
     - survived, waived as equivalent by argument (eqy did not finish)
   * - m33
     - umt_nodes_pattern.sv:101
     - relation: ``for (int unsigned rank = 0; rank <= FLIP_POSITIONS; rank++) begin``
     - control
     - unit nodes
     - killed: request 0 path 0: valid 00000011, expected 00001111
   * - m34
     - umt_nodes_pattern.sv:247
     - stuck_1: ``rank_tail_q <= '1;``
     - datapath
     - unit nodes
     - killed: assertion umt_nodes_tb.dut.pat_path_order failed (1 assertion or model errors)
   * - m37
     - umt_codecfg.sv:363
     - and_or: ``next.rate0 = frozen_q[2*pos] || frozen_q[2*pos+1];``
     - control
     - unit codecfg
     - killed: 18625 mismatches
   * - m38
     - umt_regs.sv:420
     - invert_cond: ``if (!(!wr_fire)) begin``
     - control
     - regs_access, seed 21
     - killed: assertion umt_tb.dut.u_regs.armed_target_reachable failed (1 assertion or model errors by cycle 2884)
   * - m39
     - umt_codecfg.sv:124
     - relation: ``assign pass2 = (walk_q > rows);``
     - control
     - unit codecfg
     - killed: 836 mismatches
   * - m40
     - umt_llr_in.sv:92
     - stuck_0: ``beat_sob_q  <= '0;``
     - control
     - stream_framing, seed 24
     - killed: beats with no start-of-block: ERR_STATUS 000, expected 040
   * - m41
     - umt_crc.sv:64
     - invert_cond: ``if (!(start_i)) begin``
     - control
     - unit crc
     - killed: 82024 errors, first: job 0 A 25 K 49 at done: match 0000, expected 8000
   * - m42
     - umt_crc.sv:227
     - relation: ``for (int unsigned rnti = 0; rnti <= NUM_RNTI; rnti++) begin``
     - control
     - unit crc
     - survived, proved equivalent by eqy
   * - m43
     - umt_crc.sv:241
     - stuck_1: ``assign payload_o = '1;``
     - datapath
     - unit crc
     - killed: 9255 errors, first: job 0 A 128 K 152: payload of slot 0 is fffffffffffffffffffffffffffffffffff, expected 000f9432a0e401315b09d9a13718b3dbf4f
   * - m44
     - umt_crc.sv:138
     - stuck_1: ``k_kept_q   <= '1;``
     - datapath
     - unit crc
     - killed: 43325 errors, first: job 0 A 25 K 49 at done: match 0000, expected 8000
   * - m45
     - umt_sched_close.sv:151
     - stuck_1: ``abort_rec.pbch = '1;``
     - control
     - unit sched
     - killed: 545 errors, first at cycle 6103: slot 58233 record 8 (ABORT record with pbch 1, expected 0)
   * - m46
     - umt_out.sv:195
     - stuck_1: ``slot_end_rec.pbchs = '1;``
     - control
     - ring_full, seed 25
     - killed: slot 0 end counts dci 0 dtx 0 skip 0 abort 0 pbch 1023, written 0 0 0 0 0
   * - m47
     - umt_screen.sv:351
     - off_by_one: ``pending_d = pbch_q ? NUM_RNTI'(2) : pass_q;``
     - control
     - unit screen
     - killed: assertion umt_screen_tb.dut.a_pbch_lane_zero failed (1 assertion or model errors)
   * - m48
     - umt_sched_merge.sv:379
     - and_or: ``assign busy_o = p1_valid_q && p2_valid_q || p3_valid_q;``
     - control
     - unit sched
     - survived, proved equivalent by sby
   * - m49
     - umt_ratercv_scram.sv:78
     - invert_cond: ``if (!(load_i)) begin``
     - control
     - unit ratercv
     - killed: code position 20 is -2, expected 2 (mode RM_PUNCTURING): D=1 il=0 L=6 R=1 shift=0 cces=48 base16=2 first=47 AL=1 A=1
   * - m50
     - umt_sched_merge.sv:350
     - invert_cond: ``if (!(!p3_old_q.entry.rnti_mask[r])) begin``
     - control
     - unit sched
     - killed: 97 errors, first at cycle 11176: slot 58240 dispatch 2 to engine 0 (rnti owners differ)
   * - m51
     - umt_ratercv_scram.sv:35
     - stuck_1: ``m[j] = '1;``
     - datapath
     - unit ratercv
     - killed: code position 36 is 14, expected -14 (mode RM_PUNCTURING): D=1 il=0 L=6 R=1 shift=0 cces=48 base16=2 first=47 AL=1 A=1
   * - m52
     - umt_sched_dispatch.sv:144
     - stuck_0: ``list_q <= '0;``
     - datapath
     - unit sched
     - killed: assertion umt_sched_tb.dut.dispatch_listed failed (1 assertion or model errors)
   * - m53
     - umt_ratercv_scram.sv:46
     - stuck_0: ``m[j] = '0;``
     - datapath
     - unit ratercv
     - killed: code position 36 is 14, expected -14 (mode RM_PUNCTURING): D=1 il=0 L=6 R=1 shift=0 cces=48 base16=2 first=47 AL=1 A=1
   * - m54
     - umt_sched_enum.sv:317
     - and_or: ``check.entry.cce_sat_any = al_ok || sat_red[al_ok ? al : AL1][group];``
     - datapath
     - unit sched
     - killed: 635 errors, first at cycle 169: slot 58232 dispatch 2 to engine 0 (sat 1, expected 0)
   * - m55
     - umt_ratercv_scram.sv:44
     - off_by_one: ``m[j] = state_t'(2) << j;``
     - datapath
     - unit ratercv
     - killed: code position 37 is -75, expected 75 (mode RM_PUNCTURING): D=1 il=0 L=6 R=1 shift=0 cces=48 base16=2 first=47 AL=1 A=1
   * - m56
     - umt_regs_tables.sv:218
     - stuck_0: ``assign rnti_pool_o = '0;``
     - datapath
     - regs_access, seed 21
     - killed: committed tables: slot 1: 0 DCI records of RNTI ef19 at index 14, expected 1

Coverage
--------

``make coverage BUILD=<build>`` builds the top-level testbench and the unit testbenches
with Verilator's line and user coverage (``--coverage-line --coverage-user``) into
``build/<build>/cov``, apart from the plain testbench. It runs the build's tests and
the unit testbenches through the test runner with the listed seeds, judges every run
exactly as ``make test`` does and prints the same ``N passed, N failed`` line. The small
build runs its CI suite. The large build runs its CI suite together with its full list
(``dv/tests/full_large.txt``), as ``make test-full`` does, because the register, stream
and reset tests that reach some points of the test plan are not in its CI suite. A test
and seed listed in both lists runs once, so the target covers the union of the two
whichever list a test is in. The large build also builds the frames of bler_awgn_short
first, as ``make test`` does. Every run writes its own coverage file, named after its
log. ``dv/scripts/coverage.py`` takes the names of the runs to expect from the test
runner (``run_tests.sh list``), merges the files with ``verilator_coverage``, prints the
line and branch figures of every file in ``rtl/`` and of the whole RTL, and lists every
cover point of the test plan as hit, missed or unreachable. The merged database
(``merged.dat``), an lcov copy of it (``merged.info``) and the missed lines of every
file (``missed_lines.txt``) are left in the same folder.
Testbench and model code carries no line points (``dv/coverage/coverage.vlt``).

The target fails when a run fails as in ``make test``, when the line or the branch
figure of the whole RTL is below 90%, when a run leaves no coverage file (a known
failure as well, since its points would be missing), when ``verilator_coverage`` is
missing or fails, when a line of the database or of an exclusion list cannot be parsed,
when an exclusion matches no line, when a cover point of the test plan was not hit or
the database holds none, or when a point listed as unreachable was hit or does not
exist. Both parts always run, so a failing test still gives its coverage figures.

The instrumented top-level testbench ends its run from a final block of the coverage
module, which writes the coverage file and then exits without tearing the model down,
as the plain testbench does. The normal teardown can crash in Verilator 5.052 (known
issues) and would then fail a run that had passed.

CI runs ``make coverage BUILD=small`` as the small build's suite step, so the small
suite runs once, on the instrumented testbench. The large build's CI suite runs on the
plain testbench, and its coverage is measured outside CI.

Counting
~~~~~~~~

=========== ==========================================================================
Figure      Counted from the merged database
=========== ==========================================================================
line        every source line of ``rtl/`` that a line or branch point lists as part
            of its block, once over all instances and runs. A line is hit when a
            point that lists it has a nonzero count.
branch      every arm of an ``if`` (an absent ``else`` is an arm), every case item
            including ``default``, and each side of a conditional operator. Arms at
            the same place in the source are merged over instances.
cover point every bin of the covergroups, crosses included, and every cover
            property in ``dv/tb/umt_coverage.svh``, hit when its count is nonzero,
            less the unreachable points below. The cover properties in the RTL
            (``UMT_COVER``) are listed beside them as design cover points and do not
            count toward the test plan.
=========== ==========================================================================

Verilator instruments only the code that a build elaborates, so a generate branch that
the build does not build has no point and is neither counted nor missed. Toggle
coverage is not measured.

Exclusions
~~~~~~~~~~

``dv/coverage/exclusions.txt`` lists the RTL lines left out of both figures, by file
pattern and a line, a line range, a pattern or a block between two patterns, each with
its reason. The script applies it. The RTL carries no coverage pragma.

===================== =============================================================
Exclusion             Reason
===================== =============================================================
assertion blocks      the ``ifndef UMT_ASSERT_OFF`` blocks of umt_nodes, umt_pm_sort
                      and umt_scl_pe hold checker state that feeds assertions only
                      and is left out of synthesis
parameter checks      the ``UMT_ASSERT_INIT`` checks run at elaboration, and their
                      failing arm stops the simulator
sorter check flags    the request and survivor check flags of umt_pm_sort are read
                      by assertions only, and their failing arms are never taken
                      while the assertions hold
===================== =============================================================

Unreachable cover points
~~~~~~~~~~~~~~~~~~~~~~~~

``dv/coverage/unreachable_points.txt`` lists the cover points of the test plan that no
valid slot can hit, each with its reason. They are left out of the count, and the check
fails when one of them is hit. All eight are crosses of rate-matching mode and AL, whose
mode TS 38.212 clauses 5.3.1 and 5.4.1 fix for every K from 36 to 164 (A from 1
to 140 with 24 CRC bits, A below 12 padded to 12).

============================== =========================================================
Bins                           Reason
============================== =========================================================
repetition at AL1, AL2, AL4    E (108, 216, 432) is below N (at least 128, 256, 512)
shortening at AL4              every K meets 16 K <= 7 E = 3,024, so AL4 is punctured
puncturing and shortening at   E (864, 1,728) is at least 512, the largest N, so AL8
AL8 and AL16                   and AL16 are repeated
============================== =========================================================

Cover points of the test plan
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The test plan's cover points are written in ``dv/tb/umt_coverage.svh``, a module that
is bound into the top-level testbench in the coverage build only, so the plain
testbench is unchanged. Most points sample what the testbench itself sees: the records
as the AXI4 write port carries them, the slots that the sequencer issued, the verdicts
of the testbench's probe and the bus interfaces. The merge stage, the error inputs of
the status registers, the engines' code configuration and the writer's ring state are
read through hierarchical references into the block, because no port shows them. Bins
of one covergroup share a name prefix. Verilator merges the counts of cover properties
that come from one line of a generate loop, so every cover property is written on a
line of its own.

The covergroups of drawn slots take every slot that the sequencer issued with its
tables applied. Every valid descriptor gives one sample of its RNTI set size (members
whose pool entry is valid), and every (candidate, size) pair of it whose size the
specification accepts at the candidate's level (A from 1 to 140 and K no larger than E)
gives one sample of its AL, its size class and its rate-matching mode. The size classes
are A of 1 to 12, 13 to 70 and 71 to 140, the ranges that the random slot builder
weights, and the mode is the one that the reference model's ``code_params`` gives.
The pair's other checks (CCE range, alignment, RNTI set) are not applied, so a pair
that the block skips for another reason still counts.

The deadline phase is the engine stage that a slot's deadline meets. ABORT records give
the first three phases. The fourth is taken from the testbench's verdict probe, as a
verdict during which a tick arrived. A slot's decodes start at the tick that follows its
LLRs, so the only tick that can arrive during one of its verdicts is its deadline. The
stall level of a record counts the cycles in which the AXI4 write port had an address
or a data beat waiting for its ready, from the second beat of the previous record to
the second beat of this one.

=============================== ================================================= ========
Point                           Hit when                                          Small
                                                                                  build
=============================== ================================================= ========
records_cg.record_type          a DCI, DTX, SKIP, ABORT and SLOT_END record is    5 of 5
                                written (five bins)
records_cg.dci_al               a DCI record at AL1, AL2, AL4, AL8 and AL16       5 of 5
records_cg.skip_reason          a SKIP record with each reason 1 to 9             9 of 9
records_cg.merged               a SLOT_END record with MERGED 0, 1, 2 to 7 and 8  4 of 4
                                or more
drawn_pairs_cg.al, .size,       a drawn pair at each AL, of each size class and   11 of 11
.mode                           of each rate-matching mode
drawn_pairs_cg.size_x_al        a drawn pair of each size class at each AL        15 of 15
drawn_pairs_cg.mode_x_al        a drawn pair of each mode at each AL, less the    7 of 7
                                eight unreachable bins below
drawn_sets_cg.rntis             a valid descriptor whose RNTI set has 0, 1, 2 to  5 of 5
                                4, 5 to 15 and 16 members
backpressure_cg.level           a record whose stall level is 0, 1 to 3, 4 to 31  4 of 4
                                and 32 or more cycles
deadline_cg.phase               the deadline meets a decode still queued, in      4 of 4
                                setup, in decode and in its verdict
pairs_cg.size                   a pair of the first and of the second DCI size    2 of 2
                                of a descriptor enters the merge stage
cover_merge_miss, _hit          a pair opens a new decode, and a pair joins an    2 of 2
                                existing one
cover_dci_more_descriptors      a DCI record whose RNTI was also asked for by     hit
                                another descriptor's pair
cover_dci_al16_small            a DCI record at AL16 with at most 24 payload      hit
                                bits
cover_dtx_metric, _mean,        a DTX record failing the metric, mean             4 of 4
_zero, _balance                 magnitude, zero fraction and sign balance tests
cover_slot_end_plain            a SLOT_END record with decodes and no flag        hit
cover_slot_end_no_tables,       a SLOT_END record with the NO_TABLES,             6 of 6
_late_commit, _enum_budget,     LATE_COMMIT, ENUM_BUDGET, DEADLINE and
_deadline, _enum_deadline,      ENUM_DEADLINE flags, and one with an overrun
_overrun                        count
cover_error_<code>              each of the 13 error codes is raised              13 of 13
cover_mode_repetition,          a job is configured for repetition, puncturing    3 of 3
_puncturing, _shortening        and shortening
cover_stream_stall              a stream beat waits for ``tready``                hit
cover_aw_stall, cover_w_stall   the AXI4 address or data channel waits for its    2 of 2
                                ready
cover_engine_held               an engine's record waits for the writer           hit
cover_held_verdict_other_k      a verdict lasts until its engine has taken a job  hit
                                of another K at least 512 cycles before the
                                verdict ends, from the job log and the verdict
                                probe
held_cg.al                      such a verdict of a decode at AL1, AL2, AL4, AL8  5 of 5,
                                and AL16                                          later run
cover_ring_full                 records wait with no free space in the ring       hit
cover_burst_ring_end, _page_end a burst is cut at the ring end and at a 4 KB      2 of 2
                                boundary
cover_write_error               an AXI4 write response with an error              hit
cover_axil_write_error,         an AXI4-Lite write or read answered with an       2 of 2
cover_axil_read_error           error
cover_table_write_closing       a table is written while the previous slot is     hit
                                closing
cover_reset_records_in_flight,  a reset arrives with records issued but not       3 of 3
_stream_beat, _slot_closing     answered, with a stream beat offered, and while
                                a slot closes
records_cg.record_type, pbch    a PBCH record is written                          new
pbch_records_cg.result          a PBCH record decoded, CRC failed and screened    new
                                out
pbch_records_cg.skip_reason     a PBCH SKIP record with CELL_OVERLAP, CELL_MODE,  new
                                CCE_RANGE, ALIGN, CCE_MISSING, CLASS_BUDGET and
                                LIST_FULL
drawn_pbch_cg.pbch_cell         a configured PDCCH cell and a PBCH cell drawn     new
drawn_mode_cg.mode              a valid PDCCH and PBCH descriptor drawn           new
drawn_v_cg.v                    each bit 0 to 7 set in a PBCH descriptor's        new
                                V_MASK
cover_pbch_abort                an ABORT record of a PBCH decode                  new
cover_pbch_skip_pdcch_mode      a PDCCH pair skipped with CELL_MODE               new
cover_pbch_slot_end             a SLOT_END record that counts PBCH records        new
cover_pbch_empty_v_mask,        a PBCH descriptor with V_MASK 0, and a PDCCH      new
cover_pbch_pdcch_v_mask         descriptor with V_MASK bits set
=============================== ================================================= ========

The last column gives the points hit by the run under Results, 117 in all. held_cg.al
was added after that run and brings the test plan to 122 points, all hit by the later run
given there. The PBCH points marked new (28 bins and properties) bring it to 150. The
large build's run (section Large build) hit 27 of them. cover_held_verdict_other_k
and the bins AL1, AL2 and AL4 of held_cg.al are hit by held_verdict, and the bins AL8 and
AL16 only by held_verdict_high, so both tests are in the small CI suite. On the
instrumented small testbench of revision b009b41, held_verdict (seed 54) hit those three
bins and held_verdict_high (seed 55) the other two, once per round each. The three
reset points count only a reset after a clock out of reset, so the random state before
the first reset does not hit them. On an earlier revision of the instrumented small
testbench, reset_mid_traffic was run alone with seeds 1 to 17, and every seed hit the
reset point it aims at, once.

=================== ======================= ===============================================
Seeds               Aim                     Reset points hit
=================== ======================= ===============================================
3, 6, 9, 12, 15     record burst in flight  records in flight, and stream beat with seeds 9
                                            and 12
1, 4, 7, 10, 13, 16 stream beat             stream beat
2, 5, 8, 11, 14, 17 slot closing            slot closing, and records in flight with seeds
                                            8, 11, 14 and 17
=================== ======================= ===============================================

The six runs aimed at a closing slot ended with exit code 139 after their PASSED line,
in the teardown that the coverage module's final block now skips.

Results
~~~~~~~

The figures below are those of the test_small step of the clean-clone run of ``.ci/run``
on revision ebea6f9 (``make coverage BUILD=small``, section Continuous integration). It
ran the 61 tests of the small CI suite and the nine unit testbenches of
``dv/unit/units.txt``, and all 70 passed and left their coverage files.

========================================== ========================= ==========
Figure                                     Small build               Target
========================================== ========================= ==========
lines of ``rtl/``                          3,858 of 3,921 (98.4%)    90%
branches of ``rtl/``                       1,468 of 1,506 (97.5%)    90%
test plan cover points                     150 of 150 hit            all
unreachable test plan cover points         8, none hit               none hit
design cover points (``UMT_COVER``)        24 of 25 hit
runs judged                                70 passed, 0 failed       all pass
========================================== ========================= ==========

An earlier ``make coverage BUILD=small JOBS=2`` on the tree before the module splits,
the overlapping-cells check and the edge tests passed with lines 98.2%, branches 97.1%
and all 116 test plan cover points in 3,701 s at a load of 16 to 29. Of that time the
instrumented top-level testbench took 656 s to build, the unit testbenches 56 s to 973 s
each (2,179 s in all, nodes the longest), the top-level runs 835 s one after another and
the unit runs 26 s.

The points hit exactly once are ``cover_reset_slot_closing``,
``cover_pbch_skip_pdcch_mode``, the CLASS_BUDGET bin of ``pbch_records_cg.skip_reason``,
the empty bin of ``drawn_sets_cg.rntis`` and each of the five bins of ``held_cg.al``. The
design cover point that was not hit is ``read_contention`` in umt_llr_in, which needs two
engines.

This run leaves 63 lines and 38 branches not hit. The files and line counts below are
those of its report. The lines themselves were read from the annotated sources of an
earlier run and were not checked one by one against this run. A branch arm is listed
when its lines are hit elsewhere or it has none of its own (an absent ``else`` or one side
of a conditional operator).

======================= ================================================================
File                    Not hit
======================= ================================================================
umt_ratercv_scram       the Gold-sequence step functions, which only compute
                        localparams at elaboration (18 lines)
umt_engine              the arms of ``code_log2`` and ``code_mode``, which end in
                        ``return`` (8 lines); the saturating arm of the reported
                        metric and of the decode-time and verdict-time counters
umt_codecfg             the arms of ``classify`` and of the mode case in the frozen-bit
                        function, which end in ``return``; the second pre-freeze rule of
                        puncturing (E below 3N/4); the lower clamp of the code size;
                        the sub-block check function (12 lines)
umt_nodes_pattern       the arms of ``pattern_mask``, which end in ``return`` (2 lines)
umt_crc_paths           ``pattern_entry``, which only computes localparams (4 lines)
umt_scl_core            the saturation of the metric offset and of a path metric after
                        a rate-0 node (4 lines)
umt_scl_ctrl            the ``default`` arms of the state case and of the node class
                        case (4 lines)
umt_scl_pe_chan         the out-of-range arm of the lane check of the channel read,
                        which fails only for a chunk past the root's size at N = 128 or
                        256, which the controller never issues
umt_scl_pe_lanes        the arms of ``saturate``, which end in ``return`` (4 lines)
umt_sched_enum          the hold arms of the walker and of both pipeline stages, which
                        are proved unreachable
seven other files       one ``default`` arm each, of a case on a state or a register
                        word, in umt_llr_in, umt_ratercv, umt_sched_close,
                        umt_sched_dispatch, umt_screen, umt_regs_desc and
                        umt_regs_tables (7 lines)
======================= ================================================================

The overrun in the closing cycle and a CORESET DURATION of 0, missed in the earlier run,
are now hit by overrun_at_close and coreset_duration0. The arm in which a
second tick arrives in umt_sched's START cycle is hit by
deadline_in_enum. The single info-bit leaf of umt_scl_core is hit by the scl_core unit
testbench only. Such a leaf needs an info bit whose partner of higher index is frozen,
and none of the 644 valid (AL, A) codes of the specification has one (checked with the
frozen-set function of ``dv/scripts/gen_tables.py``), so no top-level decode meets it.
The hold arms of the enumeration walker are unreachable (formal chapter, section
Enumeration hold). Every other line or arm listed is
elaboration-only, a ``return`` arm that Verilator does not count, a ``default`` arm, an
arm the build's constants never select, or a saturation limit that no test reaches.
None of them is excluded.

Verilator 5.052 does not count an arm whose only statement is ``return``: in a small
module whose function returns from each case item, every item stayed at zero while the
function's results were used, so those lines are counted as missed although they run.
The counts also include the evaluation of combinational logic from the random initial
state before the first reset, so a point can be hit once by that alone.

Large build
~~~~~~~~~~~

``make coverage BUILD=large JOBS=2 TEST_SLOTS=2`` passed on a clean clone of revision
3312f7a, whose RTL is that of revision a205319 (the registered feedthroughs and the PBCH
mode) but for a design assertion of umt_llr_in, and whose tests include the aimed
deadlines of pbch_deadline and the shared PDCCH candidate of pbch_mixed. It ran the tests
of the large CI suite, those of ``dv/tests/full_large.txt`` and the nine unit
testbenches, two simulations at a time as a CI lane runs them, on an eight-core machine
shared with layout runs and ``.ci/run``. All 61 runs passed and left their coverage
files, and bler_awgn_short read the frames that the target built for it. The target took
3,011 s (50 minutes): 491 s for the instrumented top-level testbench, 586 s for the unit
testbenches, 4,234 s of top-level and unit runs two at a time, and the frames and the
report.

========================================== ========================= ==========
Figure                                     Large build               Target
========================================== ========================= ==========
lines of ``rtl/``                          3,857 of 3,921 (98.4%)    90%
branches of ``rtl/``                       1,462 of 1,506 (97.1%)    90%
test plan cover points                     150 of 150 hit            all
unreachable test plan cover points         8, none hit               none hit
design cover points (``UMT_COVER``)        23 of 25 hit
runs judged                                61 passed, 0 failed       all pass
========================================== ========================= ==========

The test plan points that the large CI suite does not reach are hit by tests of the full
list: ``cover_axil_read_error`` by regs_access (23 times), ``cover_stream_stall`` by
stream_framing and reset_mid_traffic_regs, ``cover_reset_stream_beat`` and
``cover_reset_slot_closing`` by reset_mid_traffic_regs, and ``cover_held_verdict_other_k``
and the five bins of ``held_cg.al`` by held_verdict and held_verdict_high. The points hit
exactly once are ``cover_reset_slot_closing``, ``cover_pbch_skip_pdcch_mode`` and the
CLASS_BUDGET bin of ``pbch_records_cg.skip_reason``, the last two by pbch_errors.
``cover_pbch_abort`` is hit 64 times, by the aimed deadlines of pbch_deadline. The design
cover points not hit are ``count_with_clear`` and ``error_with_clear`` in
umt_regs_status, which the small build's CI suite hits.

The run on revision a205319, before the stimulus of pbch_deadline and pbch_mixed was
fixed, gave the same line and branch counts but missed ``cover_pbch_abort``, because the
first part of pbch_deadline failed in the large build before its aimed deadline ran.

The 64 lines not hit fall in the files and groups of the small build's list above. Besides
the arms of those lines, the 44 branches not hit include the side of the row select in
umt_ram_1r1w that the build's constants never select, and the out-of-range arms of the
descriptor and candidate index checks in umt_regs_tables.

Continuous integration
----------------------

``.ci/run`` installs the apt packages and the Python environment it needs, runs
``make check-header`` and ``make lint`` for both builds, and then runs these steps in lanes that share the
machine's cores: two lanes of one job each on two cores, four lanes of two jobs from
eight cores up. A lane takes the next step in the order of the table when its step ends,
so the longest steps start first. A suite step runs as many simulations at a time as its
lane has jobs (``TEST_SLOTS``), because each simulation is single-threaded.

================ ===================================================================
Step             Command
================ ===================================================================
test_small       ``make coverage BUILD=small``, the small CI suite and the unit
                 testbenches on the instrumented testbenches, with their coverage
mutants          ``make mutants MUTANT_SET=ci``
test_large       ``make test BUILD=large``
elab_large       ``make elab BUILD=large``
formal           ``make formal-ci``
readme           ``make test BUILD=small SEED=11 TEST=blind_slot``, the README command,
                 which builds the plain small testbench
elab_small       ``make elab BUILD=small``
================ ===================================================================

The small build's suite runs only on the instrumented testbench, where its runs are
judged as ``make test`` judges them, so test_small fails on a failing test, a missing
coverage file, a failing coverage tool, a line or branch figure below 90% or a cover
point of the test plan that was not hit (section Coverage). CI also fails when the log
of test_small holds no ``coverage: passed`` line.

Suites
~~~~~~

The requirements aim CI at half an hour once every unit runs at the top level. Both builds
run the same fixed-point algorithm and the same register, stream and ring logic, and the
large build simulates several times slower than the small one, so the small build runs
every test and the large build's CI suite keeps only the tests whose outcome depends on
four engines or on the large build's sizes. These are the random and case slots, decode
time and slot throughput (the large build's targets), merging, deadlines, record order,
the ring and reset under traffic, the candidate and descriptor budgets, overlapping cells,
slot boundaries, and the short noise and accuracy runs that guard the long runs of the
large build. The tests that left a CI suite are listed in ``dv/tests/full_<build>.txt``,
and ``make test-full BUILD=<build>`` runs them together with the CI suite. blind_slot seed
11 of the small build is run by the README command.

The tests below are in the small build's CI suite and in the large build's full list. The
first eight left the large build's CI suite in revision 623d3d9, and the PBCH tests were
placed there when they joined the suites in revision 6889216.

====================== ==== ====== =========================================================
Test                   Seed CPU    Reason
====================== ==== ====== =========================================================
blind_slot             11   56 s   a second seed of the random slots, which seed 12 and the
                                   case slots still run on four engines
encoder_check          1    0 s    checks the testbench transmitter, the block is not driven
punct_sizes            3    47 s   rate recovery and frozen sets are the same in both builds
repetition_al16        4    29 s   as punct_sizes
css_uss                6    25 s   scrambling and the merge key are the same in both builds
reset_alone            8    23 s   reset with the block idle, reset_mid_traffic stays
overrun_at_close       48   42 s   ring and slot counter rules, the same in both builds
coreset_duration0      50   22 s   a CORESET register rule, the same in both builds
pbch_two_ssb           62          PBCH placement and block overwrite, the same in both
                                   builds, while pbch_basic and pbch_mixed stay
pbch_hypotheses        63          hypotheses and their merging, the same in both builds,
                                   while pbch_errors and pbch_mixed stay
====================== ==== ====== =========================================================

The CPU time is that of the large build in the measurement under Step times. The PBCH
tests joined the suites after that measurement, so they have no figure there.

``dv/unit/units.txt`` names for each unit testbench the builds whose CI suite runs it.
Only the sched, nodes and scl_core testbenches depend on the build's sizes (engines,
cells, candidates and PEs), so the large build's CI suite runs those three and the
small build runs all nine. ``make test-full`` runs every unit testbench in both builds.
The unit testbenches on rtl are compiled at ``-O0`` (``UNIT_OPT``), because their builds
take far longer than their runs. The instrumented nodes testbench of the small build,
the slowest to build, took 199 s to build and 44 s to run at ``-O0`` against 331 s and
3 s at ``-O1`` (two jobs on two cores at a load of about 14).

On revision e20f7df, which holds the ENUM_BUDGET mend of umt_sched and budget_deadline,
``make test-full BUILD=small JOBS=2`` passed all 71 runs (62 tests and nine unit
testbenches) in 1,085 s, and ``make test-full BUILD=large JOBS=2`` passed all 62 runs (53
tests and nine unit testbenches) in 3,238 s, with the frames of bler_awgn_short built
first. Both ran from an empty build folder on one clean clone, one after the other, on an
eight-core machine shared with synthesis, layout and gate-level runs.

On revision a205319, the RTL with the registered feedthroughs and the PBCH mode,
``make test-full BUILD=small JOBS=2`` passed all 69 runs (60 tests and nine unit
testbenches) in 818 s. ``make test-full BUILD=large JOBS=2`` made 61 runs (52 tests and
nine unit testbenches) in 3,426 s, and 59 passed. The other two are the known failures
pbch_mixed (seed 64) and pbch_deadline (seed 66), which failed as the known-issues list
describes, so the target passed. Both runs started from an empty build folder on a clean
clone, one after the other, on an eight-core machine shared with layout, synthesis,
mutant and accuracy runs at a load average of 9 to 13. The large run was stopped for
memory for 759 s during its testbench build, which is left out, and it built the frames
of bler_awgn_short first. The table below gives the tests of the full lists in these
runs.

===== ====================== ==== ====== ===================================================
Build Test                   Seed Wall   Decode records
===== ====================== ==== ====== ===================================================
small blind_slot             11   12 s   10 DCI, 11 SKIP, 10 of 24 sent DCIs found, every
                                         one that the reference decoded
large coreset_shapes         5    126 s  40 DCI, 32 DTX, 40 of 40 sent DCIs found
large clipped                7    14 s   5 DCI, 4 DTX, 5 of 5 sent DCIs found
large regs_access            21   5 s    1 DCI, 3 DTX, 1 of 1 sent DCIs found
large commit_races           22   25 s   12 DCI, 12 DTX, 12 of 12 sent DCIs found
large coreset_commit         23   15 s   4 DCI, 4 DTX, 4 of 4 sent DCIs found
large stream_framing         24   15 s   6 DCI, 8 DTX, 2 SKIP, 2 of 2 sent DCIs found
large overrun                27   7 s    no decode
large reset_alone_regs       28   16 s   4 DCI, 4 DTX, 4 of 4 sent DCIs found
large reset_mid_traffic_regs 29   20 s   4 DCI, 4 DTX, 2 of 2 sent DCIs found
large irq                    30   0 s    no decode
large early_close_tick       52   150 s  316 DCI, 1,178 DTX, 474 SKIP, 86 ABORT
large held_verdict           54   15 s   48 DCI, 72 DTX, 48 of 48 sent DCIs found
large held_verdict_high      55   9 s    21 DCI, 59 DTX, 21 of 21 sent DCIs found
large blind_slot             11   133 s  42 DCI, 67 SKIP, 4 merged pairs, 40 of 63 sent
                                         DCIs found, every one that the reference decoded
large encoder_check          1    0 s    no decode
large punct_sizes            3    104 s  70 DCI, 50 DTX, 2 SKIP, 70 of 70 sent DCIs found
large repetition_al16        4    50 s   13 DCI, 9 of 9 sent DCIs found
large css_uss                6    49 s   4 DCI, 4 DTX, 4 of 4 sent DCIs found
large reset_alone            8    41 s   4 DCI, 4 DTX, 4 of 4 sent DCIs found
large overrun_at_close       48   52 s   no decode
large coreset_duration0      50   28 s   20 DCI, 16 DTX, 20 of 20 sent DCIs found
large pbch_two_ssb           62   37 s   16 PBCH, 3 merged pairs, 10 of 10 sent PBCHs
                                         decoded
large pbch_hypotheses        63   32 s   24 PBCH, 16 merged pairs, 3 of 3 sent PBCHs
                                         decoded
===== ====================== ==== ====== ===================================================

The wall time is that of the simulation. The large testbench took 768 s to build and
the small one 157 s, each once before its first run. The regs_access row is from a run of
revision 4960b89, after the test gained its decode with committed tables. The test counts
as sent only the DCI whose RNTI the committed pool holds. On that revision it passed with
seeds 21, 1, 7 and 33 in both builds and with seeds 104 and 9001 in the small build, and
took 1 s in the small build.

Since revision 1af4963 the RNTI write of that decode is handshaken in the tick's cycle,
and seed 21 passed in both builds with the same records (1 s small, 3 s large), as did
seeds 1, 7 and 33. A copy of the small build's RTL was changed so that a table write in
the tick's cycle went to the copy that the tick makes active. The test failed on that copy
at the read-back of the shadow entry, the scoreboard found the decodes' jobs carrying the
rewritten RNTI where the model had the committed one, and the record came back for the
wrong RNTI. The test as it was before, with the write a few cycles after the tick, passed
on the same copy.

Every mutant needs its own testbench build at ``-O0`` with one compile job, 224 s for the
small top-level testbench and 37 s to 102 s for a unit testbench in ``make mutants`` on
the shared machine, so the whole table does not fit the time. CI runs a reduced set, the
first killed row of each unit whose test is a unit testbench (``MUTANT_SET=ci``, one row
each of ratercv, pm_sort, screen, sched, codecfg, nodes and crc). ``make mutants`` runs
the whole table outside CI.

Whole run on eight cores
~~~~~~~~~~~~~~~~~~~~~~~~

``.ci/run`` ran on a clean clone of revision ebea6f9 with an empty HOME, on an eight-core
machine that three layout runs shared at a load of about 10, and passed in 2,171 s (36
minutes). All 104 runs passed: 70 in test_small (the 61 tests of the small CI suite and
the nine unit testbenches), 33 in test_large (30 tests and three unit testbenches) and
the README command. The four lanes had two jobs each. The step times are taken from the
times of the step logs.

============================ ========== ===============================================
Step                         Wall time  Lane
============================ ========== ===============================================
python environment, header   201 s      before the lanes
check and lint
test_small                   1,657 s    first
mutants                      762 s      second, then readme and elab_small
test_large                   1,970 s    third
elab_large                   465 s      fourth, then formal
formal                       767 s      fourth
readme                       352 s      second
elab_small                   59 s       second
============================ ========== ===============================================

test_large ended last, 1,970 s after the lanes started. Its testbench took 971 s to build,
and that of test_small 565 s. The run is above the half hour at which the requirements aim
CI (known issues).

Seed soak
~~~~~~~~~

The randomized top-level tests were also run on seeds that no suite lists (101 to 121,
201 to 230 and 301 to 340), with the RTL of revision be92372. The first 82 runs of the
small build and the first 44 of the large build used the testbench of that revision, and
the rest the testbench with the firmware model's release (section Testbench). Every run
was judged as in CI.

===== ================================================= ===== ===========
Build Tests and seeds                                   Runs  Passed
===== ================================================= ===== ===========
small blind_slot (82 seeds), pbch_mixed (40),           344   343
      merge_deadline (36), pbch_deadline (36),
      reset_mid_traffic (30), deadline_mid_decode (20),
      pbch_hypotheses (14) and 30 other tests on 1 to
      8 seeds each
large blind_slot (21 seeds), pbch_mixed (12),           97    97
      merge_deadline (12), pbch_deadline (11),
      reset_mid_traffic (8) and 18 other tests on 1 to
      4 seeds each
===== ================================================= ===== ===========

The one failure was screen_settings with seed 101 in the small build, on the older
testbench. The test had read the ring with its own firmware and then released the
firmware model, which still held the read index of the last bring-up and failed the run
when it found the write index ahead with no record left. It was a fault of the testbench.
With the release in place the seed passes in both builds, as do the suite seeds of the
four tests that release the model in this way (screen_settings 44, error_codes 43,
overrun_at_close 48 and clear_meets_event 1). No run showed a difference from the model
or a fault of the design.

Step times
~~~~~~~~~~

Each step was measured alone on revision 983b0d2 from an empty build folder, with
``taskset`` on two cores and ``JOBS=2`` (``MUTANT_JOBS=2`` and ``FORMAL_JOBS=2`` for
mutants and formal), while the eight-core machine also ran two layout runs and other
builds and simulations at a load average of 13 to 17. Other processes were not kept off
the two cores, so every figure holds their share. test_small was measured with the unit
list, the unit build level and the suites of that revision, test_large in parts.

================ ================================================== ==========
Step             Target                                             Wall time
================ ================================================== ==========
lint, large      ``make lint BUILD=large``                          124 s
lint, small      ``make lint BUILD=small``                          26 s
test_small       ``make coverage BUILD=small``                      2,314 s
mutants          ``make mutants MUTANT_SET=ci``                     1,061 s
test_large       ``make test BUILD=large``, sum of its parts        2,632 s
elab_large       ``make elab BUILD=large``                          608 s
formal           ``make formal-ci``                                 292 s
readme           ``make test BUILD=small SEED=11 TEST=blind_slot``  289 s
elab_small       ``make elab BUILD=small``                          118 s
================ ================================================== ==========

test_large was measured in parts, because its simulations got only about half of a
core on the first pair of cores. The step built the frames of the short accuracy run
(67 s) and the large testbench and ran its first eight tests. It was stopped for
memory for 109 s during the build, which is left out, and the build took 1,368 s. A
second build of the large testbench on two other cores took 864 s of wall time and
809 s of CPU time. The other 25 tests ran one at a time from the testbench that the
step had built, with the arguments that ``run_tests.sh`` gives them, on single cores
of another pair. ``make unit BUILD=large`` took 55 s for sched, 96 s for nodes and
228 s for scl_core, build and run. The table gives every test of the large build's
suite as it stood, with the list it is in now. The CPU time is the one the simulator
reports.

====================== ==== ====== ====== ====
Test                   Seed Wall   CPU    List
====================== ==== ====== ====== ====
blind_slot             11   121 s  56 s   full
blind_slot             12   123 s  53 s   CI
blind_slot_cases       13   148 s  87 s   CI
encoder_check          1    0 s    0 s    full
decode_time            1    151 s  74 s   CI
punct_sizes            3    59 s   47 s   full
repetition_al16        4    41 s   29 s   full
css_uss                6    48 s   25 s   full
reset_alone            8    27 s   23 s   full
reset_mid_traffic      9    33 s   29 s   CI
ring_full              25   12 s   11 s   CI
write_error            26   3 s    3 s    CI
shared_candidate       41   18 s   16 s   CI
merge_cinit            42   6 s    5 s    CI
merge_sizes            43   7 s    6 s    CI
merge_deadline         44   6 s    5 s    CI
merge_list_full        45   48 s   40 s   CI
deadline_mid_decode    41   41 s   32 s   CI
tables_rewrite_drain   42   11 s   9 s    CI
error_codes            43   22 s   19 s   CI
skip_reasons           44   13 s   12 s   CI
list_full              45   28 s   26 s   CI
enum_budget            46   10 s   9 s    CI
deadline_in_enum       47   17 s   17 s   CI
slot_throughput        31   24 s   23 s   CI
noise_only_short       32   25 s   18 s   CI
bler_awgn_short        33   13 s   11 s   CI
ring_read_ahead        35   3 s    3 s    CI
overrun_at_close       48   48 s   42 s   full
skip_store_full        49   23 s   22 s   CI
coreset_duration0      50   23 s   22 s   full
cell_overlap           51   17 s   16 s   CI
slot_boundaries        53   17 s   16 s   CI
====================== ==== ====== ====== ====

The 25 tests that stay in the large build's CI suite took 818 s of wall time and 564 s
of CPU time, and the eight that moved 366 s and 243 s. The sum of test_large in the
step table is that of the frames, the step's build, the 25 tests and the three unit
testbenches. The six unit testbenches that left the large build's CI suite took 298 s
to build and run in test_small, so the large step saves about as much again.

test_small ran the 43 tests of the small suite and the nine unit testbenches, and all 52
passed. Coverage passed with 3,666 of 3,736 lines (98.1%) and 1,405 of 1,444 branches
(97.3%) of ``rtl/``, and 117 of 117 test plan cover points. It was stopped for memory for
about 150 s during the testbench build, which is left out. The instrumented testbench took
705 s to build, the unit testbenches 595 s (22 s to 176 s, scl_core the longest), the
top-level runs 871 s (599 s of CPU time) and the unit runs 141 s. A second build of the
instrumented testbench took 445 s of wall time and 414 s of CPU time, and a build of the
plain small testbench, as the README command makes it, 297 s and 305 s.

With the eight tests moved out, on revision e47b045, ``make test BUILD=large JOBS=2`` with
``TEST_SLOTS=2``, as a lane of the eight-core run takes it, ran on two cores at a load of
about 10 and passed all 28 runs (25 tests and three unit testbenches) in 906 s. The frames
took 53 s and the testbench build 455 s. The unit testbenches were left from the earlier
``make unit`` runs, so their builds took no time, and from an empty folder they add about
250 s.

Two-core estimate
~~~~~~~~~~~~~~~~~

On two cores each step gets one job, and a lane's time is about the CPU time of its steps,
because the builds gain little from a second job. The large testbench build took 809 s of
CPU time against 864 s of wall time with two jobs. With the CPU times above, and the wall
times where no CPU time was measured, the steps come to about 1,760 s for test_small,
1,790 s for test_large, 2,050 s for mutants (the sum of its builds and runs, which ran two
at a time), 610 s for elab_large, 580 s for formal (twice its two-job time), 330 s for
readme and 120 s for elab_small. The lanes start test_small and mutants. The first lane
then takes test_large, and the second elab_large, formal, readme and elab_small, which
gives lanes of about 3,550 s and 3,690 s. With lint before them, CI is estimated at about
64 minutes on two cores that nothing else shares. Under the load of these measurements the
steps took up to about twice their CPU time. On eight cores, with two jobs and two
simulations at a time per lane, the four lanes come to about 18 to 23 minutes each by the
two-job figures, about 26 minutes with lint. The whole run below took 62 minutes on two
cores.

Whole run on two cores
~~~~~~~~~~~~~~~~~~~~~~

``.ci/run`` ran on a clean clone of revision 0ea194f with an empty HOME, pinned to two
cores with ``taskset -c 6,7``, and passed in 3,728 s (62 minutes). All 104 runs passed:
70 in test_small, 33 in test_large and the README command. Two layout runs used the other
six cores of the machine at the same time, pinned there, so the two cores were not shared
but memory and caches were. The step times are taken from the creation and modification
times of the step logs.

============================ ========== ===============================================
Step                         Wall time  Lane
============================ ========== ===============================================
python environment, header   145 s      before the lanes
check and lint
test_small                   2,499 s    first, then elab_large, formal and readme
mutants                      742 s      second, then test_large and elab_small
test_large                   2,594 s    second
elab_large                   233 s      first
formal                       528 s      first
readme                       323 s      first
elab_small                   52 s       second
============================ ========== ===============================================

The first lane ended last, 3,583 s after the lanes started. The run is within the
120 minutes that the CI service allows a two-core machine and twice the half hour at which
the requirements aim CI (known issues). The earlier run on revision c598932, with 82 runs,
took 2,726 s under the same pinning.

On revision 6d564d0, whose code differs from that of 0ea194f only in the layout and
synthesis summaries and in the make rule that takes the reset level from the layout
summary, ``.ci/run`` ran on a clean clone pinned to four cores (``taskset -c 4-7``) while a
layout run used the other four, and passed all 104 runs in 1,878 s (31 minutes).
On revision a3e9a7e, whose code differs from that of 6d564d0 only in the layout summary,
it passed all 104 runs in 1,601 s (27 minutes) under the same pinning beside a layout run.
On revision 808b5b7, whose code differs from that of a3e9a7e only in the layout summary,
the unit list and a macro placement script of the layout, it passed all 104 runs in
3,114 s (52 minutes) under the same pinning beside a layout run, on a machine on which a
layout run of umt_psum_group took 2.2 times as long as on the machine of the earlier
runs.

Simulation speed
----------------

decode_time simulates its isolated cases and then the throughput slot, so its CPU time
gives the speed of the top-level testbench on a full load of decodes.

===== ======== ======== ================ ============================================
Build Cycles   CPU time Cycles per CPU s Run
===== ======== ======== ================ ============================================
large 361,494  159.2 s  2,270            ``make test BUILD=large`` (decode_time in the
                                         CI suite), in the clean-clone CI run on the
                                         revision before the held_verdict test, beside
                                         synthesis and layout runs
small 360,920  20.1 s   17,950           ``make test BUILD=small TEST=decode_time`` at
                                         a load of about 8, on an earlier tree
===== ======== ======== ================ ============================================

``SIM_OPT=-O2`` rebuilds the testbench with the model at ``-O2``, which triples its
compile time and simulates about a quarter faster, so it pays for the long accuracy runs
only.
