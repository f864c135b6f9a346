RAM wrappers and library modules
================================

Every memory in the design is an instance of one of two wrappers, ``umt_ram_1p``
(one port) and ``umt_ram_1r1w`` (one read and one write port). Both take the
parameters ``WIDTH`` and ``DEPTH`` and have no reset. An array of at most 4,096
bits is built from flops inside the wrapper. A larger array is tiled from the
fakeram macros of the ASAP7 platform, in width and in depth, in simulation and in
synthesis alike.

umt_ram_1p
----------

=========== ========= ======================================================
Port        Direction Description
=========== ========= ======================================================
``clk_i``   in        Clock
``req_i``   in        Access request
``we_i``    in        Write when ``req_i`` is high, read otherwise
``addr_i``  in        Word address, ``$clog2(DEPTH)`` bits
``wdata_i`` in        Write data
``rdata_o`` out       Read data
=========== ========= ======================================================

A read (``req_i`` high, ``we_i`` low) returns the word on ``rdata_o`` in the next
cycle. ``rdata_o`` then holds until the next request. After a write it is
undefined until the next read.

umt_ram_1r1w
------------

=========== ========= ======================================================
Port        Direction Description
=========== ========= ======================================================
``clk_i``   in        Clock
``re_i``    in        Read enable
``raddr_i`` in        Read address
``rdata_o`` out       Read data
``we_i``    in        Write enable
``waddr_i`` in        Write address
``wdata_i`` in        Write data
=========== ========= ======================================================

A read returns the word on ``rdata_o`` in the next cycle, and ``rdata_o`` holds
until the next read. The two ports are independent. A read and a write of the same
address in the same cycle return the old word, and the new word is seen by reads
from the next cycle on.

Both wrappers assert that an enabled address is below ``DEPTH``. Reading a word
that was never written returns an undefined value.

Macro mapping
-------------

Arrays over 4,096 bits use the one-port fakeram macros for ``umt_ram_1p`` and the
fakeregfile macros (one read port, one write port, write mask tied to all ones)
for ``umt_ram_1r1w``. The wrapper picks, at elaboration, the macro whose tiling
needs the least area, counting the 2 um placement halo on every side of every
tile. Tiles are laid side by side to cover ``WIDTH`` and stacked to cover
``DEPTH``. The upper address bits select the row of tiles, only that row is
enabled, and a registered copy of the row number selects the read data in the
next cycle.

================== ===== ===== ===========
Macro              Words Bits  Kind
================== ===== ===== ===========
fakeram7_64x21     64    21    one port
fakeram7_64x25     64    25    one port
fakeram7_64x28     64    28    one port
fakeram7_64x256    64    256   one port
fakeram7_128x64    128   64    one port
fakeram7_256x32    256   32    one port
fakeram7_256x34    256   34    one port
fakeram7_256x256   256   256   one port
fakeram7_2048x39   2048  39    one port
fakeram_512x8      512   8     one port
fakeram_256x64     256   64    one port
fakeram_256x128    256   128   one port
fakeregfile_32x46  32    46    1R1W
fakeregfile_64x64  64    64    1R1W
fakeregfile_128x64 128   64    1R1W
================== ===== ===== ===========

For example, an LLR bank of 1,536 REG words of 144 bits maps onto four
fakeram7_2048x39 macros side by side.

The project carries its own behavioural model of each macro in ``rtl/lib/macros``,
with the port names of the macro's library view, and the file lists compile them
for simulation and lint. Synthesis leaves them out and reads the macros from the
platform's Liberty files as black boxes. The one-port model returns the old word
on a write, as the macro does. The 1R1W model returns the old word when a read
meets a write of the same address, which is the outcome the wrapper specifies.

umt_fifo
--------

``umt_fifo`` is a synchronous first-word-fall-through FIFO in flops, with
parameters ``WIDTH`` and ``DEPTH`` (any depth from 1). ``in_ready_o``,
``out_valid_o`` and ``count_o`` come straight from registers. A full FIFO is not
ready even when its head is popped in the same cycle, so a depth of 1 passes one
word every other cycle. ``flush_i`` empties the FIFO at the next clock edge and
discards a push in the same cycle. A pop in the flush cycle completes normally.
While ``rst_ni`` is low both ``in_ready_o`` and ``out_valid_o`` are low, and
``in_ready_o`` rises in the first cycle after reset.

umt_arb_rr
----------

``umt_arb_rr`` grants one of ``N`` requesters. ``gnt_o`` is one-hot,
combinational from ``req_i`` and a registered priority, and goes to the first
requester at or after the one following the last advanced grant, in cyclic
order. ``advance_i`` marks the current grant as used and moves the priority past
it. The priority starts at requester 0 after reset.
