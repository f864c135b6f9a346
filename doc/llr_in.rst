LLR input
=========

umt_llr_in accepts the LLR stream, stores it as REG words in two banks and serves REG
reads of the decode bank to the engines. One bank is filled while the other is decoded,
and the roles swap at every tick.

Datapath
--------

An accepted beat is registered with its lanes already clamped (-128 becomes -127) and
with one zero bit and one saturation bit per lane. The data register loads in every
cycle and only its valid bit depends on ``s_axis_tvalid_i``, so the port drives no wide
enable. umt_top registers ``slot_tick_i``, so the framing logic sees a beat accepted in the
cycle of ``slot_tick_i`` together with the tick. It reads the CORESET working set as it
stands after the tick (``coreset_next_i``), so such a beat already uses the settings of
the new slot.

Beats are regrouped into REG words of 18 LLRs. A carry register keeps the LLRs of the REG
in progress, so every beat completes at most one REG, and 9 beats make 8 REGs. The carry
holds 0, 16, 14, 12, 10, 8, 6, 4 and 2 LLRs in turn. The REG word is written to the fill
bank in the cycle the completing beat is processed, so the last write of a slot lands no
later than the tick's cycle and the decode bank is final from the cycle after the tick.

The REG written for global CCE g and REG slot r goes to address 6 g + r. A block starts at
address 96 BASE16, and the address is incremented for every REG written.

Storage
-------

================ ======================= ==============================================
Item             Size                    Implementation
================ ======================= ==============================================
LLR bank         1,536 x 144 bits, two   umt_ram_1p, one port each
CCE flags        3 x 256 bits per bank   flops, valid, all-zero and saturated
Decode CORESET   NUM_CELLS x coreset_t   flops, loaded from ``coreset_i`` at the tick
Carry            16 LLRs and lane flags  flops
================ ======================= ==============================================

The decode CORESET copy holds every field of each cell's working set, the PBCH bit
included, for the scheduler and rate recovery. The scheduler takes the PBCH bit from this
copy, so a cell keeps its mode for the whole decode of a slot even when a CORESET commit
changes it for the next bank. Stream handling is the same for PBCH and PDCCH cells.

The stream writes only the fill bank and the engines read only the decode bank, so each
one-port RAM sees either writes or reads in a cycle. At the tick the flags of the bank
that becomes the fill bank are cleared in one cycle.

CCE flags
---------

The all-zero and saturated flags of a CCE are the AND of per-REG results accumulated over
its six REGs. When the first REG of a CCE is written its three flags are cleared, and
when the sixth is written the CCE becomes valid with its final all-zero and saturated
flags. A CCE that a later block rewrites is therefore invalid until it is complete again.
An LLR counts as saturated when it is 127 or -127 after clamping.

Framing
-------

=========== ======================================================================
State       Meaning
=========== ======================================================================
HUNT        after reset and while ENABLE is 0, beats dropped silently until a
            start-of-block
IDLE        between blocks, where a beat without start-of-block sets
            STREAM_FRAMING and returns the state to HUNT
OPEN        block being written
DROP        block being discarded up to ``tlast`` (unconfigured or dropped cell, or
            open at a tick)
=========== ======================================================================

A start-of-block beat reads the cell's BASE16 and NUM_CCE from ``coreset_next_i`` and keeps
them for the block. A cell index at or above NUM_CELLS or NUM_CCE 0 sets STREAM_RANGE
and the block is discarded. A block for a cell whose overlap flag is set in
``coreset_next_i`` is discarded without an error, because umt_regs reports the overlap. In OPEN a beat whose first LLR lies at or beyond CCE NUM_CCE,
or at or beyond global CCE 256, is discarded and sets STREAM_RANGE. A beat that begins
inside the last CCE is written, and its lanes after the CCE's end are ignored.

At a tick a block in OPEN or DROP sets STREAM_OPEN_AT_TICK and goes to DROP. A
start-of-block in OPEN or DROP sets STREAM_FRAMING and starts a new block with that beat.

Error outputs on ``err_set_o`` are registered, so they pulse two cycles after the beat
that caused them was accepted.

Read port
---------

Requests from the engines are granted by umt_arb_rr, one per cycle. The granted address
is presented to the decode bank in the grant cycle, the RAM output is registered once, and
``rd_valid_o`` of the granted engine is asserted REG_RD_LAT = 2 cycles after the grant
with the word on the shared ``rd_data_o``. A read granted in the tick's cycle returns data
from the bank that was the decode bank in that cycle.

``s_axis_tready_o`` equals ENABLE, which is low during reset.
