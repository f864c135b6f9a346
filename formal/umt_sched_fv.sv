module umt_sched_fv
  import umt_pkg::*;
  import umt_fv_pkg::*;
#(
  // scheduler sizes, the build's unless a proof shrinks them
  parameter int unsigned DESC_COUNT = NUM_DESC,
  parameter int unsigned CAND_COUNT = NUM_CAND,
  parameter int unsigned DECODE_COUNT = NUM_DECODES,
  parameter int unsigned CCE_COUNT = BANK_CCES,
  parameter int unsigned CLASS_COUNT = umt_sched_pkg::NUM_CLASSES,
  parameter int unsigned TICK_MIN = 8,
  // zero leaves ticks free; otherwise the first comes right after reset and the others
  // at most TICK_MAX cycles apart
  parameter int unsigned TICK_MAX = 0,
  parameter int unsigned DESC_LIMIT = DESC_COUNT,
  parameter int unsigned CAND_LIMIT = CAND_COUNT,
  // zero leaves the engines and the record output free to stall for ever
  parameter int unsigned ENGINE_BOUND = 0,
  parameter int unsigned READY_BOUND = 0,
  // zero leaves the slot-end bound unchecked
  parameter int unsigned END_BOUND = 0,
  parameter int unsigned TRACK_DEPTH = DECODE_COUNT,
  // table values narrowed for a proof: rntis below RNTI_LIMIT, CINIT_BITS low cinit bits,
  // and with PASS_DATA 0 the fields that only ride on the job held at zero
  parameter int unsigned RNTI_LIMIT = NUM_RNTI,
  parameter int unsigned CINIT_BITS = CINIT_W,
  // pbch hypotheses below this only
  parameter int unsigned V_LIMIT = NUM_V,
  parameter bit PASS_DATA = 1'b1,
  // slot numbers wrap at 2^SLOT_BITS, enough to tell apart the slots of one trace
  parameter int unsigned SLOT_BITS = SLOT_W,
  // engines take every step at once and records leave at once
  parameter bit FREE_RUN = 1'b0
) (
  input logic clk_i,
  input logic rst_ni,
  input logic slot_tick_i,
  input logic enable_i,
  input logic act_valid_i,
  input logic late_valid_i,
  input slot_t late_slot_i,
  input desc_t [DESC_COUNT-1:0] desc_table_i,
  input cand_t [CAND_COUNT-1:0] cand_table_i,
  input logic [NUM_RNTI_SETS-1:0][NUM_RNTI-1:0] rnti_set_i,
  input rnti_entry_t [NUM_RNTI-1:0] rnti_pool_i,
  input screen_cfg_t screen_i,
  input coreset_t [NUM_CELLS-1:0] dec_coreset_i,
  input logic [CCE_COUNT-1:0] cce_valid_i,
  input logic [CCE_COUNT-1:0] cce_zero_i,
  input logic [CCE_COUNT-1:0] cce_sat_i,
  input logic [NUM_ENGINES-1:0] engine_free_i,
  input logic [NUM_ENGINES-1:0] setup_go_i,
  input logic [NUM_ENGINES-1:0] decode_go_i,
  input logic [NUM_ENGINES-1:0] verdict_go_i,
  input logic rec_ready_i
);

  localparam int unsigned FIELD_W = 10;
  localparam int unsigned WAIT_W = 16;
  localparam int unsigned TRACK_W = $clog2(TRACK_DEPTH + 1);
  localparam int unsigned DEC_IDX_W = $clog2(DECODE_COUNT);

  typedef struct packed {
    logic valid;
    slot_t slot;
    logic parity;
    logic [DEC_W-1:0] idx;
  } held_t;

  // unit under proof
  desc_t [DESC_COUNT-1:0] desc_table_q;
  cand_t [CAND_COUNT-1:0] cand_table_q;
  logic [NUM_RNTI_SETS-1:0][NUM_RNTI-1:0] rnti_set_q;
  rnti_entry_t [NUM_RNTI-1:0] rnti_pool_q;
  screen_cfg_t screen_q;
  coreset_t [NUM_CELLS-1:0] dec_coreset_q;
  logic [CCE_COUNT-1:0] cce_valid_q;
  logic [CCE_COUNT-1:0] cce_zero_q;
  logic [CCE_COUNT-1:0] cce_sat_q;
  desc_t desc_held;
  desc_t desc;
  cand_t cand;
  logic [NUM_RNTI_SETS-1:0][NUM_RNTI-1:0] rnti_set;
  rnti_entry_t [NUM_RNTI-1:0] rnti_pool;
  screen_cfg_t screen;
  coreset_t [NUM_CELLS-1:0] dec_coreset;

  logic [DESC_W-1:0] desc_idx;
  logic [CAND_W-1:0] cand_idx;
  logic [NUM_ENGINES-1:0] job_valid;
  job_t job;
  logic [NUM_ENGINES-1:0] job_ready;
  logic abort;
  logic [NUM_ENGINES-1:0][2:0] report_valid;
  report_t [NUM_ENGINES-1:0][2:0] report;
  logic rec_valid;
  logic rec_ready;
  rec_t rec;
  slot_t cur_slot;
  logic cur_slot_valid;
  logic [NUM_ERR-1:0] err_set;
  logic abort_rec;
  logic overrun;
  logic busy;
  slot_t slot_count_q;

  umt_sched #(
    .DESC_COUNT  (DESC_COUNT),
    .CAND_COUNT  (CAND_COUNT),
    .DECODE_COUNT(DECODE_COUNT),
    .CCE_COUNT   (CCE_COUNT),
    .CLASS_COUNT (CLASS_COUNT)
  ) u_dut (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .slot_tick_i     (slot_tick_i),
    .enable_i        (enable_i),
    .act_valid_i     (act_valid_i),
    .act_slot_i      (slot_count_q),
    .late_valid_i    (late_valid_i),
    .late_slot_i     (late_slot_i),
    .desc_idx_o      (desc_idx),
    .desc_i          (desc),
    .cand_idx_o      (cand_idx),
    .cand_i          (cand),
    .rnti_set_i      (rnti_set),
    .rnti_pool_i     (rnti_pool),
    .screen_i        (screen),
    .dec_coreset_i   (dec_coreset),
    .cce_valid_i     (cce_valid_q),
    .cce_zero_i      (cce_zero_q),
    .cce_sat_i       (cce_sat_q),
    .job_valid_o     (job_valid),
    .job_o           (job),
    .job_ready_i     (job_ready),
    .abort_o         (abort),
    .report_valid_i  (report_valid),
    .report_i        (report),
    .rec_valid_o     (rec_valid),
    .rec_ready_i     (rec_ready),
    .rec_o           (rec),
    .cur_slot_o      (cur_slot),
    .cur_slot_valid_o(cur_slot_valid),
    .err_set_o       (err_set),
    .abort_rec_o     (abort_rec),
    .overrun_o       (overrun),
    .busy_o          (busy)
  );

`include "umt_fv_reset.svh"

  // tables and bank flags as the scheduler sees them, fixed for a slot at its tick
  localparam logic [NUM_RNTI-1:0] RNTI_KEEP = NUM_RNTI'((64'(1) << RNTI_LIMIT) - 1);
  localparam logic [CINIT_W-1:0] CINIT_KEEP = CINIT_W'((64'(1) << CINIT_BITS) - 1);
  localparam logic [V_MASK_W-1:0] V_KEEP = V_MASK_W'((64'(1) << V_LIMIT) - 1);

  always_ff @(posedge clk_i) begin
    if (slot_tick_i) begin
      desc_table_q <= desc_table_i;
      cand_table_q <= cand_table_i;
      rnti_set_q <= rnti_set_i;
      rnti_pool_q <= rnti_pool_i;
      screen_q <= screen_i;
      dec_coreset_q <= dec_coreset_i;
      cce_valid_q <= cce_valid_i;
      cce_zero_q <= cce_zero_i;
      cce_sat_q <= cce_sat_i;
    end
  end

  // narrowing is applied after the holding registers, so the solver sees constants
  always_comb begin
    desc = desc_held;
    desc.cinit = desc_held.cinit & CINIT_KEEP;
    desc.v_mask = desc_held.v_mask & V_KEEP;
    for (int s = 0; s < NUM_RNTI_SETS; s++) begin
      rnti_set[s] = rnti_set_q[s] & RNTI_KEEP;
    end
    for (int r = 0; r < NUM_RNTI; r++) begin
      rnti_pool[r].valid = rnti_pool_q[r].valid;
      rnti_pool[r].value = PASS_DATA ? rnti_pool_q[r].value : '0;
    end
    screen = PASS_DATA ? screen_q : '0;
    for (int c = 0; c < NUM_CELLS; c++) begin
      dec_coreset[c] = PASS_DATA ? dec_coreset_q[c] : '0;
      dec_coreset[c].base16 = dec_coreset_q[c].base16;
      dec_coreset[c].num_cce = dec_coreset_q[c].num_cce;
      dec_coreset[c].pbch = dec_coreset_q[c].pbch;
    end
  end

  if (DESC_COUNT > 1) begin : g_desc_pick
    assign desc_held = desc_table_q[desc_idx[$clog2(DESC_COUNT)-1:0]];
  end else begin : g_desc_one
    assign desc_held = desc_table_q[0];
  end
  // the register block registers the candidate read
  if (CAND_COUNT > 1) begin : g_cand_pick
    always_ff @(posedge clk_i) cand <= cand_table_q[cand_idx[$clog2(CAND_COUNT)-1:0]];
  end else begin : g_cand_one
    always_ff @(posedge clk_i) cand <= cand_table_q[0];
  end

  // slot numbers and tick spacing
  logic [WAIT_W-1:0] since_tick_q;
  logic tick_seen_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_count_q <= '0;
      since_tick_q <= '0;
      tick_seen_q <= 1'b0;
    end else begin
      if (slot_tick_i) begin
        slot_count_q <= slot_t'(SLOT_BITS'(slot_count_q + 1'b1));
        since_tick_q <= '0;
        tick_seen_q <= 1'b1;
      end else if (since_tick_q != '1) begin
        since_tick_q <= since_tick_q + 1'b1;
      end
    end
  end

  tick_spacing_a : assume property (@(posedge clk_i)
      !rst_ni || !slot_tick_i || !tick_seen_q || since_tick_q >= WAIT_W'(TICK_MIN - 1));
  if (TICK_MAX != 0) begin : g_tick_max
    tick_max_a : assume property (@(posedge clk_i)
        !rst_ni || slot_tick_i || (tick_seen_q && since_tick_q < WAIT_W'(TICK_MAX - 1)));
  end
  desc_limit_a : assume property (@(posedge clk_i)
      32'(desc_idx) < DESC_LIMIT || !desc.valid);
  cand_limit_a : assume property (@(posedge clk_i) 32'(desc.cand_count) <= CAND_LIMIT);

  // record output, ready within READY_BOUND cycles when that is set
  logic [WAIT_W-1:0] ready_wait_q;

  assign rec_ready = rec_ready_i || FREE_RUN ||
                     (READY_BOUND != 0 && ready_wait_q >= WAIT_W'(READY_BOUND));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ready_wait_q <= '0;
    end else begin
      ready_wait_q <= rec_ready ? '0 : ready_wait_q + 1'b1;
    end
  end

  // engines: setup, decode and verdict stages, aborts reported one cycle after abort_o
  held_t [NUM_ENGINES-1:0] setup_q, decode_q, verdict_q;
  held_t [NUM_ENGINES-1:0] setup_abort_q, decode_abort_q;
  logic [NUM_ENGINES-1:0][WAIT_W-1:0] setup_age_q, decode_age_q, verdict_age_q;
  logic [NUM_ENGINES-1:0] accept, setup_move, decode_move, verdict_done;

  function automatic logic forced(logic [WAIT_W-1:0] age);
    return ENGINE_BOUND != 0 && age >= WAIT_W'(ENGINE_BOUND);
  endfunction

  always_comb begin
    for (int e = 0; e < NUM_ENGINES; e++) begin
      job_ready[e] = (engine_free_i[e] || FREE_RUN) && !setup_q[e].valid;
      accept[e] = job_valid[e] && job_ready[e];
      setup_move[e] = setup_q[e].valid && !decode_q[e].valid && !abort &&
                      (setup_go_i[e] || FREE_RUN || forced(setup_age_q[e]));
      decode_move[e] = decode_q[e].valid && !verdict_q[e].valid && !abort &&
                       (decode_go_i[e] || FREE_RUN || forced(decode_age_q[e]));
      verdict_done[e] = verdict_q[e].valid &&
                        (verdict_go_i[e] || FREE_RUN || forced(verdict_age_q[e]));

      report_valid[e][0] = verdict_done[e];
      report[e][0] = '{aborted: 1'b0, stage: ABORT_QUEUED, slot_parity: verdict_q[e].parity,
                       dec_idx: verdict_q[e].idx};
      report_valid[e][1] = setup_abort_q[e].valid;
      report[e][1] = '{aborted: 1'b1, stage: ABORT_SETUP, slot_parity: setup_abort_q[e].parity,
                       dec_idx: setup_abort_q[e].idx};
      report_valid[e][2] = decode_abort_q[e].valid;
      report[e][2] = '{aborted: 1'b1, stage: ABORT_DECODE, slot_parity: decode_abort_q[e].parity,
                       dec_idx: decode_abort_q[e].idx};
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      setup_q <= '0;
      decode_q <= '0;
      verdict_q <= '0;
      setup_abort_q <= '0;
      decode_abort_q <= '0;
      setup_age_q <= '0;
      decode_age_q <= '0;
      verdict_age_q <= '0;
    end else begin
      for (int e = 0; e < NUM_ENGINES; e++) begin
        setup_abort_q[e] <= '0;
        decode_abort_q[e] <= '0;

        if (verdict_done[e]) begin
          verdict_q[e].valid <= 1'b0;
        end
        if (decode_move[e]) begin
          verdict_q[e] <= decode_q[e];
          decode_q[e].valid <= 1'b0;
        end
        if (setup_move[e]) begin
          decode_q[e] <= setup_q[e];
          setup_q[e].valid <= 1'b0;
        end
        if (accept[e]) begin
          setup_q[e] <= '{valid: 1'b1, slot: job.slot, parity: job.slot_parity, idx: job.dec_idx};
        end

        if (abort) begin
          setup_abort_q[e] <= accept[e] ?
              '{valid: 1'b1, slot: job.slot, parity: job.slot_parity, idx: job.dec_idx} :
              setup_q[e];
          decode_abort_q[e] <= decode_q[e];
          setup_q[e].valid <= 1'b0;
          decode_q[e].valid <= 1'b0;
        end

        setup_age_q[e] <= (setup_q[e].valid && !setup_move[e] && !abort) ? setup_age_q[e] + 1'b1 : '0;
        decode_age_q[e] <= (decode_q[e].valid && !decode_move[e] && !abort) ?
                           decode_age_q[e] + 1'b1 : '0;
        verdict_age_q[e] <= (verdict_q[e].valid && !verdict_done[e]) ? verdict_age_q[e] + 1'b1 : '0;
      end
    end
  end

  // jobs dispatched, per slot context
  logic job_fire;
  logic [1:0][DECODE_COUNT-1:0] sent_q;
  logic [1:0] sent_valid_q;
  slot_t [1:0] sent_slot_q;
  logic sent_fresh;
  logic sent_twice;
  logic idx_in_range;

  assign job_fire = |(job_valid & job_ready);
  assign idx_in_range = 32'(job.dec_idx) < DECODE_COUNT;
  assign sent_fresh = !sent_valid_q[job.slot_parity] || sent_slot_q[job.slot_parity] != job.slot;
  assign sent_twice = !sent_fresh && sent_q[job.slot_parity][DEC_IDX_W'(job.dec_idx)];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sent_q <= '0;
      sent_valid_q <= '0;
      sent_slot_q <= '0;
    end else if (job_fire) begin
      if (sent_fresh) begin
        sent_q[job.slot_parity] <= '0;
      end
      sent_q[job.slot_parity][DEC_IDX_W'(job.dec_idx)] <= 1'b1;
      sent_valid_q[job.slot_parity] <= 1'b1;
      sent_slot_q[job.slot_parity] <= job.slot;
    end
  end

  // candidates dispatched in the current slot
  dec_entry_t job_entry;
  cand_key_t job_key;
  cand_key_t [TRACK_DEPTH-1:0] key_q;
  logic [TRACK_W-1:0] key_count_q;
  slot_t key_slot_q;
  logic key_repeat;

  assign job_key = key_of(job_entry);

  always_comb begin
    key_repeat = 1'b0;
    for (int i = 0; i < TRACK_DEPTH; i++) begin
      if (TRACK_W'(i) < key_count_q && key_q[i] == job_key && key_slot_q == job.slot) begin
        key_repeat = 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      key_q <= '0;
      key_count_q <= '0;
      key_slot_q <= '0;
    end else if (job_fire) begin
      if (key_slot_q != job.slot) begin
        key_q[0] <= job_key;
        key_count_q <= TRACK_W'(1);
        key_slot_q <= job.slot;
      end else if (key_count_q != TRACK_W'(TRACK_DEPTH)) begin
        key_q[key_count_q] <= job_key;
        key_count_q <= key_count_q + 1'b1;
      end
    end
  end

  // a pbch job carries the fixed pbch fields, a pdcch job v 0, and no pdcch job of a slot
  // follows one of its pbch jobs
  logic pbch_sent_q;
  slot_t pbch_slot_q;
  logic job_mode_ok;
  logic pbch_last_ok;

  assign job_mode_ok = job.pbch ? (job.al == PBCH_AL && job.dci_size == A_W'(PBCH_A) &&
                                   job.rnti_mask == '0) : (job.v == '0);
  assign pbch_last_ok = job.pbch || !pbch_sent_q || pbch_slot_q != job.slot;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pbch_sent_q <= 1'b0;
      pbch_slot_q <= '0;
    end else if (job_fire && job.pbch) begin
      pbch_sent_q <= 1'b1;
      pbch_slot_q <= job.slot;
    end
  end

  // valid pairs of the slot being enumerated, taken at the enumeration output and merged by
  // key; a job must carry exactly the merged rnti mask, owners and descriptors of its key
  sched_pair_t pair;
  logic pair_take;
  logic pair_found;
  logic [TRACK_W-1:0] pair_index;
  umt_sched_pkg::decode_t pair_word;
  logic pair_full;
  logic pair_overflow;
  logic job_found;
  umt_sched_pkg::decode_t job_word;
  logic merge_ok;

  assign pair = u_dut.pair;
  assign pair_take = u_dut.pair_take && (pair.reason == SKIP_NONE);

  always_comb begin
    job_entry = '0;
    job_entry.cell_id = job.cell_id;
    job_entry.first_cce = job.first_cce;
    job_entry.al = job.al;
    job_entry.dci_size = job.dci_size;
    job_entry.cinit = job.cinit;
    job_entry.pbch = job.pbch;
    job_entry.v = job.v;
  end

  umt_fv_merge_ref #(
    .TRACK_DEPTH(TRACK_DEPTH)
  ) u_merge_ref (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .clear_i     (u_dut.enum_start),
    .take_i      (pair_take),
    .entry_i     (pair.entry),
    .look_i      (job_entry),
    .found_o     (pair_found),
    .index_o     (pair_index),
    .word_o      (pair_word),
    .full_o      (pair_full),
    .overflow_o  (pair_overflow),
    .look_found_o(job_found),
    .look_word_o (job_word)
  );

  always_comb begin
    merge_ok = pair_overflow ||
               (job_found && job.rnti_mask == job_word.entry.rnti_mask &&
                job.desc_mask == DESC_MASK_W'(job_word.merge.desc_mask) &&
                job.rnti_multi == job_word.merge.rnti_multi);
    for (int r = 0; r < NUM_RNTI; r++) begin
      if (job.rnti_mask[r] && job.rnti_owner[r] != job_word.merge.rnti_owner[r]) begin
        merge_ok = merge_ok && pair_overflow;
      end
    end
  end

  // slot end queued: cur_slot_o leaves a slot
  logic cur_valid_q;
  slot_t cur_slot_q;
  logic slot_left;
  logic left_outstanding;

  assign slot_left = cur_valid_q && (!cur_slot_valid || cur_slot != cur_slot_q);

  always_comb begin
    left_outstanding = 1'b0;
    for (int e = 0; e < NUM_ENGINES; e++) begin
      if ((setup_q[e].valid && setup_q[e].slot == cur_slot_q) ||
          (decode_q[e].valid && decode_q[e].slot == cur_slot_q) ||
          (verdict_q[e].valid && verdict_q[e].slot == cur_slot_q) ||
          (setup_abort_q[e].valid && setup_abort_q[e].slot == cur_slot_q) ||
          (decode_abort_q[e].valid && decode_abort_q[e].slot == cur_slot_q)) begin
        left_outstanding = 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cur_valid_q <= 1'b0;
      cur_slot_q <= '0;
    end else begin
      cur_valid_q <= cur_slot_valid;
      cur_slot_q <= cur_slot;
    end
  end

  // record stream of the scheduler
  rec_slot_end_t rec_end;
  logic rec_pop;
  logic rec_is_end;
  logic open_valid_q;
  slot_t open_slot_q;
  logic end_seen_q;
  slot_t end_slot_q;
  logic [FIELD_W-1:0] skips_seen_q;
  logic [FIELD_W-1:0] aborts_seen_q;
  logic [3:0][FIELD_W-1:0] dones_q;
  logic rec_type_ok;
  logic rec_slot_ok;
  logic rec_order_ok;
  logic end_order_ok;
  logic end_counts_ok;
  logic end_outstanding;
  logic [SLOT_BITS-1:0] end_step;

  assign rec_end = rec_slot_end_t'(rec);
  assign rec_pop = rec_valid && rec_ready;
  assign rec_is_end = (rec_end.hdr.rec_type == REC_SLOT_END);
  assign rec_type_ok = rec_is_end || rec_end.hdr.rec_type == REC_SKIP ||
                       rec_end.hdr.rec_type == REC_ABORT;
  assign rec_slot_ok = !open_valid_q || rec_end.hdr.slot == open_slot_q;
  assign rec_order_ok = rec_end.hdr.rec_type != REC_SKIP || aborts_seen_q == '0;

  // skip and abort records of pbch pairs: AL8, A = 32, no size select, no rntis
  rec_skip_t rec_skip;
  rec_abort_t rec_abort;
  logic rec_mode_ok;

  assign rec_skip = rec_skip_t'(rec);
  assign rec_abort = rec_abort_t'(rec);

  always_comb begin
    rec_mode_ok = 1'b1;
    if (rec_end.hdr.rec_type == REC_SKIP) begin
      rec_mode_ok = rec_skip.pbch ? (rec_skip.cand.al == PBCH_AL &&
                                     rec_skip.cand.dci_size == A_W'(PBCH_A) && !rec_skip.size_sel) :
                                    (rec_skip.v == '0);
    end
    if (rec_end.hdr.rec_type == REC_ABORT) begin
      rec_mode_ok = rec_abort.pbch ? (rec_abort.cand.al == PBCH_AL &&
                                      rec_abort.cand.dci_size == A_W'(PBCH_A) &&
                                      rec_abort.rnti_mask == '0) : (rec_abort.v == '0);
    end
  end
  assign end_step = SLOT_BITS'(rec_end.hdr.slot - end_slot_q);
  assign end_order_ok = !end_seen_q || (end_step != '0 && !end_step[SLOT_BITS-1]);
  assign end_counts_ok = rec_end.skips == skips_seen_q && rec_end.aborts == aborts_seen_q &&
                         rec_end.decodes == dones_q[rec_end.hdr.slot[1:0]] + aborts_seen_q;

  always_comb begin
    end_outstanding = 1'b0;
    for (int e = 0; e < NUM_ENGINES; e++) begin
      if ((setup_q[e].valid && setup_q[e].slot == rec_end.hdr.slot) ||
          (decode_q[e].valid && decode_q[e].slot == rec_end.hdr.slot) ||
          (verdict_q[e].valid && verdict_q[e].slot == rec_end.hdr.slot) ||
          (setup_abort_q[e].valid && setup_abort_q[e].slot == rec_end.hdr.slot) ||
          (decode_abort_q[e].valid && decode_abort_q[e].slot == rec_end.hdr.slot)) begin
        end_outstanding = 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_valid_q <= 1'b0;
      open_slot_q <= '0;
      end_seen_q <= 1'b0;
      end_slot_q <= '0;
      skips_seen_q <= '0;
      aborts_seen_q <= '0;
      dones_q <= '0;
    end else begin
      for (int e = 0; e < NUM_ENGINES; e++) begin
        if (verdict_done[e]) begin
          dones_q[verdict_q[e].slot[1:0]] <= dones_q[verdict_q[e].slot[1:0]] + 1'b1;
        end
      end
      if (rec_pop) begin
        if (rec_is_end) begin
          open_valid_q <= 1'b0;
          end_seen_q <= 1'b1;
          end_slot_q <= rec_end.hdr.slot;
          skips_seen_q <= '0;
          aborts_seen_q <= '0;
          dones_q[rec_end.hdr.slot[1:0]] <= '0;
        end else begin
          open_valid_q <= 1'b1;
          open_slot_q <= rec_end.hdr.slot;
          if (rec_end.hdr.rec_type == REC_SKIP) begin
            skips_seen_q <= skips_seen_q + 1'b1;
          end
          if (rec_end.hdr.rec_type == REC_ABORT) begin
            aborts_seen_q <= aborts_seen_q + 1'b1;
          end
        end
      end
    end
  end

  // slots seen through to their slot end, for the covers of a whole slot
  logic [3:0] slot_sent_q;
  logic [3:0] slot_aborted_q;
  logic ended_sent_q;
  logic ended_aborted_q;
  logic next_first_job;

  assign next_first_job = job_fire && sent_fresh && ended_sent_q && end_seen_q &&
                          job.slot == end_slot_q + 1'b1;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_sent_q <= '0;
      slot_aborted_q <= '0;
      ended_sent_q <= 1'b0;
      ended_aborted_q <= 1'b0;
    end else begin
      if (job_fire) begin
        slot_sent_q[job.slot[1:0]] <= 1'b1;
      end
      for (int e = 0; e < NUM_ENGINES; e++) begin
        if (setup_abort_q[e].valid) begin
          slot_aborted_q[setup_abort_q[e].slot[1:0]] <= 1'b1;
        end
        if (decode_abort_q[e].valid) begin
          slot_aborted_q[decode_abort_q[e].slot[1:0]] <= 1'b1;
        end
      end
      if (rec_pop && rec_is_end) begin
        ended_sent_q <= slot_sent_q[rec_end.hdr.slot[1:0]];
        ended_aborted_q <= slot_aborted_q[rec_end.hdr.slot[1:0]];
        slot_sent_q[rec_end.hdr.slot[1:0]] <= 1'b0;
        slot_aborted_q[rec_end.hdr.slot[1:0]] <= 1'b0;
      end
    end
  end

  // enumeration against the skip store stall
  localparam int unsigned PAIR_BUDGET = 2 * CAND_COUNT;
  localparam int unsigned SKIP_DEPTH = 4 * CAND_COUNT;
  // read_slang takes no hierarchical reference to the enum members of a module, so the
  // walker and emitter state encodings are repeated here
  localparam logic [2:0] WALK_IDLE = 3'd0;
  localparam logic [2:0] WALK_PAIRS = 3'd2;
  localparam logic [2:0] EMIT_IDLE = 3'd0;
  localparam logic [2:0] EMIT_SKIP_READ = 3'd1;
  localparam logic [2:0] EMIT_SKIP_PUSH = 3'd2;
  localparam logic [1:0] DISP_OFFER = 2'd3;

  logic [2:0] walk_state;
  logic [2:0] emit_state;
  logic emit_ctx;
  logic enum_ctx;
  logic walker_pair;
  logic walker_held;
  logic [1:0][31:0] skip_pending;
  logic [1:0][31:0] ctx_pairs;
  logic [31:0] walker_pairs;
  logic [31:0] skip_left;
  logic store_ok;
  logic walker_ok;
  logic contexts_ok;
  logic dispatch_ok;
  logic emitter_ok;
  logic other_ok;

  assign walk_state = 3'(u_dut.u_enum.state_q);
  assign emit_state = 3'(u_dut.u_close.state_q);
  assign emit_ctx = u_dut.u_close.ctx_q;
  assign enum_ctx = u_dut.enum_buf_q;
  assign walker_pairs = 32'(u_dut.u_enum.pairs_q);
  assign skip_left = 32'(u_dut.u_close.left_q);

  // a walker at its budget goes on to drain whatever the stall, so it holds no pair
  assign walker_pair = u_dut.pair_valid || u_dut.u_enum.s1_valid_q ||
                       (walk_state == WALK_PAIRS && walker_pairs != PAIR_BUDGET);
  assign walker_held = u_dut.pair_stall && walker_pair;

  // skip entries of each context still in the store
  always_comb begin
    for (int b = 0; b < 2; b++) begin
      ctx_pairs[b] = 32'(u_dut.ctx_pairs_q[b]);
      case (u_dut.ctx_state_q[b])
        umt_sched_pkg::CTX_START, umt_sched_pkg::CTX_ENUM, umt_sched_pkg::CTX_RUN,
        umt_sched_pkg::CTX_CLOSE: skip_pending[b] = 32'(u_dut.ctx_skips_q[b]);
        umt_sched_pkg::CTX_EMIT: begin
          if (emit_state == EMIT_SKIP_READ) begin
            skip_pending[b] = skip_left;
          end else if (emit_state == EMIT_SKIP_PUSH) begin
            skip_pending[b] = skip_left - 1;
          end else begin
            skip_pending[b] = '0;
          end
        end
        default: skip_pending[b] = '0;
      endcase
    end
  end

  // invariants that the hold proof rests on
  assign store_ok = 32'(u_dut.u_close.skip_count_q) == skip_pending[0] + skip_pending[1];

  assign walker_ok = (walk_state == WALK_IDLE) ?
      !u_dut.pair_valid && !u_dut.u_enum.s1_valid_q :
      (walker_pairs <= PAIR_BUDGET && u_dut.ctx_state_q[enum_ctx] == umt_sched_pkg::CTX_ENUM &&
       ctx_pairs[enum_ctx] + 32'(u_dut.u_enum.s1_valid_q) + 32'(u_dut.pair_valid) +
       32'(u_dut.merge_pair_done) == walker_pairs);

  always_comb begin
    contexts_ok = !u_dut.merge_pair_done ||
                  u_dut.ctx_state_q[enum_ctx] == umt_sched_pkg::CTX_ENUM;
    contexts_ok = contexts_ok && ctx_pairs[enum_ctx] + 32'(u_dut.merge_pair_done) <= PAIR_BUDGET &&
                  !(u_dut.ctx_running[0] && u_dut.ctx_running[1]) &&
                  !(u_dut.ctx_closing[0] && !u_dut.ctx_deadline_q[0] &&
                    u_dut.ctx_closing[1] && !u_dut.ctx_deadline_q[1]);
    for (int b = 0; b < 2; b++) begin
      contexts_ok = contexts_ok && 32'(u_dut.ctx_decodes_q[b]) <= DECODE_COUNT &&
                    u_dut.ctx_state_q[b] <= umt_sched_pkg::CTX_EMIT;
      if (u_dut.ctx_live[b]) begin
        contexts_ok = contexts_ok && ctx_pairs[b] <= PAIR_BUDGET &&
                      ctx_pairs[b] == 32'(u_dut.ctx_skips_q[b]) + 32'(u_dut.ctx_decodes_q[b]) +
                      32'(u_dut.ctx_merged_q[b]) &&
                      (u_dut.sent_q[b] & ~u_dut.listed[b]) == '0;
      end
      if (u_dut.ctx_running[b] && u_dut.ctx_closing[1 - b]) begin
        contexts_ok = contexts_ok && u_dut.ctx_deadline_q[1 - b];
      end
    end
    if (u_dut.start_pending_q) begin
      contexts_ok = contexts_ok && u_dut.newest_q == u_dut.start_buf_q &&
                    u_dut.ctx_state_q[u_dut.start_buf_q] == umt_sched_pkg::CTX_START;
    end
  end

  // dispatch offers listed decodes only, so a slot without decodes has nothing in flight
  always_comb begin
    dispatch_ok = 1'b1;
    for (int b = 0; b < 2; b++) begin
      for (int list = 0; list < umt_sched_pkg::NUM_LISTS; list++) begin
        if (u_dut.ctx_live[b] && u_dut.u_dispatch.list_used_q[b][list]) begin
          dispatch_ok = dispatch_ok &&
              32'(u_dut.u_dispatch.head_q[b][list]) < 32'(u_dut.ctx_decodes_q[b]) &&
              32'(u_dut.u_dispatch.tail_q[b][list]) < 32'(u_dut.ctx_decodes_q[b]);
        end
      end
      if (u_dut.ctx_live[b] && u_dut.ctx_decodes_q[b] != '0) begin
        dispatch_ok = dispatch_ok && u_dut.u_dispatch.list_used_q[b] != '0;
      end
    end
    if (u_dut.disp_active) begin
      dispatch_ok = dispatch_ok &&
          u_dut.ctx_state_q[u_dut.disp_ctx] == umt_sched_pkg::CTX_RUN &&
          32'(u_dut.u_dispatch.list_q) < umt_sched_pkg::NUM_LISTS &&
          u_dut.u_dispatch.list_used_q[u_dut.disp_ctx][u_dut.u_dispatch.list_q] &&
          32'(u_dut.u_dispatch.idx_q) < 32'(u_dut.ctx_decodes_q[u_dut.disp_ctx]) &&
          (2'(u_dut.u_dispatch.state_q) != DISP_OFFER ||
           32'(u_dut.u_dispatch.job_idx_q) < 32'(u_dut.ctx_decodes_q[u_dut.disp_ctx]));
    end
  end

  assign emitter_ok = (emit_state != EMIT_IDLE) ==
                      (u_dut.ctx_state_q[emit_ctx] == umt_sched_pkg::CTX_EMIT) &&
                      u_dut.ctx_state_q[!emit_ctx] != umt_sched_pkg::CTX_EMIT &&
                      (emit_state != EMIT_SKIP_READ && emit_state != EMIT_SKIP_PUSH ||
                       skip_left != 0 && skip_left <= 32'(u_dut.ctx_skips_q[emit_ctx]));

  // once the walker has a pair, the other slot has read at least one of its own entries or
  // has a decode
  assign other_ok = !walker_pair || skip_pending[!enum_ctx] < PAIR_BUDGET;

  // properties, one expression each
  walker_not_held_a : assert property (@(posedge clk_i) !rst_ni || !walker_held);
  hold_store_a : assert property (@(posedge clk_i) !rst_ni || store_ok);
  hold_walker_a : assert property (@(posedge clk_i) !rst_ni || walker_ok);
  hold_contexts_a : assert property (@(posedge clk_i) !rst_ni || contexts_ok);
  hold_dispatch_a : assert property (@(posedge clk_i) !rst_ni || dispatch_ok);
  hold_emitter_a : assert property (@(posedge clk_i) !rst_ni || emitter_ok);
  hold_other_a : assert property (@(posedge clk_i) !rst_ni || other_ok);
  no_dispatch_at_tick_a : assert property (@(posedge clk_i)
      !rst_ni || !slot_tick_i || job_valid == '0);
  one_offer_a : assert property (@(posedge clk_i)
      !rst_ni || (job_valid & (job_valid - 1'b1)) == '0);
  dispatch_in_range_a : assert property (@(posedge clk_i) !rst_ni || !job_fire || idx_in_range);
  dispatch_once_a : assert property (@(posedge clk_i) !rst_ni || !job_fire || !sent_twice);
  reported_before_end_a : assert property (@(posedge clk_i)
      !rst_ni || !slot_left || !left_outstanding);
  end_after_reports_a : assert property (@(posedge clk_i)
      !rst_ni || !rec_pop || !rec_is_end || !end_outstanding);
  record_type_a : assert property (@(posedge clk_i) !rst_ni || !rec_pop || rec_type_ok);
  record_slot_a : assert property (@(posedge clk_i) !rst_ni || !rec_pop || rec_slot_ok);
  record_order_a : assert property (@(posedge clk_i) !rst_ni || !rec_pop || rec_order_ok);
  record_mode_a : assert property (@(posedge clk_i) !rst_ni || !rec_pop || rec_mode_ok);
  job_mode_a : assert property (@(posedge clk_i) !rst_ni || !job_fire || job_mode_ok);
  pbch_last_a : assert property (@(posedge clk_i) !rst_ni || !job_fire || pbch_last_ok);
  end_order_a : assert property (@(posedge clk_i)
      !rst_ni || !rec_pop || !rec_is_end || end_order_ok);
  end_counts_a : assert property (@(posedge clk_i)
      !rst_ni || !rec_pop || !rec_is_end || end_counts_ok);
  if (END_BOUND != 0) begin : g_progress
    end_in_time_a : assert property (@(posedge clk_i)
        !rst_ni || !tick_seen_q || since_tick_q < WAIT_W'(END_BOUND) || !cur_slot_valid ||
        cur_slot == slot_count_q);
  end

`ifdef UMT_FV_MERGE
  merged_once_a : assert property (@(posedge clk_i) !rst_ni || !job_fire || !key_repeat);
  merged_rntis_a : assert property (@(posedge clk_i) !rst_ni || !job_fire || merge_ok);
`endif

  // reachability
  end_with_abort_r : cover property (@(posedge clk_i)
      rst_ni && rec_pop && rec_is_end && rec_end.aborts != '0 && dones_q[rec_end.hdr.slot[1:0]] != '0);
  end_with_skip_r : cover property (@(posedge clk_i)
      rst_ni && rec_pop && rec_is_end && rec_end.skips != '0);
  two_slots_r : cover property (@(posedge clk_i)
      rst_ni && rec_pop && rec_is_end && end_seen_q && rec_end.decodes != '0);
  merged_job_r : cover property (@(posedge clk_i)
      rst_ni && job_fire && (job.desc_mask & (job.desc_mask - 1'b1)) != '0);
  merged_pbch_job_r : cover property (@(posedge clk_i)
      rst_ni && job_fire && job.pbch && (job.desc_mask & (job.desc_mask - 1'b1)) != '0);
  pbch_end_r : cover property (@(posedge clk_i)
      rst_ni && rec_pop && rec_is_end && rec_end.decodes != '0 && pbch_sent_q &&
      pbch_slot_q == rec_end.hdr.slot);
  pbch_abort_r : cover property (@(posedge clk_i)
      rst_ni && rec_pop && rec_end.hdr.rec_type == REC_ABORT && rec_abort.pbch);
  merged_end_r : cover property (@(posedge clk_i)
      rst_ni && rec_pop && rec_is_end && rec_end.merged != '0 && rec_end.aborts != '0);
  next_after_verdict_r : cover property (@(posedge clk_i)
      rst_ni && next_first_job && !ended_aborted_q);
  next_after_abort_r : cover property (@(posedge clk_i)
      rst_ni && next_first_job && ended_aborted_q);
  walker_held_r : cover property (@(posedge clk_i) rst_ni && walker_held);
  store_stalled_r : cover property (@(posedge clk_i) rst_ni && u_dut.pair_stall);
  store_near_stall_r : cover property (@(posedge clk_i)
      rst_ni && u_dut.pair_valid && 32'(u_dut.u_close.skip_count_q) == SKIP_DEPTH - 2);

`ifndef FORMAL
  // the same properties as concurrent assertions
  walker_not_held_c : assert property (@(posedge clk_i) disable iff (!rst_ni)
      u_dut.pair_stall |-> !walker_pair);
  hold_store_c : assert property (@(posedge clk_i) disable iff (!rst_ni) store_ok);
  hold_walker_c : assert property (@(posedge clk_i) disable iff (!rst_ni) walker_ok);
  hold_contexts_c : assert property (@(posedge clk_i) disable iff (!rst_ni) contexts_ok);
  hold_dispatch_c : assert property (@(posedge clk_i) disable iff (!rst_ni) dispatch_ok);
  hold_emitter_c : assert property (@(posedge clk_i) disable iff (!rst_ni) emitter_ok);
  hold_other_c : assert property (@(posedge clk_i) disable iff (!rst_ni)
      walker_pair |-> skip_pending[!enum_ctx] < PAIR_BUDGET);
  no_dispatch_at_tick_c : assert property (@(posedge clk_i) disable iff (!rst_ni)
      slot_tick_i |-> job_valid == '0);
  one_offer_c : assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(job_valid));
  dispatch_in_range_c : assert property (@(posedge clk_i) disable iff (!rst_ni)
      job_fire |-> idx_in_range);
  dispatch_once_c : assert property (@(posedge clk_i) disable iff (!rst_ni)
      job_fire |-> !sent_twice);
  reported_before_end_c : assert property (@(posedge clk_i) disable iff (!rst_ni)
      cur_slot_valid ##1 (!cur_slot_valid || cur_slot != $past(cur_slot)) |-> !left_outstanding);
  end_after_reports_c : assert property (@(posedge clk_i) disable iff (!rst_ni)
      rec_pop && rec_is_end |-> !end_outstanding);
  record_type_c : assert property (@(posedge clk_i) disable iff (!rst_ni) rec_pop |-> rec_type_ok);
  record_slot_c : assert property (@(posedge clk_i) disable iff (!rst_ni) rec_pop |-> rec_slot_ok);
  record_order_c : assert property (@(posedge clk_i) disable iff (!rst_ni)
      rec_pop |-> rec_order_ok);
  record_mode_c : assert property (@(posedge clk_i) disable iff (!rst_ni)
      rec_pop |-> rec_mode_ok);
  job_mode_c : assert property (@(posedge clk_i) disable iff (!rst_ni) job_fire |-> job_mode_ok);
  pbch_last_c : assert property (@(posedge clk_i) disable iff (!rst_ni)
      job_fire |-> pbch_last_ok);
  end_order_c : assert property (@(posedge clk_i) disable iff (!rst_ni)
      rec_pop && rec_is_end |-> end_order_ok);
  end_counts_c : assert property (@(posedge clk_i) disable iff (!rst_ni)
      rec_pop && rec_is_end |-> end_counts_ok);
  if (END_BOUND != 0) begin : g_progress_c
    end_in_time_c : assert property (@(posedge clk_i) disable iff (!rst_ni)
        slot_tick_i ##1 (!slot_tick_i) [*END_BOUND] |-> !cur_slot_valid || cur_slot == slot_count_q);
  end
`ifdef UMT_FV_MERGE
  merged_once_c : assert property (@(posedge clk_i) disable iff (!rst_ni)
      job_fire |-> !key_repeat);
  merged_rntis_c : assert property (@(posedge clk_i) disable iff (!rst_ni)
      job_fire |-> merge_ok);
`endif
`endif

endmodule
