Decode engine
=============

An engine (umt_engine) is a three-stage pipeline that holds up to three decodes at once.
The setup stage gathers the candidate's LLRs and builds the code tables, the decode stage
runs the SCL core, and the verdict stage checks the CRC, screens the result and writes
records. Each stage keeps its own copy of everything it reads, so a stage can take a new
job as soon as the one ahead has taken its previous job.

Stages
------

============ =========================================== ===================================
Stage        Units                                       State held
============ =========================================== ===================================
Setup        umt_ratercv, umt_codecfg                    job, y buffer, quality sums, code
                                                         tables of umt_codecfg
Decode       umt_scl_core                                job, quality sums, K, log2 N,
                                                         frozen set, node class tree
Verdict      umt_crc, umt_screen, record FIFO (4 deep)   job and quality sums, and umt_crc
                                                         samples the survivors at its start
============ =========================================== ===================================

A job is accepted when ``job_valid_i`` and ``job_ready_o`` are both high. ``job_ready_o``
is high while the setup stage is empty, rate recovery is idle (no transfer in progress)
and umt_codecfg is idle. The accepted job starts
umt_ratercv and umt_codecfg in the same cycle.

The setup stage is complete when rate recovery has accumulated every REG and umt_codecfg
has raised its done pulse. The job then moves to the decode stage in the first cycle in
which that stage is empty and the core is idle. The move copies the code tables into the
decode stage and starts the transfer of the y buffer into the core's channel bank, one
sub-block per cycle. The core is started in the cycle after the 32nd channel write. The
setup stage accepts a new job once the transfer has ended.

When the core raises ``done_o`` and the verdict stage is free, the job moves to the
verdict stage. umt_crc samples the survivors' bits and reported metrics (offset plus path
metric, saturated to 20 bits) in that cycle, and umt_screen starts when umt_crc is done.
Records go through the record FIFO to ``rec_o``. A full FIFO stalls the screen, then the
decode stage (which cannot hand over its result) and then the setup stage, so no record
is dropped.

Rate recovery needs N and the rate-matching mode when it starts, before umt_codecfg has
them. The engine derives both from the AL and A (N is 128 at AL1, 256 at AL2 and 512
otherwise), and an assertion checks them against umt_codecfg's results.

A PBCH job has its mode bit set and carries its hypothesis v. The scheduler gives it
AL8, A = 32 and an empty RNTI mask, which an assertion checks at the job port, so rate
recovery and umt_codecfg treat it as a DCI job of A = 32 at AL8 (K = 56, E = 864,
N = 512, repetition). The mode bit changes the REG order and the scrambling start in
rate recovery and the CRC and the record in the verdict stage. A PDCCH job must carry
v = 0. The candidate's
all-zero and saturated CCE flags are taken from the job (``cce_zero_any``,
``cce_sat_any``), so the bank flag inputs ``cce_zero_i`` and ``cce_sat_i`` are not used.

Reports
-------

============== =============================================================================
Lane           Raised
============== =============================================================================
0, verdict     In the cycle after the decode's last record entered the record FIFO, or
               when the screen finishes without a record. Lane 0 never reports an abort.
1, setup       One cycle after the abort cycle when the setup stage held a job, or accepted
               one in the abort cycle
2, decode      One cycle after the abort cycle when the decode stage held a job
============== =============================================================================

Every slot tick aborts the engine's setup and decode jobs. The engine takes the block's
``slot_tick_i`` at its ``tick_i`` port and registers it itself, so the abort cycle is
the tick's cycle, in which the scheduler sees the tick from the block's port register.
The register is kept in each engine, rather than one shared by every engine, so that the
abort reaches the stages of each engine from a register of its own. The decode stage's
data registers load without regard to the abort (a load in the abort cycle leaves the
stage empty and is never used), so the abort does not gate their enable.

An abort empties the setup and decode stages at once, stops rate recovery (including a
transfer in progress) and aborts the core. The verdict stage is not affected and its job
finishes. A job that would have moved between stages in the abort cycle stays where it
was and is reported from there. umt_codecfg returns to idle at once. Rate recovery keeps
the number of bank reads still outstanding at the abort and drops that many returns.
Because the bank latency is fixed, they arrive ahead of every read of a later job, so
``job_ready_o`` is high again in the cycle after the abort.

Rate recovery
-------------

umt_ratercv works in three phases: REG order, gather and transfer.

The REG order generator (umt_ratercv_order) lists the candidate's REG bundles in
increasing interleaved position. It first divides, by restoring division at one bit per
cycle for ten cycles, the candidate's first cell bundle index x0 and the cell's bundle
count by the interleaver size R, and the shift index by the bundle count. It then steps
x from x0 over the candidate's 6 AL / L bundles with an incremental (r, c) pair and forms
f(x) = (r C + c + shift) mod (N_REG / L) with one conditional subtraction per bundle. A
counting rank follows, one bundle per cycle over three pipeline stages, in which each
bundle's position is compared with all others (48 comparators). A non-interleaved
CORESET uses the same path with R = 1 and shift 0, which gives f(x) = x. The bundles are
then read symbol by symbol in rank order, and within a bundle the REGs of that symbol are
read in increasing RB (REG offsets s, s + D and so on below L). The bank address is
6 x global CCE of the candidate + L x bundle + REG offset.

A PBCH job is read in bank order, its 48 REGs from 6 x global first CCE upwards. The
order generator takes it as a one-symbol, non-interleaved candidate of AL8 whatever the
cell's mapping fields hold, so the rank is the identity and the reads run through the
same path.

The gather phase descrambles, sums and accumulates each returned REG in a four-stage
pipeline. The Gold sequence is kept as the two 31-bit LFSR states. They start at index
1600 + 864 v, with v = 0 for every PDCCH job. The cycle after the start, x1 is loaded
with its state at that index (gold_x1_start) and x2 with c_init multiplied by the matrix
that advances x2 from index 0 to it (gold_x2_advance), both looked up by v in
umt_tables_pkg. The job's c_init and v are registered first so that the matrix select
stays off the job port. Every REG advances both states by 18 steps with constant
matrices, which are computed by constant functions at elaboration, and the 18
scrambling bits are the low state bits XORed.

The y buffer holds 512 entries of 10 bits in 32 banks of 16 flops, banked by the low five
index bits. A REG writes 18 consecutive circular-buffer positions, which always fall in 18
different banks. The REG's lanes are rotated onto the banks by the position's low bits,
and each bank does a read-modify-write on its row in the next cycle. A lane overwrites its
entry on the first visit (k < N) and adds to it afterwards, so the buffer needs no
clearing. Punctured and shortened positions are never written. They are filled as 0 and
+127 when the buffer is read out.

The transfer reads one sub-block (N/32 entries, one row of N/32 banks) per cycle,
saturates it to +-127, fills the punctured or shortened positions and writes it at code
position P(i) N/32, where P is the sub-block interleaver pattern.

Timing
------

========================================== ============================================
Step                                       Cycles
========================================== ============================================
REG order, from start to the first read    about 2 x 6 AL / L + 17
REG reads                                  6 AL, one per grant
Gather pipeline after the last read        REG_RD_LAT + 4
Code tables (umt_codecfg, in parallel)     33, 49 or 81 for N = 128, 256, 512
Transfer, from the move to the first write 4
Channel writes                             32, then the core starts
========================================== ============================================

Decode time
-----------

The engine measures every decode from its first channel write to its verdict report.
``decode_cycles_q`` (16 bits, saturating) holds the number of cycles from the cycle of
the first channel write to the cycle in which the verdict report is raised, and
``decode_cycles_valid_q`` pulses one cycle after that report. Both are internal signals of
umt_engine that the testbench reads through the hierarchy, at
``umt_top.g_engine[e].u_engine`` for engine e. An assertion checks that every
measured time is longer than the 32-cycle transfer.

Verification
------------

The rate recovery testbench (``umt_ratercv_tb``, unit ``ratercv``) drives umt_ratercv
with a bank model that grants reads after random delays and returns data REG_RD_LAT
cycles after the grant. Its expected values come from a reference written in the
testbench from the algorithm and interface chapters: the REGs of each CCE from the TS
38.211 bundle mapping, sorted by symbol and RB, the Gold sequence by direct LFSR
recursion, and the rate-recovery and sub-block deinterleaving formulas. It checks the
order of the bank reads, the four quality sums and every channel LLR with its write
count. The directed part covers 1, 2 and 3-symbol CORESETs, non-interleaved and
interleaved with every allowed L and R = 2, 3, 6, at every AL, with payload sizes on both
sides of K/E = 7/16 at AL1 (A = 23, 24) and AL2 (A = 70, 71). The random part adds random
shapes, shifts, bank contents (random, small with zeros, fully saturated and near
saturation) and aborts during the gather and the transfer, each followed by a checked job.

PBCH jobs are checked against the same testbench reference, which reads the eight CCEs
in bank order and runs the Gold sequence LFSRs from index 0 through the offset of
1600 + 864 v. The directed part runs every v with N_ID 0, 1007 and a random one, on
cells of 8 and 16 CCEs at the bank's end and elsewhere. Every other random job is a
PBCH job with random v, N_ID (a quarter of them a full 31-bit value) and random mapping
fields, which must be ignored. ``make unit UNIT=ratercv BUILD=small`` checked 609 jobs,
224 of them PBCH jobs.
