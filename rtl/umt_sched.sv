module umt_sched
  import umt_pkg::*;
(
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
  input logic [BANK_CCES-1:0] cce_valid_i,
  input logic [BANK_CCES-1:0] cce_zero_i,
  input logic [BANK_CCES-1:0] cce_sat_i,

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

  localparam int unsigned NUM_CTX = 2;
  localparam int unsigned NUM_AL = 5;
  localparam int unsigned NUM_CLASSES = 8;
  localparam int unsigned DEC_CNT_W = $clog2(NUM_DECODES + 1);
  localparam int unsigned DEC_IDX_W = $clog2(NUM_DECODES);
  localparam int unsigned SKIP_DEPTH = 4 * NUM_CAND;
  localparam int unsigned SKIP_PTR_W = $clog2(SKIP_DEPTH);
  localparam int unsigned SKIP_CNT_W = $clog2(SKIP_DEPTH + 1);
  localparam int unsigned FIELD_W = 10;
  localparam int unsigned CELL_IDX_W = (NUM_CELLS > 1) ? $clog2(NUM_CELLS) : 1;

  typedef enum logic [2:0] {
    CTX_FREE,
    CTX_START,
    CTX_ENUM,
    CTX_RUN,
    CTX_CLOSE,
    CTX_EMIT
  } ctx_state_e;

  typedef enum logic [2:0] {
    DISP_IDLE,
    DISP_READ,
    DISP_LOAD,
    DISP_OFFER
  } disp_state_e;

  typedef enum logic [2:0] {
    EMIT_IDLE,
    EMIT_SKIP_READ,
    EMIT_SKIP_PUSH,
    EMIT_ABORT_FIND,
    EMIT_ABORT_READ,
    EMIT_ABORT_PUSH,
    EMIT_END
  } emit_state_e;

  typedef struct packed {
    rec_cand_t cand;
    logic [CAND_W-1:0] cand_idx;
    logic size_sel;
    skip_e reason;
  } skip_entry_t;

  // slot contexts
  ctx_state_e [NUM_CTX-1:0] ctx_state_q;
  slot_t [NUM_CTX-1:0] ctx_slot_q;
  logic [NUM_CTX-1:0] ctx_no_tables_q;
  logic [NUM_CTX-1:0] ctx_budget_q;
  logic [NUM_CTX-1:0] ctx_deadline_q;
  logic [NUM_CTX-1:0][DEC_CNT_W-1:0] ctx_decodes_q;
  logic [NUM_CTX-1:0][DEC_CNT_W-1:0] ctx_dispatched_q;
  logic [NUM_CTX-1:0][FIELD_W-1:0] ctx_skips_q;
  logic [NUM_CTX-1:0][FIELD_W-1:0] ctx_pairs_q;
  logic [NUM_CTX-1:0][NUM_DECODES-1:0] listed;
  logic [NUM_CTX-1:0][NUM_DECODES-1:0] sent_q;
  logic [NUM_CTX-1:0][NUM_DECODES-1:0] done_q;
  logic [NUM_CTX-1:0][NUM_DECODES-1:0] aborted_q;
  logic [NUM_CTX-1:0][NUM_DECODES-1:0] in_decode_q;
  logic newest_q;
  logic oldest;
  logic [NUM_CTX-1:0] ctx_live;
  logic [NUM_CTX-1:0] ctx_finished;
  logic [NUM_CTX-1:0] ctx_closing;
  logic [NUM_CTX-1:0] ctx_running;
  logic [NUM_CTX-1:0] ctx_stale;
  logic [NUM_CTX-1:0] ctx_named;

  // per-level dispatch lists
  logic [NUM_CTX-1:0][NUM_AL-1:0][DEC_IDX_W-1:0] head_q;
  logic [NUM_CTX-1:0][NUM_AL-1:0][DEC_IDX_W-1:0] tail_q;
  logic [NUM_CTX-1:0][NUM_AL-1:0] list_used_q;
  logic [NUM_CTX-1:0][NUM_DECODES-1:0][DEC_IDX_W-1:0] next_q;

  // slot start and enumeration
  logic start_pending_q;
  logic start_buf_q;
  logic enum_buf_q;
  logic enum_start;
  logic enum_kill;
  logic enum_busy;
  logic enum_done;
  logic enum_budget;
  logic pair_valid;
  sched_pair_t pair;
  logic pair_stall;
  logic pair_take;
  logic pair_is_decode;
  logic pair_list_full;
  logic class_hit;
  logic class_ok;
  logic class_new;
  logic [NUM_CLASSES-1:0] class_free;
  logic [NUM_CELLS-1:0][NUM_CLASSES-1:0] class_valid_q;
  logic [NUM_CELLS-1:0][NUM_CLASSES-1:0][A_W-1:0] class_size_q;
  logic [NUM_CELLS-1:0][NUM_CLASSES-1:0][CINIT_W-1:0] class_cinit_q;
  logic [7:0] overrun_q;
  logic overrun_now;
  logic closing_any;
  logic start_buf;

  // decode list rams
  logic [NUM_CTX-1:0] dec_we;
  logic [NUM_CTX-1:0] dec_re;
  logic [NUM_CTX-1:0][DEC_IDX_W-1:0] dec_raddr;
  logic [NUM_CTX-1:0][$bits(dec_entry_t)-1:0] dec_rdata;
  dec_entry_t dec_wentry;
  logic [DEC_IDX_W-1:0] dec_waddr;

  // skip store
  logic skip_we;
  logic skip_re;
  logic [SKIP_PTR_W-1:0] skip_wptr_q;
  logic [SKIP_PTR_W-1:0] skip_rptr_q;
  logic [SKIP_CNT_W-1:0] skip_count_q;
  skip_entry_t skip_wentry;
  logic [$bits(skip_entry_t)-1:0] skip_rdata;

  // dispatch
  disp_state_e disp_state_q;
  logic disp_buf_q;
  logic [2:0] disp_al_q;
  logic [DEC_IDX_W-1:0] disp_idx_q;
  logic disp_ready;
  logic [NUM_ENGINES-1:0] engine_pick;
  logic job_fire;
  job_t job_q;
  logic [DEC_IDX_W-1:0] job_idx_q;
  logic disp_more;
  logic [2:0] disp_next_al;
  logic disp_next_found;

  // emission
  emit_state_e emit_state_q;
  logic emit_buf_q;
  logic [FIELD_W-1:0] emit_left_q;
  logic [FIELD_W-1:0] emit_aborts_q;
  logic [NUM_DECODES-1:0] abort_todo_q;
  logic [DEC_IDX_W-1:0] abort_idx_q;
  logic abort_found;
  logic [DEC_IDX_W-1:0] abort_first;
  logic rec_push;
  logic rec_push_ready;
  rec_t rec_push_data;
  logic emit_end_push;
  logic [1:0] rec_fifo_count;
  dec_entry_t emit_entry;

  function automatic rec_cand_t entry_cand(logic [CELL_W-1:0] cell_id, al_e al,
                                           logic [CCE_W-1:0] first_cce,
                                           logic [A_W-1:0] dci_size, logic [DESC_W-1:0] desc);
    rec_cand_t cand;
    cand.cell_id = cell_id;
    cand.al = al;
    cand.first_cce = first_cce;
    cand.dci_size = dci_size;
    cand.desc = desc;
    return cand;
  endfunction

  // decodes are appended in index order, so the listed ones are those below the count
  always_comb begin
    for (int b = 0; b < NUM_CTX; b++) begin
      for (int i = 0; i < NUM_DECODES; i++) begin
        listed[b][i] = (DEC_CNT_W'(i) < ctx_decodes_q[b]);
      end
      ctx_live[b] = (ctx_state_q[b] != CTX_FREE);
      ctx_finished[b] = &(~sent_q[b] | done_q[b] | aborted_q[b]);
      ctx_closing[b] = (ctx_state_q[b] == CTX_CLOSE) || (ctx_state_q[b] == CTX_EMIT);
      ctx_stale[b] = ctx_closing[b] && ctx_deadline_q[b];
      ctx_named[b] = ctx_live[b] && (ctx_state_q[b] != CTX_START);
      ctx_running[b] = (ctx_state_q[b] == CTX_START) || (ctx_state_q[b] == CTX_ENUM) ||
                       (ctx_state_q[b] == CTX_RUN);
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

  umt_sched_enum u_enum (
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

  assign pair_stall = (skip_count_q == SKIP_CNT_W'(SKIP_DEPTH));
  assign pair_take = pair_valid && !pair_stall && !enum_kill;
  assign pair_list_full = (ctx_decodes_q[enum_buf_q] == DEC_CNT_W'(NUM_DECODES));
  assign pair_is_decode = (pair.reason == SKIP_NONE) && class_ok && !pair_list_full;

  // (size, c_init) classes per cell, numbered in order of first use
  always_comb begin
    logic [CELL_IDX_W-1:0] pair_cell;
    pair_cell = pair.entry.cell_id[CELL_IDX_W-1:0];
    class_hit = 1'b0;
    class_free = '0;
    for (int c = NUM_CLASSES - 1; c >= 0; c--) begin
      if (class_valid_q[pair_cell][c] && (class_size_q[pair_cell][c] == pair.entry.dci_size) &&
          (class_cinit_q[pair_cell][c] == pair.entry.cinit)) begin
        class_hit = 1'b1;
      end
      if (!class_valid_q[pair_cell][c]) begin
        class_free = NUM_CLASSES'(1) << c;
      end
    end
    class_ok = class_hit || (class_free != '0);
    class_new = (pair.reason == SKIP_NONE) && !class_hit && (class_free != '0);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      class_valid_q <= '0;
      class_size_q <= '0;
      class_cinit_q <= '0;
    end else if (start_pending_q) begin
      class_valid_q <= '0;
    end else if (pair_take && class_new) begin
      for (int c = 0; c < NUM_CLASSES; c++) begin
        if (class_free[c]) begin
          class_valid_q[pair.entry.cell_id[CELL_IDX_W-1:0]][c] <= 1'b1;
          class_size_q[pair.entry.cell_id[CELL_IDX_W-1:0]][c] <= pair.entry.dci_size;
          class_cinit_q[pair.entry.cell_id[CELL_IDX_W-1:0]][c] <= pair.entry.cinit;
        end
      end
    end
  end

  assign dec_wentry = pair.entry;
  assign dec_waddr = DEC_IDX_W'(ctx_decodes_q[enum_buf_q]);

  always_comb begin
    skip_wentry.cand = entry_cand(pair.entry.cell_id, pair.entry.al, pair.entry.first_cce,
                                   pair.entry.dci_size, pair.entry.desc);
    skip_wentry.cand_idx = pair.cand_idx;
    skip_wentry.size_sel = pair.size_sel;
    if (pair.reason != SKIP_NONE) begin
      skip_wentry.reason = pair.reason;
    end else if (!class_ok) begin
      skip_wentry.reason = SKIP_CLASS_BUDGET;
    end else begin
      skip_wentry.reason = SKIP_LIST_FULL;
    end
  end

  assign skip_we = pair_take && !pair_is_decode;

  for (genvar b = 0; b < NUM_CTX; b++) begin : g_dec_ram
    assign dec_we[b] = pair_take && pair_is_decode && (enum_buf_q == 1'(b));

    umt_ram_1r1w #(
      .WIDTH($bits(dec_entry_t)),
      .DEPTH(NUM_DECODES)
    ) u_dec_ram (
      .clk_i  (clk_i),
      .re_i   (dec_re[b]),
      .raddr_i(dec_raddr[b]),
      .rdata_o(dec_rdata[b]),
      .we_i   (dec_we[b]),
      .waddr_i(dec_waddr),
      .wdata_i(dec_wentry)
    );
  end

  umt_ram_1r1w #(
    .WIDTH($bits(skip_entry_t)),
    .DEPTH(SKIP_DEPTH)
  ) u_skip_ram (
    .clk_i  (clk_i),
    .re_i   (skip_re),
    .raddr_i(skip_rptr_q),
    .rdata_o(skip_rdata),
    .we_i   (skip_we),
    .waddr_i(skip_wptr_q),
    .wdata_i(skip_wentry)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      skip_wptr_q <= '0;
      skip_rptr_q <= '0;
      skip_count_q <= '0;
    end else begin
      if (skip_we) begin
        skip_wptr_q <= (skip_wptr_q == SKIP_PTR_W'(SKIP_DEPTH - 1)) ? '0 : skip_wptr_q + 1'b1;
      end
      if (skip_re) begin
        skip_rptr_q <= (skip_rptr_q == SKIP_PTR_W'(SKIP_DEPTH - 1)) ? '0 : skip_rptr_q + 1'b1;
      end
      skip_count_q <= skip_count_q + SKIP_CNT_W'(skip_we) - SKIP_CNT_W'(skip_re);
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
      ctx_budget_q <= '0;
      ctx_deadline_q <= '0;
      ctx_decodes_q <= '0;
      ctx_dispatched_q <= '0;
      ctx_skips_q <= '0;
      ctx_pairs_q <= '0;
      sent_q <= '0;
      done_q <= '0;
      aborted_q <= '0;
      in_decode_q <= '0;
      head_q <= '0;
      tail_q <= '0;
      list_used_q <= '0;
      next_q <= '0;
      newest_q <= 1'b0;
      start_pending_q <= 1'b0;
      start_buf_q <= 1'b0;
      enum_buf_q <= 1'b0;
      overrun_q <= '0;
    end else begin
      start_pending_q <= 1'b0;

      // tick: the running slot closes and a new one may start
      if (slot_tick_i) begin
        for (int b = 0; b < NUM_CTX; b++) begin
          if (ctx_running[b]) begin
            ctx_state_q[b] <= CTX_CLOSE;
          end
          if (ctx_running[b] || ctx_closing[b]) begin
            ctx_deadline_q[b] <= 1'b1;
          end
        end
        if (enable_i && !closing_any) begin
          ctx_state_q[start_buf] <= CTX_START;
          ctx_no_tables_q[start_buf] <= 1'b0;
          ctx_budget_q[start_buf] <= 1'b0;
          ctx_deadline_q[start_buf] <= 1'b0;
          ctx_decodes_q[start_buf] <= '0;
          ctx_dispatched_q[start_buf] <= '0;
          ctx_skips_q[start_buf] <= '0;
          ctx_pairs_q[start_buf] <= '0;
          sent_q[start_buf] <= '0;
          done_q[start_buf] <= '0;
          aborted_q[start_buf] <= '0;
          in_decode_q[start_buf] <= '0;
          list_used_q[start_buf] <= '0;
          start_pending_q <= 1'b1;
          start_buf_q <= start_buf;
          newest_q <= start_buf;
        end
      end

      // first cycle after the tick: the active tables are visible
      if (start_pending_q) begin
        ctx_slot_q[start_buf_q] <= act_slot_i;
        if (act_valid_i) begin
          ctx_state_q[start_buf_q] <= CTX_ENUM;
          enum_buf_q <= start_buf_q;
        end else begin
          ctx_state_q[start_buf_q] <= CTX_RUN;
          ctx_no_tables_q[start_buf_q] <= 1'b1;
        end
      end

      // enumerated pairs
      if (pair_take) begin
        ctx_pairs_q[enum_buf_q] <= ctx_pairs_q[enum_buf_q] + 1'b1;
        if (pair_is_decode) begin
          ctx_decodes_q[enum_buf_q] <= ctx_decodes_q[enum_buf_q] + 1'b1;
          tail_q[enum_buf_q][pair.entry.al] <= dec_waddr;
          if (list_used_q[enum_buf_q][pair.entry.al]) begin
            next_q[enum_buf_q][tail_q[enum_buf_q][pair.entry.al]] <= dec_waddr;
          end else begin
            head_q[enum_buf_q][pair.entry.al] <= dec_waddr;
            list_used_q[enum_buf_q][pair.entry.al] <= 1'b1;
          end
        end else begin
          ctx_skips_q[enum_buf_q] <= ctx_skips_q[enum_buf_q] + 1'b1;
        end
      end
      if (enum_done && (ctx_state_q[enum_buf_q] == CTX_ENUM) && !slot_tick_i) begin
        ctx_state_q[enum_buf_q] <= CTX_RUN;
      end
      if (enum_busy && enum_budget) begin
        ctx_budget_q[enum_buf_q] <= 1'b1;
      end

      // early close once every decode has finished
      for (int b = 0; b < NUM_CTX; b++) begin
        if ((ctx_state_q[b] == CTX_RUN) && !slot_tick_i &&
            (ctx_dispatched_q[b] == ctx_decodes_q[b]) && ctx_finished[b] &&
            !((disp_state_q != DISP_IDLE) && (disp_buf_q == 1'(b)))) begin
          ctx_state_q[b] <= CTX_CLOSE;
        end
      end

      // the oldest closing slot emits once its engines are quiet
      if ((ctx_state_q[oldest] == CTX_CLOSE) && ctx_finished[oldest] &&
          (emit_state_q == EMIT_IDLE)) begin
        ctx_state_q[oldest] <= CTX_EMIT;
      end
      if (emit_end_push) begin
        ctx_state_q[emit_buf_q] <= CTX_FREE;
      end

      // dispatched jobs
      if (job_fire) begin
        sent_q[disp_buf_q][job_idx_q] <= 1'b1;
        ctx_dispatched_q[disp_buf_q] <= ctx_dispatched_q[disp_buf_q] + 1'b1;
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
      if (emit_end_push) begin
        overrun_q <= overrun_now ? 8'd1 : 8'd0;
      end else if (overrun_now && (overrun_q != 8'hFF)) begin
        overrun_q <= overrun_q + 1'b1;
      end
    end
  end

  // dispatch, highest aggregation level first
  always_comb begin
    disp_next_found = 1'b0;
    disp_next_al = '0;
    for (int level = 0; level < NUM_AL; level++) begin
      if (list_used_q[disp_buf_q][level] && (3'(level) < disp_al_q)) begin
        disp_next_found = 1'b1;
        disp_next_al = 3'(level);
      end
    end
  end

  assign disp_more = (disp_idx_q != tail_q[disp_buf_q][disp_al_q]) || disp_next_found;

  always_comb begin
    engine_pick = '0;
    for (int e = NUM_ENGINES - 1; e >= 0; e--) begin
      if (job_ready_i[e]) begin
        engine_pick = NUM_ENGINES'(1) << e;
      end
    end
  end

  assign disp_ready = (disp_state_q == DISP_OFFER) && (ctx_state_q[disp_buf_q] == CTX_RUN) &&
                      !slot_tick_i;
  assign job_valid_o = disp_ready ? engine_pick : '0;
  assign job_fire = disp_ready && (engine_pick != '0);
  // screen settings are sampled at the handshake
  always_comb begin
    job_o = job_q;
    job_o.screen = screen_i;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      disp_state_q <= DISP_IDLE;
      disp_buf_q <= 1'b0;
      disp_al_q <= '0;
      disp_idx_q <= '0;
      job_q <= '0;
      job_idx_q <= '0;
    end else begin
      case (disp_state_q)
        DISP_IDLE: begin
          for (int b = 0; b < NUM_CTX; b++) begin
            if ((ctx_state_q[b] == CTX_RUN) && (ctx_dispatched_q[b] == '0) &&
                (ctx_decodes_q[b] != '0) && !slot_tick_i) begin
              disp_buf_q <= 1'(b);
              disp_state_q <= DISP_READ;
              for (int level = 0; level < NUM_AL; level++) begin
                if (list_used_q[b][level]) begin
                  disp_al_q <= 3'(level);
                  disp_idx_q <= head_q[b][level];
                end
              end
            end
          end
        end
        DISP_READ: begin
          disp_state_q <= DISP_LOAD;
        end
        DISP_LOAD: begin
          dec_entry_t entry;
          entry = dec_entry_t'(dec_rdata[disp_buf_q]);
          job_q.slot <= ctx_slot_q[disp_buf_q];
          job_q.slot_parity <= disp_buf_q;
          job_q.dec_idx <= DEC_W'(disp_idx_q);
          job_q.cell_id <= entry.cell_id;
          job_q.first_cce <= entry.first_cce;
          job_q.global_cce <= entry.global_cce;
          job_q.al <= entry.al;
          job_q.dci_size <= entry.dci_size;
          job_q.cinit <= entry.cinit;
          job_q.desc <= entry.desc;
          job_q.desc_mask <= DESC_MASK_W'(1) << entry.desc;
          job_q.rnti_mask <= entry.rnti_mask;
          job_q.rnti_owner <= {NUM_RNTI{entry.desc}};
          job_q.rnti_multi <= '0;
          for (int r = 0; r < NUM_RNTI; r++) begin
            job_q.rnti_value[r] <= rnti_pool_i[r].value;
          end
          job_q.coreset <= dec_coreset_i[entry.cell_id[CELL_IDX_W-1:0]];
          job_q.screen <= '0;
          job_q.cce_zero_any <= entry.cce_zero_any;
          job_q.cce_sat_any <= entry.cce_sat_any;
          job_idx_q <= disp_idx_q;
          disp_state_q <= DISP_OFFER;
        end
        DISP_OFFER: begin
          if (job_fire) begin
            if (!disp_more) begin
              disp_state_q <= DISP_IDLE;
            end else begin
              disp_state_q <= DISP_READ;
              if (disp_idx_q != tail_q[disp_buf_q][disp_al_q]) begin
                disp_idx_q <= next_q[disp_buf_q][disp_idx_q];
              end else begin
                disp_al_q <= disp_next_al;
                disp_idx_q <= head_q[disp_buf_q][disp_next_al];
              end
            end
          end
        end
        default: disp_state_q <= DISP_IDLE;
      endcase

      // a closing slot dispatches nothing more
      if ((disp_state_q != DISP_IDLE) && (slot_tick_i || (ctx_state_q[disp_buf_q] != CTX_RUN))) begin
        disp_state_q <= DISP_IDLE;
      end
    end
  end

  // emission of the closing slot: skips, aborts, slot end
  always_comb begin
    abort_found = 1'b0;
    abort_first = '0;
    for (int i = NUM_DECODES - 1; i >= 0; i--) begin
      if (abort_todo_q[i]) begin
        abort_found = 1'b1;
        abort_first = DEC_IDX_W'(i);
      end
    end
  end

  always_comb begin
    for (int b = 0; b < NUM_CTX; b++) begin
      dec_re[b] = 1'b0;
      dec_raddr[b] = disp_idx_q;
      if ((emit_state_q == EMIT_ABORT_READ) && (emit_buf_q == 1'(b))) begin
        dec_re[b] = 1'b1;
        dec_raddr[b] = abort_idx_q;
      end else if ((disp_state_q == DISP_READ) && (disp_buf_q == 1'(b))) begin
        dec_re[b] = 1'b1;
      end
    end
  end

  assign skip_re = (emit_state_q == EMIT_SKIP_READ);
  assign emit_entry = dec_entry_t'(dec_rdata[emit_buf_q]);

  always_comb begin
    rec_skip_t skip_rec;
    rec_abort_t abort_rec;
    rec_slot_end_t end_rec;
    skip_entry_t skip_entry;

    skip_entry = skip_entry_t'(skip_rdata);
    skip_rec = '0;
    skip_rec.hdr.rec_type = REC_SKIP;
    skip_rec.hdr.slot = ctx_slot_q[emit_buf_q];
    skip_rec.cand = skip_entry.cand;
    skip_rec.cand_idx = skip_entry.cand_idx;
    skip_rec.size_sel = skip_entry.size_sel;
    skip_rec.reason = skip_entry.reason;

    abort_rec = '0;
    abort_rec.hdr.rec_type = REC_ABORT;
    abort_rec.hdr.slot = ctx_slot_q[emit_buf_q];
    abort_rec.cand = entry_cand(emit_entry.cell_id, emit_entry.al, emit_entry.first_cce,
                                emit_entry.dci_size, emit_entry.desc);
    abort_rec.rnti_mask = emit_entry.rnti_mask;
    abort_rec.desc_mask = DESC_MASK_W'(1) << emit_entry.desc;
    if (!aborted_q[emit_buf_q][abort_idx_q]) begin
      abort_rec.stage = ABORT_QUEUED;
    end else if (in_decode_q[emit_buf_q][abort_idx_q]) begin
      abort_rec.stage = ABORT_DECODE;
    end else begin
      abort_rec.stage = ABORT_SETUP;
    end

    end_rec = '0;
    end_rec.hdr.rec_type = REC_SLOT_END;
    end_rec.hdr.slot = ctx_slot_q[emit_buf_q];
    end_rec.decodes = FIELD_W'(ctx_decodes_q[emit_buf_q]);
    end_rec.skips = ctx_skips_q[emit_buf_q];
    end_rec.aborts = emit_aborts_q;
    end_rec.pairs = ctx_pairs_q[emit_buf_q];
    end_rec.overrun = overrun_q;
    end_rec.flags[SE_NO_TABLES] = ctx_no_tables_q[emit_buf_q];
    end_rec.flags[SE_LATE_COMMIT] = late_valid_i && (late_slot_i == ctx_slot_q[emit_buf_q]);
    end_rec.flags[SE_ENUM_BUDGET] = ctx_budget_q[emit_buf_q];
    end_rec.flags[SE_DEADLINE] = ctx_deadline_q[emit_buf_q] && (emit_aborts_q != '0);

    case (emit_state_q)
      EMIT_SKIP_PUSH: rec_push_data = rec_t'(skip_rec);
      EMIT_ABORT_PUSH: rec_push_data = rec_t'(abort_rec);
      default: rec_push_data = rec_t'(end_rec);
    endcase
  end

  assign rec_push = (emit_state_q == EMIT_SKIP_PUSH) || (emit_state_q == EMIT_ABORT_PUSH) ||
                    (emit_state_q == EMIT_END);
  assign emit_end_push = (emit_state_q == EMIT_END) && rec_push_ready;
  assign abort_rec_o = (emit_state_q == EMIT_ABORT_PUSH) && rec_push_ready;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      emit_state_q <= EMIT_IDLE;
      emit_buf_q <= 1'b0;
      emit_left_q <= '0;
      emit_aborts_q <= '0;
      abort_todo_q <= '0;
      abort_idx_q <= '0;
    end else begin
      case (emit_state_q)
        EMIT_IDLE: begin
          if ((ctx_state_q[oldest] == CTX_CLOSE) && ctx_finished[oldest]) begin
            emit_buf_q <= oldest;
            emit_left_q <= ctx_skips_q[oldest];
            emit_aborts_q <= '0;
            abort_todo_q <= listed[oldest] & ~done_q[oldest];
            emit_state_q <= (ctx_skips_q[oldest] != '0) ? EMIT_SKIP_READ : EMIT_ABORT_FIND;
          end
        end
        EMIT_SKIP_READ: begin
          emit_state_q <= EMIT_SKIP_PUSH;
        end
        EMIT_SKIP_PUSH: begin
          if (rec_push_ready) begin
            emit_left_q <= emit_left_q - 1'b1;
            emit_state_q <= (emit_left_q == FIELD_W'(1)) ? EMIT_ABORT_FIND : EMIT_SKIP_READ;
          end
        end
        EMIT_ABORT_FIND: begin
          if (abort_found) begin
            abort_idx_q <= abort_first;
            emit_state_q <= EMIT_ABORT_READ;
          end else begin
            emit_state_q <= EMIT_END;
          end
        end
        EMIT_ABORT_READ: begin
          abort_todo_q[abort_idx_q] <= 1'b0;
          emit_state_q <= EMIT_ABORT_PUSH;
        end
        EMIT_ABORT_PUSH: begin
          if (rec_push_ready) begin
            emit_aborts_q <= emit_aborts_q + 1'b1;
            emit_state_q <= EMIT_ABORT_FIND;
          end
        end
        EMIT_END: begin
          if (rec_push_ready) begin
            emit_state_q <= EMIT_IDLE;
          end
        end
        default: emit_state_q <= EMIT_IDLE;
      endcase
    end
  end

  umt_fifo #(
    .WIDTH(REC_W),
    .DEPTH(2)
  ) u_rec_fifo (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .flush_i    (1'b0),
    .in_valid_i (rec_push),
    .in_ready_o (rec_push_ready),
    .in_data_i  (rec_push_data),
    .out_valid_o(rec_valid_o),
    .out_ready_i(rec_ready_i),
    .out_data_o (rec_o),
    .count_o    (rec_fifo_count)
  );

  // the oldest slot without a queued slot end
  always_comb begin
    cur_slot_valid_o = ctx_named[oldest] || ctx_named[!oldest];
    cur_slot_o = ctx_named[oldest] ? ctx_slot_q[oldest] : ctx_slot_q[!oldest];
  end

  // errors
  always_comb begin
    err_set_o = '0;
    if (pair_take) begin
      if (!pair_is_decode && (pair.reason == SKIP_NONE) && class_ok) begin
        err_set_o[ERR_LIST_FULL] = 1'b1;
      end else if (!pair_is_decode && (pair.reason != SKIP_CCE_MISSING)) begin
        err_set_o[ERR_DESC_INVALID] = 1'b1;
      end
    end
    err_set_o[ERR_ENUM_BUDGET] = enum_done && enum_budget;
    err_set_o[ERR_OVERRUN] = overrun_now;
  end

  assign overrun_o = overrun_now;
  assign busy_o = (|ctx_live) || enum_busy || rec_valid_o || (emit_state_q != EMIT_IDLE);

  logic unused_count;
  assign unused_count = ^{rec_fifo_count, emit_entry.global_cce, emit_entry.cinit,
                         emit_entry.cce_zero_any, emit_entry.cce_sat_any};

  `UMT_ASSERT(one_job_offer, $onehot0(job_valid_o))
  `UMT_ASSERT(no_dispatch_at_tick, slot_tick_i |-> job_valid_o == '0)
  `UMT_ASSERT(dispatch_once, job_fire |-> !sent_q[disp_buf_q][job_idx_q])
  `UMT_ASSERT(dispatch_listed, job_fire |-> listed[disp_buf_q][job_idx_q])
  `UMT_ASSERT(slot_end_after_reports, emit_end_push |-> ctx_finished[emit_buf_q])
  `UMT_ASSERT(skip_store_bound, skip_count_q <= SKIP_CNT_W'(SKIP_DEPTH))
  `UMT_ASSERT(skip_store_never_full, skip_count_q != SKIP_CNT_W'(SKIP_DEPTH))
  `UMT_ASSERT(one_running_slot, !(ctx_running[0] && ctx_running[1]))
  `UMT_ASSERT(rec_stable, rec_valid_o && !rec_ready_i |=> rec_valid_o && $stable(rec_o))

endmodule
