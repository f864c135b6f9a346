Verification
============

The block is verified against one transaction-level reference model, written from the
decoding algorithm chapter and the interface specification by engineers who did not read
the RTL. The class-based top-level testbench drives the real ports, plays firmware, and
compares every record with the model bit for bit and every DCI payload with the payload
that was encoded. The hardest units also have testbenches of their own: the SCL core at
engine level, the path-metric sorter and node units, rate recovery, code configuration
and the scheduler. A FIFO and arbiter testbench covers the library. Formal proofs of the
sorter and scheduler are described in their own chapter.

Every test prints one line, ``TEST <name> PASSED`` or ``TEST <name> FAILED: <reason>``.
``make test BUILD=<build>`` runs the suite of the build (``dv/tests/suite_<build>.txt``
and the unit testbenches of ``dv/unit/units.txt``) and ends with the line
``N passed, N failed``. Tests listed in ``dv/tests/known_failures.txt`` still run, and
their failures are counted apart. Each of them stands in the known-issues list.

All simulations start from a random state (``+verilator+rand+reset+2``) with assertions
on, and a cycle watchdog fails a test that stops making progress.

A protocol or response error seen by a driver or monitor (the AXI4 write port monitor,
an AXI4-Lite access that must succeed, a refused CORESET commit, a slot counter that
differs from the ticks) is written to the error log, and the watchdog process ends the
run at the next clock with that message as the reason of the FAILED line. A design
assertion stops the simulator itself, so that run has no TEST line.
``run_tests.sh`` counts a run without exactly one TEST line, or with a nonzero exit code,
as failed, and gives the first error line of its log as the reason.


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
crc_syndrome      the block c in natural order and its 24-bit syndrome
rnti_decide       the winning path of every matching RNTI of a mask
screen            fail bits, reliability figure and saturated fraction
================= ======================================================================

After each decode the model also holds the number of visits per node class and the
number of selections, which give the node-visit count of the budget. For N = 512 and
K = 164 it finds 10 or 11 rate-1 nodes, 11 or 12 SPC nodes and 11 or 12 repetition
nodes at AL4, AL8 and AL16.

Slot prediction
~~~~~~~~~~~~~~~

``umt_model::predict`` builds the decode bank from the cells' streamed LLRs, walks the
descriptors in the scheduler's order, validates each (candidate, size) pair in the
interface specification's check order, merges pairs with the same cell, first CCE, AL,
size and scrambling init, and decodes every unique decode. The result is a
``umt_model_slot`` holding the SKIP records in enumeration order, the unique decodes
with their DCI and DTX records, and the pair count and flags. Sequence numbers are left
at 0 because the writer assigns them.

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
number differs, which is how firmware sees the gap.

Every record then goes to two checkers.

============================ =============================================================
Checker                      Checks
============================ =============================================================
umt_order_checker            consecutive sequence numbers from 0 after reset, slot order,
                             engine records before SKIP before ABORT before SLOT_END, and
                             SLOT_END counts and DEADLINE flag against the records written
umt_scoreboard               SKIP records in order and bit-exact, every DCI and DTX record
                             bit-exact against the model in any order among decodes, each
                             decode giving either all its verdict records or one ABORT,
                             the SLOT_END record, and every DCI payload that names a
                             transmitted DCI against the transmitted payload
============================ =============================================================

Each slot is closed by its SLOT_END record. A test fails when a slot that was issued
never closes.

Tests
~~~~~

Tests are selected with ``+UMT_TEST``, take their seed from ``+UMT_SEED`` and read the
case files from ``+UMT_CASES``. Each prints one line, ``TEST <name> PASSED`` or
``TEST <name> FAILED: <reason>``. The tests below are in ``umt_tests``, and a name that
it does not know is passed to ``umt_dir_tests`` and then to ``umt_acc_tests``.

=================== ======================================================================
Test                Stimulus
=================== ======================================================================
blind_slot_random   four random slots from ``umt_rand_slot_builder`` (see Random slots),
                    with AXI4 backpressure, response latency and firmware pace redrawn
                    for every slot and a random ring size. Every DCI sent at 12 dB or
                    more on CCEs that are neither all zero nor saturated must be
                    reported with its payload
blind_slot          the build's blind_slot cases, two slots that mix a case's DCIs with
                    fresh noise and extra descriptors, and one noise-only slot, with
                    random AXI4 backpressure, response latency, ring size and firmware
                    delays
encoder_check       the testbench transmitter against ``encoder_vectors.txt``: the
                    scrambled bits of every valid (A, AL) and the REG order of every
                    candidate of 16 CORESET shapes. The block is not driven
decode_time         the decode_time cases (A = 140 at AL4, AL8 and AL16, N = 512). Every
                    time reported by the engines' probe is printed and must be within
                    1,400 cycles (large) or 1,700 cycles (small)
punct_sizes         AL1, AL2 and AL4 sizes across the puncturing pre-freeze ranges and on
                    both sides of K/E = 7/16
repetition_al16     AL16 with A = 1 to 13
coreset_shapes      two and three-symbol and interleaved CORESETs
css_uss             CSS and USS descriptors on the same CCEs and size with different
                    scrambling init
clipped             DCIs at 25 dB whose LLRs saturate
reset_alone         a slot, a reset with the block idle, a read and a write in the first
                    cycle after the reset ends, register values after reset, then a
                    slot that must match the model again
reset_mid_traffic   a reset while one slot streams and the previous one decodes and
                    writes records under backpressure, first-cycle accesses, then a
                    clean slot. The slot sequence is cancelled, not killed, and the
                    transfer it has in flight is cut by the reset
=================== ======================================================================

The decode-time probe is read from ``decode_cycles_q`` and ``decode_cycles_valid_q`` of
each engine instance, at the hierarchy given by the ``UMT_ENGINE_PATH`` macro of the
testbench.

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
decodes, and blind_slot_random fails when a clean DCI is not reported. This keeps a broken
transmitter from passing on noise alone. Every other expectation comes from the model.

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
sequence and interleaver pattern. A self test runs before every invocation. It checks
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
``gen_vectors.py cases``                               every case file listed below
``gen_vectors.py bler``                                one BLER summary per Es/N0 point
``gen_vectors.py bler --frames-only --frames-dir DIR`` BLER frame files in DIR, checked
                                                       against the committed summaries
``gen_vectors.py encoder``                             ``encoder_vectors.txt`` for encoder_check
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
                   all zero. Es/N0 is drawn per cell from 1 to 6 dB. Seeds 11 to 13
                   (large) and 111 to 113 (small)
decode_time        one DCI of A = 140 at AL4, AL8 and AL16 (N = 512), 4 dB
punct_al1          AL1 with A = 14 to 25, across the puncturing range 15 to 23 and
                   into shortening, 8 dB
punct_al2          AL2 with A = 38 to 71, across the puncturing range 39 to 70, 6 dB,
                   split into several slots where the build's tables require
punct_al4          AL4 with A = 60, 100, 139 and 140, 4 dB
repetition_al16    AL16 with A = 1, 5, 11, 12 and 13, -4 dB
coreset_shape0-7   five DCIs (AL16 to AL1) in CORESETs of 2 and 3 symbols, and
                   interleaved with (L, R) of (2, 2), (6, 3), (2, 6), (3, 2), (6, 2)
                   and (6, 3) over 1 to 3 symbols with various shifts, 6 dB
css_uss_css        CSS and USS descriptors on the same CCEs and size with different
                   c_init, DCIs sent with the CSS c_init
css_uss_uss        as above, DCIs sent with the USS c_init
clipped            DCIs at 25 dB, where nearly every LLR saturates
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
Es/N0 steps of 0.5 dB that bracket each 1% point. The frame files are not committed.
``--frames-only`` regenerates them, one multi-case file per point and AL in which every
case fills one cell with AL-aligned candidates of one descriptor, and fails when a
digest differs from the summary.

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
umt_slot_seq          ``configure``, ``start(first)``, ``run_slot(txn, next)``,
                      ``run(slots)``, and the steps ``write_coresets``,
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
after its verdict, so it was not kept.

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
                       and a write of one register accepted in the same cycle, an access
                       in the first cycle after reset
commit_races           late and early commits, a commit for a slot with pending tables, a
                       table write and a second commit while armed, commits refused at
                       once with the tables still writable, a commit accepted before, in
                       and after the tick's cycle, slots with no tables and with a refused
                       commit, the RNTI pool rewritten while the previous slot drains under
                       output stall
coreset_commit         CORESET shadow written without a commit, refused CORESET commits,
                       writes and a second commit while armed, the set applied at the tick
                       of the named slot and not before, a tick between two CORESET writes
stream_framing         beats with no start-of-block, a start-of-block inside an open block,
                       a block past the CCE count, blocks for an unconfigured cell and (small
                       build) a cell index at or above NUM_CELLS, a block open at a tick, a
                       block whose first beat is accepted in the tick's cycle, disable in
                       mid-block and a block in the first cycle after enable, all-zero and
                       saturated CCEs with -128 inputs, each with ERR_STATUS and ERR_FIRST
ring_full              rings of 2 and 4 records placed across a 4 KB boundary, slow write
                       responses and slow firmware, RING_WR_IDX, RING_ISSUE_IDX and the wrap
                       bit at empty and full, the fill interrupt bit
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

Accuracy and false-alarm tests
------------------------------

Two long tests measure the specification's accuracy and false-alarm targets. They run
the whole block with the scoreboard on, so every record they count has also been
compared bit for bit with the reference model. They are not part of the CI suite.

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
them makes the test fail with a reason that names it, so a shortened run never passes.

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

Results
~~~~~~~

Neither test has yet been run in full through the block. The block simulates at about
1,100 cycles per second in the large build, so noise_only (129 slots, about 9.4 million
cycles) needs about 2.5 hours and bler_awgn (777 frame slots and 21 drains, about 58
million cycles) about 15 hours. Both need a longer ``TEST_TIMEOUT`` and
``+UMT_MAX_CYCLES`` than the defaults.

The full counts have been run through the reference model alone (``+UMT_MODEL_ONLY``,
seed 1). These figures are the fixed-point algorithm's, and the block matches them only
where the scoreboard has compared it.

============ ========= ============== ============== ===========
Level        A         1% point       reference      difference
============ ========= ============== ============== ===========
AL2          40        -0.92 dB       -0.88 dB       -0.04 dB
AL4          60        -2.97 dB       -3.02 dB       +0.05 dB
AL8          100       -4.29 dB       -4.28 dB       -0.02 dB
============ ========= ============== ============== ===========

noise_only through the model planned 20,061 decodes in 129 slots. None gave a DCI and
none had a CRC match for any of the 16 RNTIs.

Shortened runs through the block in the large build, seed 1, agreed with the model on
every record: noise_only with 601 decodes (5 slots, 7 minutes) gave 601 DTX records and
no false DCI, and bler_awgn at -3 dB with 64 frames per level (5 slots, 6 minutes) gave
3 frame errors at AL4 and none at AL8. Both runs also reported a ready or valid output
that was not low in reset at cycle 0.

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
edge, as the register block and llr_in do. The descriptor and candidate tables answer
``desc_idx_o`` and ``cand_idx_o`` in the same cycle and read 0 past the build's table
size. Each slot takes one of these table shapes:

=========== ==================================================================
Shape       Content
=========== ==================================================================
normal      random descriptors with pairs of every SKIP reason, one or two sizes
dense       clean pairs, more valid pairs than NUM_DECODES (LIST_FULL)
budget      three descriptors spanning the candidate table (ENUM_BUDGET)
class       one cell with more than eight (size, c_init) classes (CLASS_BUDGET)
empty       no tables applied for the slot (NO_TABLES)
none        tables applied, every descriptor invalid
light       a few short descriptors, so the slot can close early
=========== ==================================================================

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
budget per cell, the decode list and the pair count under the budget. Decode indices
are given in creation order. Every created decode is owned by its descriptor for every
RNTI, with no multi flags. Dispatch order is AL16 down to AL1, in creation order within
a level.

===================== =============================================================
Check                 Rule
===================== =============================================================
Dispatch              one engine at a time, the lowest-numbered ready one, never in
                      a tick's cycle, never before the slot's pairs can have been
                      enumerated, and no engine left ready for 64 cycles while
                      decodes wait
Job                   every field of job_t, the pool values and CORESET of the
                      slot, the screen settings of the dispatch cycle
Slot parity           the same for all jobs of a slot, never that of another slot
                      with reports outstanding
abort_o               high exactly in the tick's cycles
Records               per slot in slot order: SKIP records in enumeration order,
                      ABORT records in decode index order with the stage the engine
                      reported (QUEUED when never dispatched), then SLOT_END with
                      every count and flag, and DCI count, DTX count and sequence 0
Closing               no closing record of a slot before its deadline or its last
                      verdict, and never before all its dispatched decodes reported
Overrun               at a tick with ``enable_i`` high, when ``cur_slot_o`` names a
                      slot other than the one reaching its deadline, then
                      ``overrun_o`` and ERR_OVERRUN pulse within two cycles and the
                      named slot's SLOT_END counts it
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
stages, list-full and budget slots, SKIP records per reason). It ends with
``TEST sched PASSED`` or ``TEST sched FAILED: <first failure>``. ``+UMT_TRACE`` prints
ticks, jobs, reports, records and ``cur_slot_o`` changes. ``+UMT_NO_CLASS_BUDGET``
drops the class budget from the expectation. It is for diagnosis only and is not used
by the suite.
