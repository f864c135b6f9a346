Microarchitecture
=================

The block has one clock (``clk_i``) and one active-low asynchronous reset (``rst_ni``).
umt_top registers ``slot_tick_i`` once, and every unit sees that registered tick and acts
on the clock edge that ends the tick's cycle, which is the cycle after ``slot_tick_i``
is high.
Values that a unit publishes for a slot are stable from the cycle after that edge
until the next tick. Types and widths come from ``umt_pkg``.

Unit hierarchy
--------------

=============== ======================================================================
Module          Contents
=============== ======================================================================
umt_top         umt_regs, umt_llr_in, umt_sched, NUM_ENGINES x umt_engine, umt_out
umt_sched       umt_sched_enum, umt_sched_merge, umt_sched_dispatch, umt_sched_close
umt_engine      umt_ratercv, umt_codecfg, umt_scl_core, umt_crc, umt_screen, record FIFO
umt_scl_core    umt_scl_ctrl, umt_scl_pe, umt_nodes, umt_pm_sort, umt_psum,
                4 x umt_scl_core_beta
umt_scl_pe      umt_scl_pe_chan, LIST_SIZE x umt_scl_pe_path, LIST_SIZE x umt_scl_pe_xbar
umt_scl_pe_path umt_scl_pe_lanes, umt_scl_pe_mem
umt_psum        umt_psum_info, 8 x umt_psum_group
lib             umt_fifo, umt_arb_rr, umt_ram_1p, umt_ram_1r1w
=============== ======================================================================

Registers to the other units
----------------------------

=================== ========= ============================================================
Signal              Direction Meaning
=================== ========= ============================================================
enable_o            out       CTRL.ENABLE
screen_o            out       screen_cfg_t (thresholds and DTX enable), sampled per job
slot_o              out       hardware slot counter, the slot whose LLRs are filling
coreset_o           out       coreset_t per cell for the filling slot, changes at a tick
coreset_next_o      out       the same after this cycle's tick, for a block starting in it
act_valid_o         out       tables were applied for the slot being decoded
act_slot_o          out       number of the slot being decoded
late_valid_o        out       a commit has been refused since reset
late_slot_o         out       slot named by the most recent refused commit
desc_idx_i, desc_o  in, out   combinational read of the active descriptor table
cand_idx_i, cand_o  in, out   combinational read of the active candidate table
rnti_set_o          out       active RNTI set masks, all 16
rnti_pool_o         out       active RNTI pool, all 16 rnti_entry_t
ring_*_o            out       ring base, size log2, read index, and a pulse when the ring
                              configuration is written
err_set_i           in        one bit per err_e, a pulse sets the sticky bit
abort_rec_i         in        pulse per ABORT record queued
overrun_i           in        pulse per slot not decoded
slot_end_i          in        pulse when a SLOT_END record is written to memory
ring_wr_idx_i       in        ring write index (advances on write responses)
ring_issue_idx_i    in        ring issue index
wr_err_i            in        pulse per failed record write
wr_err_idx_i        in        ring index of that record
=================== ========= ============================================================

LLR input to the scheduler and engines
--------------------------------------

======================= ============================================================
Signal                  Meaning
======================= ============================================================
dec_coreset_o           coreset_t per cell of the decode bank
cce_valid_o             256 bits, CCE received completely in the decode bank
cce_zero_o              256 bits, all 108 LLRs of the CCE are zero
cce_sat_o               256 bits, all 108 LLRs of the CCE have magnitude 127
rd_req_i[e]             engine e requests a REG read
rd_addr_i[e]            global REG index in the decode bank (global CCE x 6 + REG slot)
rd_gnt_o[e]             request taken this cycle (round robin over engines)
rd_valid_o[e]           read data for engine e, REG_RD_LAT cycles after the grant
rd_data_o               one reg_word_t shared by all engines, LLR t in bits 8t+7:8t
======================= ============================================================

The decode bank and its flags are final from the cycle after the tick. A REG word holds
the REG's 18 LLRs in stream order.

Scheduler and engines
---------------------

=================== ========= ============================================================
Signal              Direction Meaning
=================== ========= ============================================================
job_valid_o[e]      sched     job offered to engine e
job_o               sched     job_t, shared by all engines
job_ready_i[e]      engine    setup stage of engine e is free
abort_o             sched     pulse at the deadline, not connected (each engine takes the
                              tick from the block's port)
report_valid_i[e]   engine    3 bits: verdict done, setup aborted, decode aborted
report_i[e]         engine    3 x report_t in the same lane order
=================== ========= ============================================================

A job is offered to one engine at a time. An engine raises the verdict-done report in
the cycle after the last record of the decode has entered its record FIFO. The abort
reports follow the abort by one cycle. The scheduler's ``abort_o`` is its registered
tick and is not connected in umt_top, because each engine registers ``slot_tick_i``
itself (``tick_i``) and aborts in the same cycle as ``abort_o`` would. The job carries the RNTI values of its own
slot, so a verdict that runs after the tick uses the right pool. It also carries the
merged decode's RNTI mask, the owning descriptor and multiple flag of each RNTI, and
the descriptor mask, which the engine copies into its DCI, DTX and PBCH records. A PBCH
job has its mode bit set, which rate recovery, the CRC and the screen read, and carries
its hypothesis v for the scrambling start and the PBCH record. The scheduler chapter
describes how they are formed.

Record paths
------------

Each engine has a record FIFO (``rec_valid_o``, ``rec_ready_i``, ``rec_o``). The
scheduler has one record FIFO for SKIP, ABORT and SLOT_END records and publishes
``cur_slot_o``, the oldest slot whose SLOT_END it has not yet queued. umt_out writes an
engine's head record when the scheduler FIFO is empty and the record belongs to
``cur_slot_o``, or when the record belongs to the same slot as the scheduler FIFO's head.
It writes the scheduler FIFO's head when no engine head belongs to that slot. The
scheduler queues a slot's closing records only after every engine has reported each of
the slot's decodes, so every engine record of a slot leaves before its SKIP, ABORT and
SLOT_END records and no record of the next slot passes them. umt_out fills in the
sequence number.

SCL core
--------

The engine drives the core with a start pulse and the code configuration of the job
(N as log2, K, the frozen mask and the node class tree from umt_codecfg) and writes the
channel LLRs through the core's channel write port, one sub-block of N/32 LLRs per
cycle (``ch_we_i``, ``ch_idx_i`` first code position, ``ch_llr_i`` 16 lanes, lanes
0 to N/32 - 1 used). ``n_log2_i`` must already be valid during these writes, because
the lane of a code position depends on N. The core raises ``done_o`` with the survivors' active bits, metrics,
offset and information bits (K bits per path in decision order) held until the next
start.

The node class tree is indexed like a heap: node 1 is the root of size N, node i has
children 2i and 2i+1, and node i at depth d covers u positions
(i - 2^d) N / 2^d onwards.
