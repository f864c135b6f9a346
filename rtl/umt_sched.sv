module umt_sched
  import umt_pkg::*;
  import umt_sched_pkg::*;
#(
  parameter int unsigned DESC_COUNT = NUM_DESC,
  parameter int unsigned CAND_COUNT = NUM_CAND,
  parameter int unsigned DECODE_COUNT = NUM_DECODES,
  parameter int unsigned CCE_COUNT = BANK_CCES,
  parameter int unsigned CLASS_COUNT = NUM_CLASSES
) (
  input logic clk_i,
  input logic rst_ni,
  input logic slot_tick_i,
  input logic enable_i,

  input logic act_valid_i,
  input slot_t act_slot_i,
  input logic late_valid_i,
  input slot_t late_slot_i,
  output logic [DESC_W-1:0] desc_idx_o,
  input desc_t desc_i,
  output logic [CAND_W-1:0] cand_idx_o,
  input cand_t cand_i,
  input logic [NUM_RNTI_SETS-1:0][NUM_RNTI-1:0] rnti_set_i,
  input rnti_entry_t [NUM_RNTI-1:0] rnti_pool_i,
  input screen_cfg_t screen_i,

  input coreset_t [NUM_CELLS-1:0] dec_coreset_i,
  input logic [CCE_COUNT-1:0] cce_valid_i,
  input logic [CCE_COUNT-1:0] cce_zero_i,
  input logic [CCE_COUNT-1:0] cce_sat_i,

  output logic [NUM_ENGINES-1:0] job_valid_o,
  output job_t job_o,
  input logic [NUM_ENGINES-1:0] job_ready_i,
  output logic abort_o,
  input logic [NUM_ENGINES-1:0][2:0] report_valid_i,
  input report_t [NUM_ENGINES-1:0][2:0] report_i,

  output logic rec_valid_o,
  input logic rec_ready_i,
  output rec_t rec_o,
  output slot_t cur_slot_o,
  output logic cur_slot_valid_o,

  output logic [NUM_ERR-1:0] err_set_o,
  output logic abort_rec_o,
  output logic overrun_o,
  output logic busy_o
);
  `include "umt_assert.svh"

  localparam int unsigned DEC_IDX_W = $clog2(DECODE_COUNT);
  localparam int unsigned DEC_CNT_W = $clog2(DECODE_COUNT + 1);

  // slot contexts
  ctx_state_e [NUM_CTX-1:0] ctx_state_q;
  ctx_state_e [NUM_CTX-1:0] ctx_state_d;
  slot_t [NUM_CTX-1:0] ctx_slot_q;
  slot_t [NUM_CTX-1:0] ctx_slot_d;
  logic [NUM_CTX-1:0] ctx_no_tables_q;
  logic [NUM_CTX-1:0] ctx_enum_cut_q;
  logic [NUM_CTX-1:0] ctx_budget_q;
  logic [NUM_CTX-1:0] ctx_deadline_q;
  logic [NUM_CTX-1:0][DEC_CNT_W-1:0] ctx_decodes_q;
  logic [NUM_CTX-1:0][DEC_CNT_W-1:0] ctx_dispatched_q;
  logic [NUM_CTX-1:0][FIELD_W-1:0] ctx_skips_q;
  logic [NUM_CTX-1:0][FIELD_W-1:0] ctx_pairs_q;
  logic [NUM_CTX-1:0][FIELD_W-1:0] ctx_merged_q;
  ctx_counts_t [NUM_CTX-1:0] ctx_counts;
  logic [NUM_CTX-1:0][DECODE_COUNT-1:0] listed;
  logic [NUM_CTX-1:0][DECODE_COUNT-1:0] abort_todo;
  logic [NUM_CTX-1:0][DECODE_COUNT-1:0] sent_q;
  logic [NUM_CTX-1:0][DECODE_COUNT-1:0] done_q;
  logic [NUM_CTX-1:0][DECODE_COUNT-1:0] aborted_q;
  logic [NUM_CTX-1:0][DECODE_COUNT-1:0] in_decode_q;
  logic newest_q;
  logic newest_d;
  logic oldest;
  logic [NUM_CTX-1:0] ctx_live;
  logic [NUM_CTX-1:0] ctx_finished;
  logic [NUM_CTX-1:0] ctx_closing;
  logic [NUM_CTX-1:0] ctx_running;
  logic [NUM_CTX-1:0] ctx_stale;
  logic [NUM_CTX-1:0] ctx_named;
  logic [NUM_CTX-1:0] ctx_run;
  logic [NUM_CTX-1:0] ctx_disp_start;
  logic [NUM_CTX-1:0] named_d;
  logic oldest_d;

  // slot start and enumeration
  logic start_pending_q;
  logic start_buf_q;
  logic enum_buf_q;
  logic write_buf_q;
  logic enum_start;
  logic enum_kill;
  logic enum_busy;
  logic enum_done;
  logic [1:0] enum_done_q;
  logic enum_budget;
  logic enum_cut;
  logic budget_hit;
  logic pair_valid;
  sched_pair_t pair;
  logic pair_stall;
  logic pair_take;
  logic [7:0] overrun_q;
  logic overrun_now;
  logic closing_any;
  logic start_buf;

  // merge results
  logic merge_pair_done;
  logic merge_new;
  al_e merge_new_al;
  logic merge_new_pbch;
  logic [LIST_W-1:0] merge_new_list;
  logic [DEC_IDX_W-1:0] merge_new_idx;
  logic merge_merged;
  logic merge_skip;
  skip_entry_t merge_skip_entry;
  logic merge_list_full;
  logic merge_invalid;
  logic merge_busy;
  logic merge_re;
  logic [DEC_IDX_W-1:0] merge_raddr;
  logic merge_we;
  logic [DEC_IDX_W-1:0] merge_waddr;
  decode_t merge_wdata;

  // decode list rams
  logic [NUM_CTX-1:0] dec_we;
  logic [NUM_CTX-1:0] dec_re;
  logic [NUM_CTX-1:0][DEC_IDX_W-1:0] dec_raddr;
  logic [NUM_CTX-1:0][$bits(decode_t)-1:0] dec_rdata;

  // dispatch
  logic disp_re;
  logic [DEC_IDX_W-1:0] disp_raddr;
  logic disp_active;
  logic disp_ctx;
  logic job_fire;
  logic [DEC_IDX_W-1:0] job_idx;

  // closing
  logic close_start;
  logic skip_full;
  logic close_re;
  logic [DEC_IDX_W-1:0] close_raddr;
  logic close_active;
  logic close_ctx;
  logic close_end;

  // context views; decodes are appended in index order, so the listed ones are those below
  // the count
  always_comb begin
    for (int b = 0; b < NUM_CTX; b++) begin
      for (int i = 0; i < DECODE_COUNT; i++) begin
        listed[b][i] = (DEC_CNT_W'(i) < ctx_decodes_q[b]);
      end
      abort_todo[b] = listed[b] & ~done_q[b];
      ctx_live[b] = (ctx_state_q[b] != CTX_FREE);
      ctx_finished[b] = &(~sent_q[b] | done_q[b] | aborted_q[b]);
      ctx_closing[b] = (ctx_state_q[b] == CTX_CLOSE) || (ctx_state_q[b] == CTX_EMIT);
      ctx_stale[b] = ctx_closing[b] && ctx_deadline_q[b];
      ctx_named[b] = ctx_live[b] && (ctx_state_q[b] != CTX_START);
      ctx_running[b] = (ctx_state_q[b] == CTX_START) || (ctx_state_q[b] == CTX_ENUM) ||
                       (ctx_state_q[b] == CTX_RUN);
      ctx_run[b] = (ctx_state_q[b] == CTX_RUN);
      ctx_disp_start[b] = ctx_run[b] && (ctx_dispatched_q[b] == '0) && (ctx_decodes_q[b] != '0);

      ctx_counts[b].slot = ctx_slot_q[b];
      ctx_counts[b].no_tables = ctx_no_tables_q[b];
      ctx_counts[b].enum_cut = ctx_enum_cut_q[b];
      ctx_counts[b].budget = ctx_budget_q[b];
      ctx_counts[b].deadline = ctx_deadline_q[b];
      ctx_counts[b].decodes = FIELD_W'(ctx_decodes_q[b]);
      ctx_counts[b].skips = ctx_skips_q[b];
      ctx_counts[b].pairs = ctx_pairs_q[b];
      ctx_counts[b].merged = ctx_merged_q[b];
    end
  end

  assign closing_any = |ctx_stale;

  // a new slot takes the context that is not running
  // with both contexts live the older one is the one not started last
  assign oldest = (ctx_live[0] && ctx_live[1]) ? !newest_q : ctx_live[1];
  assign start_buf = ctx_running[0] ? 1'b1 : (ctx_running[1] ? 1'b0 : !oldest);
  assign overrun_now = slot_tick_i && enable_i && closing_any;
  assign abort_o = slot_tick_i;

  // enumeration
  assign enum_start = start_pending_q && act_valid_i;
  assign enum_kill = slot_tick_i;

  // a deadline before the walk has ended leaves pairs of the slot unenumerated
  assign enum_cut = slot_tick_i && (enum_start || (enum_busy && !enum_done));

  // The budget flag and its error are set together in the cycle after the walk's stop, so
  // a deadline during the drain keeps both.
  assign budget_hit = enum_busy && enum_budget && !ctx_budget_q[enum_buf_q];

  umt_sched_enum #(
    .DESC_COUNT(DESC_COUNT),
    .CAND_COUNT(CAND_COUNT),
    .CCE_COUNT (CCE_COUNT)
  ) u_enum (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .start_i      (enum_start),
    .kill_i       (enum_kill),
    .busy_o       (enum_busy),
    .done_o       (enum_done),
    .budget_o     (enum_budget),
    .desc_idx_o   (desc_idx_o),
    .desc_i       (desc_i),
    .cand_idx_o   (cand_idx_o),
    .cand_i       (cand_i),
    .rnti_set_i   (rnti_set_i),
    .rnti_pool_i  (rnti_pool_i),
    .dec_coreset_i(dec_coreset_i),
    .cce_valid_i  (cce_valid_i),
    .cce_zero_i   (cce_zero_i),
    .cce_sat_i    (cce_sat_i),
    .pair_valid_o (pair_valid),
    .pair_o       (pair),
    .stall_i      (pair_stall)
  );

  assign pair_stall = skip_full;
  assign pair_take = pair_valid && !pair_stall && !enum_kill;

  // class table and merge index
  umt_sched_merge #(
    .DECODE_COUNT(DECODE_COUNT),
    .CCE_COUNT   (CCE_COUNT),
    .CLASS_COUNT (CLASS_COUNT)
  ) u_merge (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .clear_i     (start_pending_q),
    .take_i      (pair_take),
    .pair_i      (pair),
    .decodes_i   (ctx_decodes_q[enum_buf_q]),
    .pair_done_o (merge_pair_done),
    .new_o       (merge_new),
    .new_al_o    (merge_new_al),
    .new_pbch_o  (merge_new_pbch),
    .new_idx_o   (merge_new_idx),
    .merged_o    (merge_merged),
    .skip_valid_o(merge_skip),
    .skip_entry_o(merge_skip_entry),
    .list_full_o (merge_list_full),
    .invalid_o   (merge_invalid),
    .dec_re_o    (merge_re),
    .dec_raddr_o (merge_raddr),
    .dec_rdata_i (decode_t'(dec_rdata[enum_buf_q])),
    .dec_we_o    (merge_we),
    .dec_waddr_o (merge_waddr),
    .dec_wdata_o (merge_wdata),
    .busy_o      (merge_busy)
  );

  // decode lists, one per context; the closing slot, the dispatching slot and the merge
  // never address the same context in one cycle
  // The merge writes a decode two cycles after its lookup, so the last pair before a tick
  // writes after enum_buf_q has passed to the next slot. The write takes the context of
  // the cycle before.
  for (genvar b = 0; b < NUM_CTX; b++) begin : g_dec_ram
    always_comb begin
      dec_we[b] = merge_we && (write_buf_q == 1'(b));
      dec_re[b] = 1'b0;
      dec_raddr[b] = merge_raddr;
      if (close_re && (close_ctx == 1'(b))) begin
        dec_re[b] = 1'b1;
        dec_raddr[b] = close_raddr;
      end else if (disp_re && (disp_ctx == 1'(b))) begin
        dec_re[b] = 1'b1;
        dec_raddr[b] = disp_raddr;
      end else if (merge_re && (enum_buf_q == 1'(b))) begin
        dec_re[b] = 1'b1;
      end
    end

    umt_ram_1r1w #(
      .WIDTH($bits(decode_t)),
      .DEPTH(DECODE_COUNT)
    ) u_dec_ram (
      .clk_i  (clk_i),
      .re_i   (dec_re[b]),
      .raddr_i(dec_raddr[b]),
      .rdata_o(dec_rdata[b]),
      .we_i   (dec_we[b]),
      .waddr_i(merge_waddr),
      .wdata_i(merge_wdata)
    );
  end

  // next context states
  always_comb begin
    ctx_state_d = ctx_state_q;
    ctx_slot_d = ctx_slot_q;
    newest_d = newest_q;

    // tick: the running slot closes and a new one may start
    if (slot_tick_i) begin
      for (int b = 0; b < NUM_CTX; b++) begin
        if (ctx_running[b]) begin
          ctx_state_d[b] = CTX_CLOSE;
        end
      end
      if (enable_i && !closing_any) begin
        ctx_state_d[start_buf] = CTX_START;
        newest_d = start_buf;
      end
    end

    // first cycle after the tick; a second tick in this cycle has already closed the slot
    if (start_pending_q) begin
      ctx_slot_d[start_buf_q] = act_slot_i;
      if (!slot_tick_i) begin
        ctx_state_d[start_buf_q] = act_valid_i ? CTX_ENUM : CTX_RUN;
      end
    end

    // dispatch waits for the last merge to be written
    if (enum_done_q[1] && (ctx_state_q[enum_buf_q] == CTX_ENUM) && !slot_tick_i) begin
      ctx_state_d[enum_buf_q] = CTX_RUN;
    end

    // early close once every decode has finished
    for (int b = 0; b < NUM_CTX; b++) begin
      if (ctx_run[b] && !slot_tick_i && (ctx_dispatched_q[b] == ctx_decodes_q[b]) &&
          ctx_finished[b] && !(disp_active && (disp_ctx == 1'(b)))) begin
        ctx_state_d[b] = CTX_CLOSE;
      end
    end

    // the oldest closing slot emits once its engines are quiet
    if (close_start) begin
      ctx_state_d[oldest] = CTX_EMIT;
    end
    if (close_end) begin
      ctx_state_d[close_ctx] = CTX_FREE;
    end
  end

  // slot contexts
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int b = 0; b < NUM_CTX; b++) begin
        ctx_state_q[b] <= CTX_FREE;
      end
      ctx_slot_q <= '0;
      ctx_no_tables_q <= '0;
      ctx_enum_cut_q <= '0;
      ctx_budget_q <= '0;
      ctx_deadline_q <= '0;
      ctx_decodes_q <= '0;
      ctx_dispatched_q <= '0;
      ctx_skips_q <= '0;
      ctx_pairs_q <= '0;
      ctx_merged_q <= '0;
      sent_q <= '0;
      done_q <= '0;
      aborted_q <= '0;
      in_decode_q <= '0;
      newest_q <= 1'b0;
      start_pending_q <= 1'b0;
      start_buf_q <= 1'b0;
      enum_buf_q <= 1'b0;
      write_buf_q <= 1'b0;
      enum_done_q <= '0;
      overrun_q <= '0;
    end else begin
      ctx_state_q <= ctx_state_d;
      ctx_slot_q <= ctx_slot_d;
      newest_q <= newest_d;
      start_pending_q <= 1'b0;
      write_buf_q <= enum_buf_q;
      enum_done_q <= {enum_done_q[0], enum_done && !slot_tick_i};

      // tick: deadline flags and counters of the new slot
      if (slot_tick_i) begin
        for (int b = 0; b < NUM_CTX; b++) begin
          if (ctx_running[b] || ctx_closing[b]) begin
            ctx_deadline_q[b] <= 1'b1;
          end
          if (ctx_running[b] && enum_cut) begin
            ctx_enum_cut_q[b] <= 1'b1;
          end
        end
        if (enable_i && !closing_any) begin
          ctx_no_tables_q[start_buf] <= 1'b0;
          ctx_enum_cut_q[start_buf] <= 1'b0;
          ctx_budget_q[start_buf] <= 1'b0;
          ctx_deadline_q[start_buf] <= 1'b0;
          ctx_decodes_q[start_buf] <= '0;
          ctx_dispatched_q[start_buf] <= '0;
          ctx_skips_q[start_buf] <= '0;
          ctx_pairs_q[start_buf] <= '0;
          ctx_merged_q[start_buf] <= '0;
          sent_q[start_buf] <= '0;
          done_q[start_buf] <= '0;
          aborted_q[start_buf] <= '0;
          in_decode_q[start_buf] <= '0;
          start_pending_q <= 1'b1;
          start_buf_q <= start_buf;
        end
      end

      // first cycle after the tick: the active tables are visible
      if (start_pending_q) begin
        ctx_no_tables_q[start_buf_q] <= !act_valid_i;
        if (act_valid_i) begin
          enum_buf_q <= start_buf_q;
        end
      end

      // merge outcomes; a pair taken before a tick still completes in its own context
      if (merge_pair_done) begin
        ctx_pairs_q[enum_buf_q] <= ctx_pairs_q[enum_buf_q] + 1'b1;
      end
      if (merge_new) begin
        ctx_decodes_q[enum_buf_q] <= ctx_decodes_q[enum_buf_q] + 1'b1;
      end
      if (merge_merged) begin
        ctx_merged_q[enum_buf_q] <= ctx_merged_q[enum_buf_q] + 1'b1;
      end
      if (merge_skip) begin
        ctx_skips_q[enum_buf_q] <= ctx_skips_q[enum_buf_q] + 1'b1;
      end

      if (budget_hit) begin
        ctx_budget_q[enum_buf_q] <= 1'b1;
      end

      // dispatched jobs
      if (job_fire) begin
        sent_q[disp_ctx][job_idx] <= 1'b1;
        ctx_dispatched_q[disp_ctx] <= ctx_dispatched_q[disp_ctx] + 1'b1;
      end

      // engine reports
      for (int e = 0; e < NUM_ENGINES; e++) begin
        if (report_valid_i[e][0]) begin
          done_q[report_i[e][0].slot_parity][DEC_IDX_W'(report_i[e][0].dec_idx)] <= 1'b1;
        end
        for (int lane = 1; lane < 3; lane++) begin
          if (report_valid_i[e][lane]) begin
            aborted_q[report_i[e][lane].slot_parity][DEC_IDX_W'(report_i[e][lane].dec_idx)] <= 1'b1;
            in_decode_q[report_i[e][lane].slot_parity][DEC_IDX_W'(report_i[e][lane].dec_idx)] <=
                (report_i[e][lane].stage == ABORT_DECODE);
          end
        end
      end

      // overrun count rides on the next slot end
      if (close_end) begin
        overrun_q <= overrun_now ? 8'd1 : 8'd0;
      end else if (overrun_now && (overrun_q != 8'hFF)) begin
        overrun_q <= overrun_q + 1'b1;
      end
    end
  end

  // dispatch, highest aggregation level first and pbch last
  assign merge_new_list = list_of(merge_new_pbch, merge_new_al);

  umt_sched_dispatch #(
    .DECODE_COUNT(DECODE_COUNT)
  ) u_dispatch (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .slot_tick_i  (slot_tick_i),
    .clear_i      (slot_tick_i && enable_i && !closing_any),
    .clear_ctx_i  (start_buf),
    .append_i     (merge_new),
    .append_ctx_i (enum_buf_q),
    .append_list_i(merge_new_list),
    .append_idx_i (merge_new_idx),
    .run_i        (ctx_run),
    .start_i      (ctx_disp_start),
    .ctx_slot_i   (ctx_slot_q),
    .dec_re_o     (disp_re),
    .dec_raddr_o  (disp_raddr),
    .dec_rdata_i  (decode_t'(dec_rdata[disp_ctx])),
    .rnti_pool_i  (rnti_pool_i),
    .dec_coreset_i(dec_coreset_i),
    .screen_i     (screen_i),
    .job_valid_o  (job_valid_o),
    .job_o        (job_o),
    .job_ready_i  (job_ready_i),
    .job_fire_o   (job_fire),
    .job_idx_o    (job_idx),
    .active_o     (disp_active),
    .ctx_o        (disp_ctx)
  );

  // closing: skips, aborts, slot end
  assign close_start = (ctx_state_q[oldest] == CTX_CLOSE) && ctx_finished[oldest] && !close_active;

  umt_sched_close #(
    .CAND_COUNT  (CAND_COUNT),
    .DECODE_COUNT(DECODE_COUNT)
  ) u_close (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .skip_we_i   (merge_skip),
    .skip_entry_i(merge_skip_entry),
    .skip_full_o (skip_full),
    .start_i     (close_start),
    .start_ctx_i (oldest),
    .counts_i    (ctx_counts),
    .abort_todo_i(abort_todo),
    .aborted_i   (aborted_q),
    .in_decode_i (in_decode_q),
    .late_valid_i(late_valid_i),
    .late_slot_i (late_slot_i),
    .overrun_i   (overrun_q),
    .dec_re_o    (close_re),
    .dec_raddr_o (close_raddr),
    .dec_rdata_i (decode_t'(dec_rdata[close_ctx])),
    .rec_valid_o (rec_valid_o),
    .rec_ready_i (rec_ready_i),
    .rec_o       (rec_o),
    .active_o    (close_active),
    .ctx_o       (close_ctx),
    .end_o       (close_end),
    .abort_rec_o (abort_rec_o)
  );

  // the oldest slot without a queued slot end, registered from the next context states
  always_comb begin
    for (int b = 0; b < NUM_CTX; b++) begin
      named_d[b] = (ctx_state_d[b] != CTX_FREE) && (ctx_state_d[b] != CTX_START);
    end
    oldest_d = ((ctx_state_d[0] != CTX_FREE) && (ctx_state_d[1] != CTX_FREE)) ? !newest_d :
               (ctx_state_d[1] != CTX_FREE);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cur_slot_valid_o <= 1'b0;
      cur_slot_o <= '0;
    end else begin
      cur_slot_valid_o <= named_d[oldest_d] || named_d[!oldest_d];
      cur_slot_o <= named_d[oldest_d] ? ctx_slot_d[oldest_d] : ctx_slot_d[!oldest_d];
    end
  end

  // errors
  always_comb begin
    err_set_o = '0;
    err_set_o[ERR_LIST_FULL] = merge_list_full;
    err_set_o[ERR_DESC_INVALID] = merge_invalid;
    err_set_o[ERR_ENUM_BUDGET] = budget_hit;
    err_set_o[ERR_OVERRUN] = overrun_now;
    err_set_o[ERR_ENUM_DEADLINE] = enum_cut;
  end

  assign overrun_o = overrun_now;
  assign busy_o = (|ctx_live) || enum_busy || merge_busy || rec_valid_o || close_active;

  `UMT_ASSERT(dispatch_once, job_fire |-> !sent_q[disp_ctx][job_idx])
  `UMT_ASSERT(dispatch_listed, job_fire |-> listed[disp_ctx][job_idx])
  `UMT_ASSERT(slot_end_after_reports, close_end |-> ctx_finished[close_ctx])
  `UMT_ASSERT(cur_slot_oldest, (cur_slot_valid_o == (ctx_named[oldest] || ctx_named[!oldest])) &&
                              (cur_slot_o == (ctx_named[oldest] ? ctx_slot_q[oldest] :
                                                                  ctx_slot_q[!oldest])))
  `UMT_ASSERT(one_running_slot, !(ctx_running[0] && ctx_running[1]))
  `UMT_ASSERT(merge_done_before_dispatch, merge_busy |-> !(disp_active && (disp_ctx == enum_buf_q)))
  `UMT_ASSERT(pairs_accounted, merge_pair_done |-> $onehot({merge_new, merge_merged, merge_skip}))
  `UMT_ASSERT(merge_written_before_close, merge_we |-> !(close_re && (close_ctx == write_buf_q)))
  `UMT_ASSERT(ram_one_reader, $onehot0({close_re && (close_ctx == enum_buf_q),
                                        disp_re && (disp_ctx == enum_buf_q),
                                        merge_re}))

endmodule
