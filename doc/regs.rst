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
umt_regs_tables  copy selection, range checks and the registered read selects of the
                 register port, around three instances of each table module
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
the old value to the read. The sampled word is registered at the end of that cycle (the
table entries in their copies, the other registers in umt_regs), and the slave loads the
read data register from it one cycle later. The register port of a table therefore never
runs from the address register to the read data register within one cycle.

=========================== ============================================================
Event                       Cycle
=========================== ============================================================
AWVALID and WVALID high     n (both seen for the first time in this cycle)
AWREADY, WREADY             n + 1, write applied at the end of this cycle
BVALID                      n + 2
ARVALID high                m
ARREADY, state sampled      m + 1
RVALID                      m + 3
=========================== ============================================================

While reset is asserted every ready and valid output is low. After reset a transfer
presented in the first cycle is accepted one cycle later.

Table copies
------------

Each table has three copies (shadow, pending and active). A copy of the descriptor table
holds NUM_DESC entries of 82 bits and a copy of the candidate table NUM_CAND entries of
11 bits, so the largest copy (2,816 bits, large build) stays under the flop limit of the
RAM wrappers. The RNTI pool and the RNTI set masks have 272 and 256 bits per copy.

A 2-bit role pointer names the copy that serves each role. A tick rotates the pointers
instead of copying tables.

A descriptor entry holds the PBCH bit (DESC0 bit 2) and V_MASK (DESC1 bits 23:16) beside
the PDCCH fields. Both are stored and read back from the shadow in either mode, and they
reach the active copy with the rest of the entry, so a descriptor's mode always changes
with the commit of its tables. The scheduler decides what the fields mean.

The PBCH bit of CORESET_CFG1 (bit 31) is a field of the CORESET shadow and of the
working set like the mapping fields. A write to CORESET_CFG1 sets it in the shadow, a read
returns the shadow, and the CORESET commit copies it into the working set with the rest
of the cell's registers, so umt_llr_in latches it into the bank's copy at the tick.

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

``desc_o`` and ``cand_o`` select the entry within each copy first and then the active
copy, and read 0 for an index at or above the build's table size. ``desc_o`` is
combinational. ``cand_o`` is registered, so it gives the entry at the ``cand_idx_i`` of the
previous cycle, from the copy that was active in that cycle. The enumerator presents each
candidate index one cycle ahead for this (scheduler chapter, section Enumeration).
``rnti_set_o`` and ``rnti_pool_o`` present the whole active copy from registers loaded in
every cycle, so they show a new active copy one cycle after the tick edge. The scheduler
first reads them four cycles after the tick's cycle (scheduler chapter, section Timing).
The registers keep the copy multiplexer and the candidate multiplexer off every path
between two ports of the unit.

The register port reads the shadow copy in two steps. In the AR handshake cycle every copy
registers the entry at ``rd_index_i``, and umt_regs_tables registers the shadow pointer,
the table select with its range check and the descriptor word number. In the next cycle it picks
the shadow copy's entry and forms ``rd_data_o``, which umt_regs passes to the read data
register. A tick or a write at the end of the handshake cycle changes neither the entry
nor the pointer that the read uses.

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

Whether the armed CORESET commit names the next counter value is registered one cycle
ahead, so at a tick ``slot_tick_i`` reaches the working set and ``coreset_next_o`` through
one gate and the multiplexer, without the slot compare. The COMMIT and CORESET_COMMIT
checks compare the target with the counter both with and without the tick, and the tick
only selects the result.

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

The register port's table read was once one path from the address register of the slave
through the entry multiplexers of the copies to its read data register, and in
umt_regs_tables it ran between two ports. ``make synth-unit UNIT=umt_regs_tables
UNIT_PARTS="umt_regs_cand umt_regs_desc"`` gave that path -89.8 ps in the large build
and +8.2 ps in the small one, and the layout run of umt_regs_tables failed on it (layout
chapter, section Results). In umt_regs the tick reached ``coreset_next_o`` through the
slot compare (-23.1 ps large, +4.8 ps small) and ERR_FIRST through the commit checks
(+13.3 ps large, +69.2 ps small). With the read registered in the copies and the tick
kept off the compares, the runs give the worst setup slacks below, at the slow corner.

=============== ===== ========== ========== ===========
Unit run        Build Between    From a     Register to
                      two ports  port       register
=============== ===== ========== ========== ===========
umt_regs_tables small +79.4 ps   +674.9 ps  +1,347.0 ps
umt_regs_tables large -0.5 ps    +617.1 ps  +1,274.1 ps
umt_regs_cand   small +208.3 ps  +779.8 ps  +1,347.0 ps
umt_regs_cand   large +93.2 ps   +663.9 ps  +1,274.1 ps
umt_regs_desc   small +291.9 ps  +832.5 ps  +1,495.6 ps
umt_regs_desc   large +200.4 ps  +751.9 ps  +1,409.0 ps
umt_regs        small +57.8 ps   +460.8 ps  +696.6 ps
umt_regs        large -6.3 ps    +278.7 ps  +525.0 ps
=============== ===== ========== ========== ===========

Each row is ``make synth-unit UNIT=<unit run> BUILD=<build>``, umt_regs_tables with
``UNIT_PARTS="umt_regs_cand umt_regs_desc"`` and umt_regs with
``UNIT_PARTS=umt_regs_tables``. A part's own register paths count in its parent's row.

The worst path between two ports of every run is now the scheduler's read of the active
copy (``cand_idx_i`` to ``cand_o``, and ``act_index_i`` to ``act_cand_o`` or
``act_desc_o`` in the copies). Through the 256 candidates of the large build it takes 12
to 15 levels. No path of the register port runs between two ports. The table read takes
+719.1 ps (small) and +560.6 ps (large) from the address register to the registered
entries of the copies, and +1,241.0 ps and +1,243.6 ps from there to the read data
register. The tick reaches ``coreset_next_o`` with +284.3 ps and +256.8 ps.

These runs were made before ``cand_o``, ``rnti_set_o`` and ``rnti_pool_o`` were
registered (section Table copies). Since then the scheduler's candidate read ends at a
register of umt_regs_tables, and of the scheduler's reads only ``desc_idx_i`` to
``desc_o`` still runs between two ports of umt_regs_tables and umt_regs. On that RTL (the
RTL of revision a205319, on a clean clone of revision 4485c52) the large build's runs
were repeated with the same commands:

=============== ===== ========== ========== ===========
Unit run        Build Between    From a     Register to
                      two ports  port       register
=============== ===== ========== ========== ===========
umt_regs_tables large +99.2 ps   +583.3 ps  +1,182.6 ps
umt_regs        large +112.4 ps  +375.4 ps  +558.8 ps
=============== ===== ========== ========== ===========

The path between two ports of both runs is now the descriptor read (``desc_idx_i`` to
``desc_o``), and in umt_regs_tables the candidate read ends at ``cand_o``'s register with
+583.3 ps. Neither run has a register path under 150 ps.
