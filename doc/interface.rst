Interface specification
=======================

Umtata-SCL has one clock, ``clk_i``, shared with the demodulator's stream, and one
active-low asynchronous reset, ``rst_ni``. Because there is one clock domain,
``rst_ni`` resets the whole block. While it is low every register and table returns
to its reset value, every ready and valid output is low and no port accepts a
transfer. The first transfer can be accepted in the first cycle in which ``rst_ni``
is sampled high. Deassertion must be synchronous to ``clk_i``. ``rst_ni`` is also the
ARESETn of the AXI4-Lite and AXI4 interfaces, so their peers must be reset with the
block. The stream source need not be, because beats are discarded up to the next
start-of-block after reset.

Ports
-----

=========================== ===== ======= ===============================================
Port                        Dir   Width   Description
=========================== ===== ======= ===============================================
clk_i                       in    1       Clock, 575 MHz
rst_ni                      in    1       Asynchronous reset, active low
slot_tick_i                 in    1       One-cycle pulse at each slot boundary
irq_o                       out   1       Level interrupt
s_axil_awvalid_i            in    1       AXI4-Lite write address valid
s_axil_awready_o            out   1
s_axil_awaddr_i             in    16      Byte address
s_axil_awprot_i             in    3       Ignored
s_axil_wvalid_i             in    1
s_axil_wready_o             out   1
s_axil_wdata_i              in    32
s_axil_wstrb_i              in    4       Must be all ones, otherwise SLVERR
s_axil_bvalid_o             out   1
s_axil_bready_i             in    1
s_axil_bresp_o              out   2       OKAY or SLVERR
s_axil_arvalid_i            in    1
s_axil_arready_o            out   1
s_axil_araddr_i             in    16
s_axil_arprot_i             in    3       Ignored
s_axil_rvalid_o             out   1
s_axil_rready_i             in    1
s_axil_rdata_o              out   32
s_axil_rresp_o              out   2       OKAY or SLVERR
s_axis_tvalid_i             in    1       LLR stream
s_axis_tready_o             out   1       High whenever enabled and out of reset
s_axis_tdata_i              in    128     Sixteen signed 8-bit LLRs, lane i in bits 8i+7:8i
s_axis_tuser_i              in    4       Bit 0 start-of-block, bits 3:1 cell index
s_axis_tlast_i              in    1       Last beat of a block
m_axi_awvalid_o             out   1       Record writer
m_axi_awready_i             in    1
m_axi_awid_o                out   1       Always 0
m_axi_awaddr_o              out   40
m_axi_awlen_o               out   8       2 x records - 1
m_axi_awsize_o              out   3       Always 4 (16 bytes)
m_axi_awburst_o             out   2       Always INCR
m_axi_awcache_o             out   4       Always 0011
m_axi_awprot_o              out   3       Always 000
m_axi_wvalid_o              out   1
m_axi_wready_i              in    1
m_axi_wdata_o               out   128
m_axi_wstrb_o               out   16      Always all ones
m_axi_wlast_o               out   1
m_axi_bvalid_i              in    1
m_axi_bready_o              out   1
m_axi_bid_i                 in    1       Ignored
m_axi_bresp_i               in    2       OKAY or EXOKAY count as success
=========================== ===== ======= ===============================================

Slot timing
-----------

``slot_tick_i`` marks the slot boundaries. The hardware slot counter (register SLOT)
numbers the slot whose LLRs are arriving. The LLRs of slot n arrive between tick n and
tick n+1 and fill one bank. At tick n+1 the counter becomes n+1, the filled bank becomes
the decode bank of slot n, and slot n is decoded with the tables committed for it. Its
deadline is tick n+2, where decodes that have not reached the verdict are aborted and
the slot is closed. Records carry the slot number n.

``slot_tick_i`` is registered at the port, so a tick acts in the cycle after the one in
which ``slot_tick_i`` is high. That cycle is the tick's cycle in this chapter, and every
effect of a tick (counter, banks, table roles, CORESET working set, aborts and the start
of the next slot) is visible from the cycle after it. The stream port is registered in the
same way, so beats keep their place relative to ``slot_tick_i``.

With ``slot_tick_i`` high in cycle t, the tick's cycle is t + 1 and:

============================================ ===========================================
Event                                        Belongs to
============================================ ===========================================
Register write with handshakes in t or       the state before the tick, and the tick
earlier                                      sees it
Register write with handshakes in t + 1      the state after the tick: it is judged
                                             against the new counter value and an
                                             accepted commit takes effect at the next
                                             tick
Read of SLOT, COMMIT, CORESET_COMMIT or      the values before the tick
TABLE_STATUS with handshake in t + 1 or
earlier
The same reads with handshake in t + 2 or    the values after the tick
later
Stream beat accepted in t - 1 or earlier     the old slot
Stream beat accepted in t or later           the new slot
============================================ ===========================================

A register write takes effect in the cycle of its AW and W handshakes. A read and a
write accepted in one cycle return the old value to the read, as elsewhere.

Tables and commits
------------------

Firmware writes the search-space tables (descriptors, candidates, RNTI pool, RNTI sets)
into a shadow copy and then writes COMMIT with the number of the slot they are for. The
block holds three copies: the shadow, a pending copy and the active copy that the
scheduler reads. With counter value S, a commit is accepted when it names:

* slot S + 1 (the early case). At the next tick the shadow becomes the pending copy for
  slot S + 1, and at the tick after that the pending copy becomes active for decoding
  slot S + 1.
* slot S, provided no tables are pending for slot S (the late case). At the next tick the
  shadow becomes active for decoding slot S.

Any other slot number, a commit for a slot that already has pending tables, and a commit
while another one is armed are refused with SLVERR and set the LATE_COMMIT error. A
refused commit arms nothing, and a commit already armed stays armed. After a refused
late commit the tables therefore stay writable. While a commit is
armed, writes to the table windows are refused with SLVERR and set TABLE_WR_ARMED. A
slot with neither pending tables nor an armed late commit is decoded with no
descriptors, and its SLOT_END record has the NO_TABLES flag. The SLOT_END record of the
slot named by the most recent refused commit gets the LATE_COMMIT flag when it is queued
after the refusal.

After a commit is applied the shadow copy holds stale contents, so firmware writes the
complete tables for every slot.

The CORESET registers have their own shadow and their own commit (CORESET_COMMIT, with
the first slot number whose LLRs use the new settings). A CORESET commit is accepted when
the named slot T is after the counter value S (T - S modulo 2^16 between 1 and 2^15 - 1).
At the tick where the counter becomes T the complete shadow set is copied into the
working set, which is used for the LLRs of slot T and later. While a CORESET commit is
armed, CORESET register writes and a second CORESET commit are refused with SLVERR and
set CORESET_WR_ARMED or CORESET_COMMIT. A refused CORESET commit sets CORESET_COMMIT,
arms nothing and leaves an armed CORESET commit armed. The working set at reset has every cell unconfigured.

Register map
------------

Every register is 32 bits wide. Unlisted bits read 0 and are ignored on write. An
unmapped address returns SLVERR, and a read of it returns 0. A write with WSTRB other than
all ones returns SLVERR and changes nothing. A write to a read-only register is ignored
and returns OKAY. A read and a write of one register accepted in the same cycle return
the old value to the read. When a W1C write or a counter clear meets a hardware event
on the same bit in the same cycle, the event wins: the bit stays set, or the count
becomes 1. The AXI4-Lite slave accepts one read and one write at a time, and takes a
request the cycle after its valid signals are seen, so the first access after reset is
accepted in the second cycle. BVALID is asserted in the cycle after the AW and W
handshakes, and RVALID in the second cycle after the AR handshake.

=========== ================= ====== ======================================================
Offset      Name              Access Fields
=========== ================= ====== ======================================================
0x000       ID                RO     0x554D5401
0x004       BUILD             RO     [2:0] engines, [7:4] cells/2, [15:8] PEs per path,
                                     [23:16] descriptors, [31:24] candidates/4
0x008       CTRL              RW     [0] ENABLE, [1] DTX_EN
0x00C       SLOT              RO     [15:0] slot counter
0x010       COMMIT            RW     write [15:0] target slot; read [31] armed,
                                     [15:0] target
0x014       CORESET_COMMIT    RW     write [15:0] first slot; read [31] armed, [15:0] slot
0x018       TABLE_STATUS      RO     [0] commit armed, [1] pending valid, [2] CORESET commit
                                     armed, [3] active valid (the last tick applied pending
                                     tables or a late commit), [4] busy, [31:16] pending slot
0x020       ERR_STATUS        W1C    one sticky bit per error, see Errors
0x024       ERR_FIRST         RO     [3:0] first error code, [8] valid, [31:16] slot
0x028       ABORT_COUNT       RW     [15:0] ABORT records queued, saturating, any write
                                     clears
0x02C       OVERRUN_COUNT     RW     [15:0] overrun slots, saturating, any write clears
0x030       IRQ_STATUS        W1C    [0] SLOT_END written (sticky), [1] ring fill at or above
                                     RING_IRQ_FILL (level), [2] any error (level)
0x034       IRQ_ENABLE        RW     [2:0] enables of IRQ_STATUS
0x040       SCREEN_THRESH     RW     [11:0] THRESH, reset 48
0x044       SCREEN_QUALITY    RW     [7:0] MIN_MEAN (reset 8), [15:8] ZERO_MAX (reset 64),
                                     [23:16] BAL_BAND (reset 128)
0x050       RING_BASE_LO      RW     [31:5] base address bits 31:5
0x054       RING_BASE_HI      RW     [7:0] base address bits 39:32
0x058       RING_SIZE         RW     [4:0] log2 of the ring size in records, 1 to 16,
                                     reset 4
0x05C       RING_WR_IDX       RO     [16:0] write index
0x060       RING_RD_IDX       RW     [16:0] read index
0x064       RING_IRQ_FILL     RW     [16:0] fill threshold, 0 disables
0x068       RING_ERR_IDX      RO     [16:0] first failing ring index, [31] valid
0x06C       RING_ISSUE_IDX    RO     [16:0] issue index
0x800+16c   CORESET_CFG0[c]   RW     [3:0] BASE16 (base CCE / 16), [16:8] NUM_CCE (0 means
                                     unconfigured). A cell that overlaps a cell of lower
                                     index is dropped (section Overlapping cells)
0x804+16c   CORESET_CFG1[c]   RW     [1:0] DURATION (1 to 3 symbols, 0 is taken as 1),
                                     [4] INTERLEAVED, [10:8] BUNDLE (L), [14:12] IL_SIZE
                                     (R), [24:16] SHIFT, [31] PBCH (a PBCH cell, section
                                     PBCH decoding)
0x1000+16d  DESC0[d]          RW     [0] VALID, [1] TWO_SIZES, [2] PBCH (a PBCH
                                     descriptor), [6:4] CELL, [11:8] RNTI_SET
0x1004+16d  DESC1[d]          RW     [7:0] SIZE0, [15:8] SIZE1 (payload bits A),
                                     [23:16] V_MASK (bit v set for PBCH hypothesis v)
0x1008+16d  DESC2[d]          RW     [30:0] CINIT (scrambling c_init, N_ID for PBCH)
0x100C+16d  DESC3[d]          RW     [7:0] CAND_FIRST, [16:8] CAND_COUNT
0x2000+4i   CAND[i]           RW     [7:0] FIRST_CCE (within the cell), [10:8] AL
                                     (0 to 4 for AL1 to AL16)
0x3000+4r   RNTI[r]           RW     [15:0] VALUE, [16] VALID, r = 0 to 15
0x3040+4s   RNTI_SET[s]       RW     [15:0] RNTI mask, s = 0 to 15
=========== ================= ====== ======================================================

Cells c run from 0 to NUM_CELLS - 1, descriptors d to NUM_DESC - 1 and candidates i to
NUM_CAND - 1. Other offsets in the windows are unmapped. Table reads return the shadow
copy. CORESET reads return the CORESET shadow. The PBCH bits and V_MASK are stored and
read back in either mode, like every other field. Every table and register resets to 0
unless a reset value is given.

The ring configuration (RING_BASE_LO, RING_BASE_HI, RING_SIZE) can be written only while
ENABLE is 0 and TABLE_STATUS.busy is 0, otherwise SLVERR. A RING_SIZE value outside 1 to
16 returns SLVERR and changes nothing. Writing the ring configuration sets the write,
issue and read indices to 0. RING_RD_IDX is masked to log2 size + 1 bits. COMMIT and
CORESET_COMMIT read back the last accepted target, and TABLE_STATUS keeps the last
pending slot number. Clearing ERR_STATUS.AXI_WRITE clears the valid bit of RING_ERR_IDX,
and its index keeps its value.

CTRL.ENABLE gates the stream port and the start of new slots. When it is 0,
``s_axis_tready_o`` is low, an open stream block is dropped, and ticks advance the slot
counter without starting a slot. A slot already being decoded is closed normally. The busy
bit stays set until the scheduler and the writer are idle. Commits, pending tables and
CORESET commits are applied at these ticks as at any other, so tables that become active
for a slot that is not started are discarded. A slot that is not started because ENABLE is
0 raises no OVERRUN error and is counted neither in OVERRUN_COUNT nor in the overrun field
of a SLOT_END record.

Interrupt
---------

``irq_o`` is the OR of IRQ_STATUS AND IRQ_ENABLE. It is a level. Bit 0 is set when a
SLOT_END record has been written (its write response returned) and is cleared by writing
1. Bits 1 and 2 follow their conditions.

Errors
------

ERR_STATUS has one sticky bit per code. ERR_FIRST captures the code, and the slot counter
of the cycle in which the error was raised, for the first error set while ERR_STATUS was
0 (the lowest code when several are set in one cycle). An error raised in the tick's cycle
records the counter value before the tick, also for a refused commit, which is judged
against the new value. A write that leaves ERR_STATUS 0 clears the valid bit of ERR_FIRST,
and its code and slot keep their values.

==== ==================== ============================================================
Code Name                 Set by
==== ==================== ============================================================
0    TABLE_WR_ARMED       table write while a commit is armed
1    LATE_COMMIT          commit refused
2    CORESET_COMMIT       CORESET commit refused
3    CORESET_WR_ARMED     CORESET register write while a CORESET commit is armed
4    STREAM_RANGE         beat past the cell's CCE count, or block for an unconfigured cell
5    STREAM_OPEN_AT_TICK  a block still open at a tick, raised in the cycle after the
                          tick's cycle, so ERR_FIRST records the new counter value
6    STREAM_FRAMING       beat with no open block and no start-of-block (except while beats
                          are discarded after a reset, ENABLE or a framing error), or a
                          start-of-block inside an open block
7    DESC_INVALID         a pair failed validation (SKIP reasons 1, 2, 4, 5, 6, 8, 9, 11)
8    LIST_FULL            a pair found the decode list full
9    ENUM_BUDGET          the walk reached a pair past 2 x NUM_CAND
10   AXI_WRITE            a record write response was SLVERR or DECERR
11   OVERRUN              a slot was not decoded because the previous one was still closing
12   ENUM_DEADLINE        a slot's deadline arrived before its enumeration had ended
13   CELL_OVERLAP         a tick whose CORESET working set drops a cell (section
                          Overlapping cells)
==== ==================== ============================================================

STREAM_RANGE and STREAM_FRAMING are raised in the second cycle after the beat that causes
them is accepted.

LLR stream
----------

A stream block carries one cell's CCEs from CCE 0 in order, 108 LLRs per CCE, packed
back to back: LLR j of the block is lane j mod 16 of beat j / 16. The first beat has
start-of-block set and the cell index in ``tuser[3:1]``, and the last beat has ``tlast``.
The bank is written a REG (18 LLRs) at a time, and the LLRs of a REG that its block does
not complete are ignored. A CCE is invalid from the write of its first REG until its
sixth REG is written. An input of -128 is stored as -127. A block may carry fewer CCEs than
the cell has, and CCEs that never arrive stay invalid. A later block for the same cell in
the same slot overwrites from CCE 0.

llr_in discards beats until the next start-of-block after a reset, after ENABLE is set,
and after a framing error, without a further error. A start-of-block inside an open
block ends that block, sets STREAM_FRAMING and starts a new block with that beat. A global CCE at or
above 256 sets STREAM_RANGE. STREAM_OPEN_AT_TICK is also set for a block that is already
being discarded. The other stream errors are listed under Errors. A block for
an unconfigured cell (NUM_CCE 0 or a cell index at or above NUM_CELLS) is discarded up to
its ``tlast``. Beats past the cell's CCE count are discarded. A block still open at a tick
keeps the CCEs completed before the tick, and the rest of it up to ``tlast`` is
discarded. A beat accepted in the cycle in which ``slot_tick_i`` is high is the first beat
of the new slot, and a block whose first beat it is uses the CORESET settings applied at
that tick.

The block's global CCE index of cell x's CCE c is 16 BASE16[x] + c. A bank holds 256
CCEs.

Overlapping cells
-----------------

A cell is configured when its index is below NUM_CELLS and its NUM_CCE is not 0. It then
covers the global CCEs 16 BASE16 to 16 BASE16 + NUM_CCE - 1, counted without wrapping at
256. Two configured cells overlap when they cover a common global CCE. The check is made on
the CORESET working set as it stands after each tick, which is the copy that the bank
starting to fill at that tick uses for its stream and later for its decode. CORESET
register writes are not checked for overlap, so firmware may pass through overlapping
values while it rewrites the registers between ticks.

For every overlapping pair, the cell with the higher index is dropped for that bank. Every
pair is judged on the working set as written, so a cell is dropped even when the lower
cell of its pair is itself dropped by a third cell. A dropped cell is treated as
unconfigured, with two differences. Its stream blocks are discarded up to ``tlast``
without setting STREAM_RANGE (STREAM_OPEN_AT_TICK and STREAM_FRAMING apply as to any
block). When the bank's slot is decoded, every pair whose descriptor names the dropped
cell is skipped with reason CELL_OVERLAP, which is checked before every other reason. No
CCE of another cell is written by a dropped cell's stream, and no pair of a dropped cell
reaches the merge, so the LLRs and decodes of the other cells are unaffected.

A tick whose working set has a dropped cell raises CELL_OVERLAP in the cycle after the
tick's cycle. With ``slot_tick_i`` high in cycle t, that is cycle t + 2, and ERR_FIRST
records the new counter value, the slot whose LLRs fill the bank. The error is raised at
every such tick, whether or not ENABLE is set, so it returns after a clear while the
working set still overlaps. The skips of a dropped cell raise no other error. They are
counted in PAIRS and SKIPS of the SLOT_END record like any other skip, so
PAIRS = DECODES + SKIPS + MERGED still holds, and the record has no flag for them.

LLR order
---------

Within CCE j the 108 LLRs are its REGs in the order of its bundles f(6j/L) to
f(6j/L + 6/L - 1), each bundle's L REGs in increasing index, and within a REG the
9 data REs in increasing subcarrier order (subcarriers 0, 2, 3, 4, 6, 7, 8, 10 and 11 of
the RB, since 1, 5 and 9 carry DMRS), two LLRs per RE for the QPSK bit pair. LLRs are
log(P(b = 0) / P(b = 1)) of the scrambled bits, so positive means 0.

The REG order follows TS 38.211 clause 7.3.2.2 for a CORESET of D symbols and N_REG = 6
NUM_CCE REGs, numbered time-first (REG r lies in symbol r mod D and RB floor(r / D)).
With bundle size L, bundle b holds REGs bL to bL + L - 1, and CCE j holds bundles
f(6j/L) to f(6j/L + 6/L - 1) in that order. Without interleaving L = 6 and f(x) = x. With
interleaving, C = N_REG / (L R), x = c R + r for 0 <= r < R, and
f(x) = (r C + c + SHIFT) mod (N_REG / L). L must be 2 or 6 for one symbol and D or 6
otherwise, and L R must divide N_REG.

A candidate (AL CCEs from its first CCE) carries E = 108 AL bits on the REs of its
REGs in increasing order of subcarrier and then symbol (TS 38.211 clause 7.3.2.5): the
candidate's REGs in symbol 0 by increasing RB, then those in symbol 1, then symbol 2,
each REG's 18 LLRs in stream order. The scrambling sequence starts at the candidate's
first bit.

The mapping fields of a PBCH cell are ignored. A PBCH candidate is 864 LLRs, its eight
CCEs in increasing order with each CCE's 108 LLRs in stream order, so PBCH j of a block
is LLRs 864 j to 864 j + 863 of the block and occupies the cell's CCEs 8j to 8j + 7.
LLR i of a PBCH is that of the scrambled bit b~(i) of TS 38.211 clause 7.3.3.1, in
the order in which the bits are mapped to the PBCH's resource elements. Its descrambling
is given in the decoding algorithm chapter.

Scheduling
----------

At each slot start the scheduler walks the valid descriptors in index order, each
descriptor's candidates CAND_FIRST to CAND_FIRST + CAND_COUNT - 1 (clipped at the table's
end) in order, and each candidate's pairs, at one pair per cycle. A PDCCH descriptor
gives one pair per size (SIZE0, then SIZE1 when TWO_SIZES is set), and a PBCH descriptor
one pair per hypothesis (section PBCH decoding). The decode's RNTI mask is
RNTI_SET[RNTI_SET] AND the valid bits of the pool. A PDCCH pair is checked in this
order, and the first failure is its SKIP reason:

=== ============== ====================================================================
#   Reason         Fails when
=== ============== ====================================================================
10  CELL_OVERLAP   the cell is dropped from the decode bank's CORESET set because it
                   overlaps a cell of lower index (section Overlapping cells)
11  CELL_MODE      the cell is a PBCH cell (section PBCH decoding)
9   AL_INVALID     AL code above 4
1   CCE_RANGE      cell at or above NUM_CELLS, NUM_CCE is 0, FIRST_CCE + AL > NUM_CCE, or
                   16 BASE16 + FIRST_CCE + AL > 256 (past the end of the bank)
2   ALIGN          FIRST_CCE is not a multiple of AL
4   A_RANGE        A is 0 or above 140
5   K_GT_E         K > E
6   EMPTY_SET      the RNTI mask is empty
3   CCE_MISSING    a CCE of the candidate is not valid in the decode bank
8   CLASS_BUDGET   a ninth (mode, A, CINIT, v) class in one cell
7   LIST_FULL      the slot already has NUM_DECODES decodes
=== ============== ====================================================================

A pair that passes every check is merged with an earlier pair of the same slot that has
the same mode, cell, FIRST_CCE, AL, A, CINIT and v, so that each such unique pair is
decoded once. A PDCCH pair has v = 0. Pairs that differ in any of these seven fields are
never merged, and the two sizes of one descriptor are two pairs. A pair that is merged is
not checked against LIST_FULL, because it adds no decode. The merged decode's RNTI mask
is the OR of the RNTI masks of its pairs. For each RNTI of that mask the owner is the
lowest-numbered descriptor whose pair brought the RNTI into the mask, and its multiple
flag is set when a pair of a different descriptor also carried that RNTI. The decode's
descriptor (DESC of its DTX, PBCH and ABORT records) is the descriptor of its first
pair, and its descriptor mask has one bit for each descriptor that contributed a pair. A
merged pair writes no record of its own.

Every pair enumerated is accounted for by exactly one of:

* a SKIP record naming it (descriptor, candidate index, and size select or v);
* the ABORT record of its decode, with the descriptor's bit set in DESC_MASK;
* the DTX or PBCH record of its decode, with the descriptor's bit set in DESC_MASK;
* the DCI records of its decode, which carry its cell, FIRST_CCE, AL and A, and for each
  RNTI the owning descriptor (whose CINIT identifies the decode among decodes that differ
  in CINIT alone);
* no record, for a decode that gave no DCI while DTX_EN was 0.

The SLOT_END counts satisfy PAIRS = DECODES + SKIPS + MERGED, including a slot whose
enumeration was cut short.

When the walk reaches a pair past 2 x NUM_CAND, that pair and the rest are not enumerated,
the ENUM_BUDGET error is raised and the slot's SLOT_END has the ENUM_BUDGET flag, also when
the deadline then cuts the enumeration short. Decodes are dispatched once enumeration ends, from the highest
aggregation level down, in enumeration order within a level, and then the PBCH decodes
in enumeration order, each to the lowest-numbered engine whose setup stage is free.
Screen settings are sampled per decode at dispatch, in the cycle in which the engine
accepts the job, and a register write that completes in that same cycle applies from
the next decode.

Enumeration of a slot ends in cycle T + W + 3, where T is the tick's cycle of the tick
that started the slot and W is the number of walk cycles. The walk cycles run from
T + 2. Every descriptor walked takes 2 + n of them (its load, one per pair and one to
move on), where n is the number of its pairs that are walked (0 when VALID is 0,
CAND_FIRST is past the table's end, or V_MASK of a PBCH descriptor is 0), so the first
pair is walked in cycle T + 3. A PBCH candidate therefore takes one walk cycle per set
bit of V_MASK, and its pairs count toward 2 x NUM_CAND like any others. A pair
walked in cycle c is enumerated when the deadline's cycle is c + 3 or later. The walk stops after the last descriptor, or at
the descriptor whose next pair would exceed 2 x NUM_CAND. That stop takes the last walk cycle,
T + W + 1, and the ENUM_BUDGET flag and error are set when the deadline's cycle is
T + W + 2 or later. The scheduler never holds back
a pair for want of SKIP record space (scheduler chapter, section Closing and records), so
no cycles come on top.

A deadline whose cycle comes before the end of the slot's enumeration stops the
enumeration there, because the tick replaces the tables that it reads. The pairs
enumerated up to then are exactly the first PAIRS pairs of the walk order, and each has
its usual outcome. Since no decode of the slot has been dispatched yet, every decode gets
an ABORT record of stage 0. The remaining pairs of the walk are not enumerated and get no
record. The slot's SLOT_END has the ENUM_DEADLINE flag, and the ENUM_DEADLINE error is
raised in the deadline's cycle. Firmware therefore accounts for the pairs of such a slot
from the records and PAIRS, as for a slot cut short by ENUM_BUDGET. The flag is also set
when the walk had only empty descriptors left, so PAIRS can then equal every pair of the
tables. A slot without tables is not enumerated and never has the flag.

PBCH decoding
-------------

The block also decodes the PBCH (TS 38.212 clause 7.1) on the same engines, in the same
slots and under the same tables, commits, deadlines and ring as the PDCCH. A cell whose
CORESET_CFG1 has PBCH set is a PBCH cell. Its stream block carries one or more PBCHs back
to back (section LLR order), and a PBCH cell of 16 CCEs holds the two SSBs that one slot
can carry at 120 kHz subcarrier spacing. The PBCH bit is shadowed and committed with the
other CORESET registers and is held in the bank's copy, so the scheduler reads the value
that applied when the bank filled. Stream handling, CCE flags, overlap and stream errors
are the same for PBCH and PDCCH cells.

A descriptor whose DESC0 has PBCH set is a PBCH descriptor, and its CINIT is the cell's
N_ID. Each of its candidates names one PBCH by FIRST_CCE. AL is ignored and taken as AL8.
Every candidate gives one pair per set bit of V_MASK, in increasing v, where v is the
hypothesis for the SSB index bits that select the scrambling offset. A V_MASK of 0 gives
no pair and no record. SIZE0, SIZE1, TWO_SIZES and RNTI_SET are ignored, and every PBCH
pair has A = 32 and an empty RNTI mask. In a PDCCH descriptor V_MASK is reserved and
has no effect. The tables may mix PBCH and PDCCH descriptors in any order.

A PBCH pair is checked for these reasons only, in this order, and the first failure is its
SKIP reason. AL_INVALID, A_RANGE, K_GT_E and EMPTY_SET never apply to it.

=== ============== ====================================================================
#   Reason         Fails when
=== ============== ====================================================================
10  CELL_OVERLAP   the cell is dropped (section Overlapping cells)
11  CELL_MODE      the cell is not a PBCH cell (a cell at or above NUM_CELLS is not)
1   CCE_RANGE      NUM_CCE is 0, FIRST_CCE + 8 > NUM_CCE, or
                   16 BASE16 + FIRST_CCE + 8 > 256
2   ALIGN          FIRST_CCE is not a multiple of 8
3   CCE_MISSING    one of the eight CCEs is not valid in the decode bank
8   CLASS_BUDGET   a ninth (mode, A, CINIT, v) class in one cell
7   LIST_FULL      the slot already has NUM_DECODES decodes
=== ============== ====================================================================

CELL_MODE thus skips every pair of a PBCH descriptor on a PDCCH cell and of a PDCCH
descriptor on a PBCH cell, and both cases raise DESC_INVALID. Because the merge key
holds the mode and v, a PBCH pair merges only with a PBCH pair of the same hypothesis,
and PDCCH merging is unchanged. PBCH decodes count toward NUM_DECODES and DECODES like
any other. They are dispatched only after every PDCCH decode of the slot has been
dispatched, so a deadline aborts them first.

Every PBCH decode that reaches the verdict writes exactly one PBCH record, whatever
DTX_EN says. A PBCH decode never writes a DCI or DTX record, and a PDCCH decode never
writes a PBCH record. A PBCH decode aborted at the deadline writes an ABORT record as
any decode does, with PBCH set, its v, and an empty RNTI mask. The SKIP record of a PBCH
pair has PBCH set and carries v in place of the size select, which is 0. The record
fields and the payload order are given under Records, and the code, the winner, the
metric and the screen figures in the decoding algorithm chapter.

Records
-------

Records are 256 bits, written as two 128-bit beats, bits 127:0 first, at ring address
base + 32 (index mod size). Every record starts with the same header. Fields are
unsigned unless stated, and reserved bits are 0.

======= ========== ============================================================
Bits    Field      Meaning
======= ========== ============================================================
2:0     TYPE       1 DCI, 2 DTX, 3 SKIP, 4 ABORT, 5 SLOT_END, 6 PBCH
3       FLAG       DCI: a pair of a descriptor other than DESC also carried this RNTI
19:4    SEQ        running sequence number, +1 per record written, 0 after reset
35:20   SLOT       slot number of the LLRs
======= ========== ============================================================

DCI, DTX, SKIP, ABORT and PBCH records then describe the candidate in bits 62:36: DESC
in 40:36 (the lowest descriptor that asked for the RNTI, or for the other types the
descriptor that created the decode or owns the skipped pair), A in 48:41, FIRST_CCE
(within the cell) in 56:49, AL code in 59:57 and CELL in 62:60. A PBCH pair or decode
has A = 32 and AL code 3.

============ ========= =====================================================================
Record       Bits      Field
============ ========= =====================================================================
DCI          66:63     RNTI index
DCI          82:67     RNTI value
DCI          98:83     reported metric, saturated to 16 bits
DCI          106:99    reliability figure
DCI          112:107   saturated fraction
DCI          113       a CCE of the candidate is all-zero
DCI          114       a CCE of the candidate is saturated
DCI          255:116   payload, a_0 in bit 116, zero above a_(A-1)
DTX          82:63     smallest reported metric
DTX          100:83    abs_sum
DTX          111:101   zero_count
DTX          122:112   neg_count
DTX          123       an RNTI of the mask matched the CRC
DTX          127:124   failed screen tests: metric, mean, zeros, balance
DTX          159:128   DESC_MASK, bit d set when descriptor d contributed a pair
SKIP         63        size select (0 SIZE0, 1 SIZE1, 0 for a PBCH pair)
SKIP         71:64     candidate index
SKIP         75:72     reason
SKIP         76        PBCH, the pair is a PBCH pair
SKIP         79:77     v of a PBCH pair, 0 for a PDCCH pair
ABORT        64:63     stage: 0 never dispatched, 1 setup, 2 decode
ABORT        80:65     RNTI mask (merged), 0 for a PBCH decode
ABORT        112:81    DESC_MASK, bit d set when descriptor d contributed a pair
ABORT        113       PBCH, the decode is a PBCH decode
ABORT        116:114   v of a PBCH decode, 0 for a PDCCH decode
PBCH         82:63     reported metric (decoding algorithm chapter, section PBCH code)
PBCH         100:83    abs_sum
PBCH         111:101   zero_count
PBCH         122:112   neg_count
PBCH         127:124   failed screen tests: metric, mean, zeros, balance
PBCH         159:128   DESC_MASK, bit d set when descriptor d contributed a pair
PBCH         161:160   RESULT: 0 decoded, 1 CRC failed, 2 screened out
PBCH         164:162   v
PBCH         170:165   saturated fraction
PBCH         171       a CCE of the candidate is all-zero
PBCH         172       a CCE of the candidate is saturated
PBCH         180:173   reliability figure, 0 unless RESULT is 0
PBCH         222:192   N_ID, the decode's CINIT
PBCH         255:224   payload a'_0 to a'_31 of TS 38.212 clause 7.1.3, a'_0 in bit 224,
                       0 unless RESULT is 0
SLOT_END     49:40     DECODES, decodes in the slot
SLOT_END     59:50     DCIS, DCI records
SLOT_END     69:60     DTXS, DTX records
SLOT_END     79:70     SKIPS, SKIP records
SLOT_END     89:80     ABORTS, ABORT records
SLOT_END     99:90     PAIRS, pairs enumerated
SLOT_END     107:100   overrun slots since the previous SLOT_END was queued, saturating
SLOT_END     115:108   flags: [0] NO_TABLES, [1] LATE_COMMIT, [2] ENUM_DEADLINE,
                       [3] ENUM_BUDGET, [4] DEADLINE
SLOT_END     125:116   MERGED, pairs merged into an earlier decode of the slot
SLOT_END     135:126   PBCHS, PBCH records
============ ========= =====================================================================

The decode algorithm, the metric, the screen and the figures are defined in the
decoding algorithm chapter. A DCI record is written for every matching RNTI that passes
the screen, in RNTI index order. A DTX record is written when a PDCCH decode gives no DCI
and DTX_EN was set at dispatch. The metric, counts, failed tests and DESC_MASK of a PBCH
record are placed as in the DTX record. DECODES and ABORTS include the PBCH decodes and
their ABORT records.

Record order
------------

Every record of slot n is written before the SLOT_END of slot n, and the SLOT_END of
slot n is written before any record of slot n + 1. Within a slot the engines' DCI, DTX
and PBCH records come first, then the SKIP records in enumeration order, then the ABORT
records, then SLOT_END. The order among the engines' records within a slot is free.
Slots that are not decoded (ENABLE low, or overrun) produce no records, and the next
SLOT_END counts the overruns among them. The overrun field counts the overrun slots since
the previous SLOT_END was queued, which need not lie between the two slot numbers. An overrun counted
in the cycle in which a SLOT_END record is queued goes into the following SLOT_END. A slot is overrun when a tick arrives while
a slot whose deadline has already passed is still closing. A slot that closed early and
is still writing its records at its own deadline does not cause an overrun. The SLOT_END DEADLINE flag is set when the slot's
deadline aborted at least one decode.

Ring
----

The ring has 2^RING_SIZE records. The write, issue and read indices count modulo twice
the ring size, so their top bit is a wrap bit. The ring holds (write - read) mod 2 size
records. It is empty when the indices are equal and full when they differ by the ring
size. A record is issued only while (issue - read) mod 2 size is less than the ring size,
so a record in flight never counts as free space. The write index advances when a
record's write response returns, in order. A response error still advances the index,
sets AXI_WRITE and captures the first failing index, so firmware sees the gap through
the sequence numbers. Firmware consumes records and writes the new read index. The
writer uses a RING_RD_IDX write from the second cycle after the cycle of its AW and W
handshakes, one cycle later than the register reads back the new value, so a burst that
waited for that space can raise AWVALID from the third cycle after those handshakes. A read index that is ahead of the write index
((write - read) mod 2 size above the ring size) or more than one ring size behind the
issue index ((issue - read) mod 2 size above the ring size) is a firmware error. The
writer then issues nothing until the read index is valid again, and bursts already
issued are still written and answered. Bursts
carry one to four whole records and never cross the ring end or a 4 KB boundary.
Backpressure on the AXI4 port stalls the record sources and never drops a record.
