Record writer
=============

umt_out takes the records of the engines and the scheduler, numbers them, and writes
them into the memory ring through its AXI4 write master. It keeps the ring's issue and
write indices and reports write errors and written SLOT_END records to the register
block. Records are never dropped. When the writer cannot take a record, the record
stays in its source FIFO and the source stalls.

Record merge
------------

Each engine and the scheduler offer the head of their record FIFO. The writer takes at
most one record per cycle, and it must keep the record order of the interface
specification (section Record order). It relies on the scheduler, which queues a slot's
SKIP, ABORT and SLOT_END records only after every engine has reported each of the
slot's decodes. An engine's head record is eligible when

* the scheduler FIFO holds a record and the engine record carries the same slot number,
  or
* the scheduler FIFO is empty, ``cur_slot_valid_i`` is high and the engine record
  carries ``cur_slot_i``, the oldest slot whose SLOT_END the scheduler has not queued.

Eligible engines are served round robin by umt_arb_rr. The scheduler's head record is
taken only in a cycle in which no engine record is eligible. An engine record of a
later slot therefore waits until the earlier slot's SLOT_END has been taken.

The sequence number (header bits 19:4) is written into every record as it is taken,
starting from 0 after reset. The writer also counts the DCI, DTX and PBCH records taken since
the last SLOT_END and writes the three counts into the DCIS, DTXS and PBCHS fields of the
next SLOT_END record, so the scheduler does not have to know the engines' verdicts. Every
other field is passed through unchanged, and the record types are not otherwise told
apart. Assertions check that an engine offers only DCI, DTX and PBCH records and the
scheduler only SKIP, ABORT and SLOT_END records.

Taken records enter an eight-entry record buffer. A record leaves the buffer when its
second beat has been accepted on the W channel, so the buffer holds both records that
are waiting for a burst and records whose burst is in flight. A mark bit per entry
follows each SLOT_END record through the buffer.

Ring indices
------------

=============== =================================================================
Index           Meaning
=============== =================================================================
issue           records placed in bursts on the AW channel
write           records whose write response has returned
read            records consumed by firmware, from RING_RD_IDX
=============== =================================================================

The indices are RING_IDX_W = 17 bits wide and count modulo twice the ring size
(``idx_mask``), so the top bit used is a wrap bit. The ring size is
2^RING_SIZE records.

``ring_rd_idx_i``, ``ring_log2_i`` and ``ring_base_i`` are registered at the ports, and
the writer works from these copies. A new read index therefore frees ring space one cycle
after it appears at the port. The read index copy is cleared with the other indices by
``ring_reset_i``. The ring size and base change only together with ``ring_reset_i``,
while the writer is idle, and no burst is started in that cycle.

The writer computes the records held against the issue index,
``used = (issue - read) mod 2 size``, and the records not yet consumed,
``unread = (write - read) mod 2 size``. The read index is valid when both are at most the
ring size. A read index ahead of the write index gives an ``unread`` above the ring size,
and one more than a ring size behind the issue index a ``used`` above it. The free space
is ``size - used``, or 0 when the read index is not valid or ``used`` is at least the
ring size. Because the issue index counts records that are still in flight, a record in
flight is never taken as free space. With an invalid read index the writer issues
nothing until firmware corrects it. Records already in a burst are still written and
answered.

The ring place of the issue index is ``issue mod size``, and its address is the ring
base with bits 4:0 cleared plus 32 bytes per place. ``ring_reset_i``, a pulse when the
ring configuration is written, sets the issue and write indices to 0. The register
block accepts that write only while the block is disabled and idle, so no burst is in
flight at that time.

Bursts
------

A burst carries whole records, two beats of 16 bytes each, low half first. Its record
count is the smallest of:

* four (MAX_BURST_RECS);
* the records in the buffer that are not yet in a burst;
* the free space of the ring;
* the places left before the ring end;
* the records left before the next 4 KB boundary.

The ring base is 32-byte aligned, so a record never straddles a 4 KB boundary. A burst
is started when the count is not 0, no AW request is waiting for ``awready``, the W and
B queues have room and no ring reset is in progress. AWLEN is twice the count minus
one. The fixed AXI4 fields are given in the interface specification (section Ports).

Up to eight bursts can be outstanding. Each started burst pushes its record count into
the W queue and its count, first index and SLOT_END mark into the B queue. The W channel
sends the records of the head of the W queue from the record buffer, and raises WLAST
on the second beat of its last record. WVALID is high while a burst is queued and its
next record is in the buffer. The W beats of a burst can therefore be offered before
its AW request has been accepted, which AXI4 allows.

Write responses
---------------

Responses return in order, because every burst uses ID 0. BREADY is high while a burst
is outstanding. At each response the write index advances by the burst's record count.
A burst that carried a SLOT_END record pulses ``slot_end_o``, which sets IRQ_STATUS
bit 0. OKAY and EXOKAY count as success. SLVERR and DECERR still advance the write
index and pulse ``wr_err_o`` with the burst's first index on ``wr_err_idx_o``. The
register block sets AXI_WRITE and keeps the first failing index in RING_ERR_IDX.
Firmware sees the lost records as a gap in the sequence numbers.

Ports
-----

======================== ========= ======================================================
Port                     Direction Description
======================== ========= ======================================================
``eng_rec_valid_i[e]``   in        Head of engine e's record FIFO
``eng_rec_ready_o[e]``   out       Record of engine e taken this cycle
``eng_rec_i[e]``         in        256-bit DCI, DTX or PBCH record of engine e
``sched_rec_valid_i``    in        Head of the scheduler's record FIFO
``sched_rec_ready_o``    out       Scheduler record taken this cycle
``sched_rec_i``          in        256-bit SKIP, ABORT or SLOT_END record
``cur_slot_i``           in        Oldest slot whose SLOT_END is not yet queued
``cur_slot_valid_i``     in        ``cur_slot_i`` names an open slot
``ring_base_i``          in        Ring base address, bits 4:0 ignored, registered
``ring_log2_i``          in        log2 of the ring size in records, 1 to 16, registered
``ring_rd_idx_i``        in        Firmware read index, registered at the port
``ring_reset_i``         in        Pulse, sets the issue and write indices to 0
``m_axi_*``              out, in   AXI4 write address, data and response channels
``wr_idx_o``             out       Write index
``issue_idx_o``          out       Issue index
``wr_err_o``             out       Pulse per failed burst
``wr_err_idx_o``         out       First index of the failed burst
``slot_end_o``           out       Pulse when a burst holding a SLOT_END is answered
``busy_o``               out       Records buffered, AW waiting, or bursts outstanding
======================== ========= ======================================================

Assertions
----------

The module asserts that AW and W hold their payload while stalled, that no burst
crosses a 4 KB boundary, that every burst holds one to four records and fits the free
space, that the records in bursts never exceed the records buffered, that no write
response arrives without an outstanding burst, that no burst starts while the read
index is invalid, and that an engine and the scheduler are never taken in the same
cycle.

Timing
------

Synthesized alone at the slow corner (``make synth-unit UNIT=umt_out BUILD=small``), the
unit has 15,345 cells (2,501 flops) and meets 1.74 ns with +107.2 ps of worst slack, on
the combinational path from ``eng_rec_i`` to ``eng_rec_ready_o`` between two 600 ps port
delays. Its worst register-to-register path has +296.2 ps.
