Register unit
=============

umt_regs holds every software-visible register and the search-space tables. It is built
from seven modules.

================ ======================================================================
Module           Contents
================ ======================================================================
umt_regs         CTRL, SLOT, the commit logic and role pointers, the CORESET shadow and
                 working set, screen settings, write checks and the read multiplexer
umt_regs_axil    AXI4-Lite slave
umt_regs_tables  copy selection, range checks and the table read word for the register
                 port, around three instances of each table module
umt_regs_desc    one copy of the descriptor table
umt_regs_cand    one copy of the candidate table
umt_regs_rnti    one copy of the RNTI pool and the RNTI set masks
umt_regs_status  ERR_STATUS, ERR_FIRST, the counters, the interrupt and the ring
                 registers
================ ======================================================================

Everything is in flops with the asynchronous reset ``rst_ni``, so every table and register
returns to the value given in the interface specification while reset is asserted.

AXI4-Lite slave
---------------

The write and read channels are independent and each has one transaction outstanding.
Address and data are copied into flops while the master holds them valid, and the
handshake completes in the following cycle from those copies. The slave waits for both
AWVALID and WVALID and then asserts AWREADY and WREADY together, so AW and W may arrive in
either order. No input port reaches the table decode or the read multiplexer in the cycle
it is sampled.

A write takes effect at the clock edge that ends its AW and W handshake cycle, and its
response is valid from the next cycle. A read samples the register state in its AR
handshake cycle, so a read and a write of one register handshaken in the same cycle return
the old value to the read.

=========================== ============================================================
Event                       Cycle
=========================== ============================================================
AWVALID and WVALID high     n (both seen for the first time in this cycle)
AWREADY, WREADY             n + 1, write applied at the end of this cycle
BVALID                      n + 2
ARVALID high                m
ARREADY, state sampled      m + 1
RVALID                      m + 2
=========================== ============================================================

While reset is asserted every ready and valid output is low. After reset a transfer
presented in the first cycle is accepted one cycle later.

Table copies
------------

Each table has three copies (shadow, pending and active). A copy of the descriptor table
holds NUM_DESC entries of 73 bits and a copy of the candidate table NUM_CAND entries of
11 bits, so the largest copy (2,816 bits, large build) stays under the flop limit of the
RAM wrappers. The RNTI pool and the RNTI set masks have 272 and 256 bits per copy.

A 2-bit role pointer names the copy that serves each role. A tick rotates the pointers
instead of copying tables.

===================================== ==========================================
Case at the tick                      New shadow, pending and active copies
===================================== ==========================================
Early commit armed, tables pending    old active, old shadow, old pending
Early commit armed, nothing pending   old pending, old shadow, old active
Late commit armed                     old active, old pending, old shadow
Nothing armed, tables pending         old shadow, old active, old pending
Nothing armed, nothing pending        unchanged
===================================== ==========================================

Because pending tables always belong to the slot that is filling, pending tables are
applied at every tick that finds them. A register write handshaken in the tick's cycle is
checked against the state after the tick and lands in the copy that is the shadow after
the tick.

The active copy is read combinationally. ``desc_o`` and ``cand_o`` select the entry within
each copy first and then the active copy, and read 0 for an index at or above the build's
table size. ``rnti_set_o`` and ``rnti_pool_o`` present the whole active copy.

CORESET overlap
---------------

The CORESET shadow carries one overlap flag per cell, which marks the higher cell of every
pair of configured cells whose CCE ranges overlap (interface specification, section
Overlapping cells). The flags are computed from the shadow registers and registered, so
they follow a write one cycle late. A CORESET commit refuses register writes while it is
armed, and a commit is applied no earlier than the cycle after it is accepted, so the flags
have settled when the shadow is copied into the working set. The assertion
``overlap_settled_when_armed`` checks this. The flags travel with the working set in
``coreset_o`` and ``coreset_next_o``, where umt_llr_in reads them for the filling bank.
The enumerator applies the same package function (``overlapped_cells``) to the decode
bank's copy, so both judge the same register values.

A register holds the tick for one cycle. In the cycle after the tick's cycle, any overlap
flag set in the working set raises CELL_OVERLAP, so ERR_FIRST records the new counter
value. The error is raised at every tick while the working set overlaps, whatever
ENABLE holds.

Outputs to the other units
--------------------------

================ ======================================================================
Output           Updated
================ ======================================================================
slot_o           at the tick edge
act_valid_o      at the tick edge, set when pending tables or an armed late commit were
                 applied for the slot that starts decoding
act_slot_o       at the tick edge, the counter value before the tick
coreset_o        at the tick edge where the counter becomes the CORESET commit slot
coreset_next_o   combinational, the value coreset_o takes at the end of this cycle
late_valid_o     at the edge that ends a refused COMMIT write, with late_slot_o holding
                 the refused target, until the next refusal or reset
screen_o         at the edge that ends the write
ring_reset_o     one-cycle pulse in the cycle after a ring configuration write, when the
                 new base and size are already visible
irq_o            registered, one cycle after the status bit that raises it
================ ======================================================================

Status details
--------------

ERR_STATUS, ABORT_COUNT, OVERRUN_COUNT and IRQ_STATUS apply the software write first and
the hardware events of the same cycle after it. An error raised in the cycle of a write
that clears ERR_STATUS stays set and is captured in ERR_FIRST. A pulse on ``abort_rec_i``
or ``overrun_i`` in the cycle of a clearing write leaves the count at 1. ERR_FIRST records
the SLOT counter value of the cycle in which the error was raised.

RING_ERR_IDX captures ``wr_err_idx_i`` at the first ``wr_err_i`` pulse after reset, or
after a write to ERR_STATUS that clears the AXI_WRITE bit.

The ring fill for IRQ_STATUS bit 1 is (RING_WR_IDX - RING_RD_IDX) modulo twice the ring
size, compared with RING_IRQ_FILL in a registered stage, so bit 1 follows the indices by
one cycle and ``irq_o`` by two.

Writes with a side condition
----------------------------

=============================== =======================================================
Write                           Refused with SLVERR when
=============================== =======================================================
any                             WSTRB is not all ones, or the offset is unmapped
DESC, CAND, RNTI, RNTI_SET      a commit is armed (sets TABLE_WR_ARMED)
COMMIT                          another commit is armed, or the target is neither the
                                counter plus one nor the counter with no tables
                                pending (sets LATE_COMMIT)
CORESET_CFG0, CORESET_CFG1      a CORESET commit is armed (sets CORESET_WR_ARMED)
CORESET_COMMIT                  a CORESET commit is armed, or the target is not 1 to
                                2^15 - 1 slots ahead (sets CORESET_COMMIT)
ring configuration              ENABLE is 1 or busy is 1, or a RING_SIZE value is
                                outside 1 to 16
=============================== =======================================================

A refused write changes nothing else, and an armed commit stays armed. A write to a
read-only register is ignored and returns OKAY. COMMIT and CORESET_COMMIT read back the
target of the last accepted commit.

Synthesis
---------

As one module, umt_regs_tables mapped to 125,670 cells in the large build, and the whole
unit to 131,459 cells (``make synth-unit UNIT=umt_regs BUILD=large``). Because every
kept module is mapped and laid out alone, each table copy is now a module of its own, and
umt_regs_tables keeps only the copy selection and the read word. The worst path of that
run was -37.7 ps from ``desc_idx_i`` to ``desc_o``, a path with no register in the unit
and 600 ps of port delay at each end. In the block both ends are scheduler registers. The
worst paths into the overlap flags of the CORESET shadow had +1,127 ps, and into the
CELL_OVERLAP bit of ERR_STATUS +1,045 ps from a port.
