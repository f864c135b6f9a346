module umt_sched_close
  import umt_pkg::*;
  import umt_sched_pkg::*;
#(
  parameter int unsigned CAND_COUNT = NUM_CAND,
  parameter int unsigned DECODE_COUNT = NUM_DECODES,
  localparam int unsigned DEC_IDX_W = $clog2(DECODE_COUNT)
) (
  input logic clk_i,
  input logic rst_ni,

  input logic skip_we_i,
  input skip_entry_t skip_entry_i,
  output logic skip_full_o,

  input logic start_i,
  input logic start_ctx_i,
  input ctx_counts_t [NUM_CTX-1:0] counts_i,
  input logic [NUM_CTX-1:0][DECODE_COUNT-1:0] abort_todo_i,
  input logic [NUM_CTX-1:0][DECODE_COUNT-1:0] aborted_i,
  input logic [NUM_CTX-1:0][DECODE_COUNT-1:0] in_decode_i,
  input logic late_valid_i,
  input slot_t late_slot_i,
  input logic [7:0] overrun_i,

  output logic dec_re_o,
  output logic [DEC_IDX_W-1:0] dec_raddr_o,
  input decode_t dec_rdata_i,

  output logic rec_valid_o,
  input logic rec_ready_i,
  output rec_t rec_o,

  output logic active_o,
  output logic ctx_o,
  output logic end_o,
  output logic abort_rec_o
);
  `include "umt_assert.svh"

  localparam int unsigned SKIP_DEPTH = 4 * CAND_COUNT;
  localparam int unsigned SKIP_CNT_W = $clog2(SKIP_DEPTH + 1);
  localparam int unsigned SKIP_PTR_W = $clog2(SKIP_DEPTH);

  typedef enum logic [2:0] {
    EMIT_IDLE,
    EMIT_SKIP_READ,
    EMIT_SKIP_PUSH,
    EMIT_ABORT_FIND,
    EMIT_ABORT_READ,
    EMIT_ABORT_PUSH,
    EMIT_END
  } emit_state_e;

  // skip store
  logic skip_re;
  logic [SKIP_PTR_W-1:0] skip_wptr_q;
  logic [SKIP_PTR_W-1:0] skip_rptr_q;
  logic [SKIP_CNT_W-1:0] skip_count_q;
  logic [$bits(skip_entry_t)-1:0] skip_rdata;

  // emission
  emit_state_e state_q;
  logic ctx_q;
  logic [FIELD_W-1:0] left_q;
  logic [FIELD_W-1:0] aborts_q;
  logic [DECODE_COUNT-1:0] todo_q;
  logic [DEC_IDX_W-1:0] abort_idx_q;
  logic abort_found;
  logic [DEC_IDX_W-1:0] abort_first;
  ctx_counts_t counts;
  logic push;
  logic push_ready;
  rec_t push_data;
  logic [1:0] fifo_count;

  umt_ram_1r1w #(
    .WIDTH($bits(skip_entry_t)),
    .DEPTH(SKIP_DEPTH)
  ) u_skip_ram (
    .clk_i  (clk_i),
    .re_i   (skip_re),
    .raddr_i(skip_rptr_q),
    .rdata_o(skip_rdata),
    .we_i   (skip_we_i),
    .waddr_i(skip_wptr_q),
    .wdata_i(skip_entry_i)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      skip_wptr_q <= '0;
      skip_rptr_q <= '0;
      skip_count_q <= '0;
    end else begin
      if (skip_we_i) begin
        skip_wptr_q <= (skip_wptr_q == SKIP_PTR_W'(SKIP_DEPTH - 1)) ? '0 : skip_wptr_q + 1'b1;
      end
      if (skip_re) begin
        skip_rptr_q <= (skip_rptr_q == SKIP_PTR_W'(SKIP_DEPTH - 1)) ? '0 : skip_rptr_q + 1'b1;
      end
      skip_count_q <= skip_count_q + SKIP_CNT_W'(skip_we_i) - SKIP_CNT_W'(skip_re);
    end
  end

  // one place is kept for the pair already in the merge lookup
  assign skip_full_o = (skip_count_q >= SKIP_CNT_W'(SKIP_DEPTH - 1));

  // lowest decode still to report
  always_comb begin
    abort_found = 1'b0;
    abort_first = '0;
    for (int i = DECODE_COUNT - 1; i >= 0; i--) begin
      if (todo_q[i]) begin
        abort_found = 1'b1;
        abort_first = DEC_IDX_W'(i);
      end
    end
  end

  assign counts = counts_i[ctx_q];
  assign skip_re = (state_q == EMIT_SKIP_READ);
  assign dec_re_o = (state_q == EMIT_ABORT_READ);
  assign dec_raddr_o = abort_idx_q;

  // records
  always_comb begin
    rec_skip_t skip_rec;
    rec_abort_t abort_rec;
    rec_slot_end_t end_rec;
    skip_entry_t skip_entry;

    skip_entry = skip_entry_t'(skip_rdata);
    skip_rec = '0;
    skip_rec.hdr.rec_type = REC_SKIP;
    skip_rec.hdr.slot = counts.slot;
    skip_rec.cand = skip_entry.cand;
    skip_rec.cand_idx = skip_entry.cand_idx;
    skip_rec.size_sel = skip_entry.size_sel;
    skip_rec.pbch = skip_entry.pbch;
    skip_rec.v = skip_entry.v;
    skip_rec.reason = skip_entry.reason;

    abort_rec = '0;
    abort_rec.hdr.rec_type = REC_ABORT;
    abort_rec.hdr.slot = counts.slot;
    abort_rec.cand = entry_cand(dec_rdata_i.entry.cell_id, dec_rdata_i.entry.al,
                                dec_rdata_i.entry.first_cce, dec_rdata_i.entry.dci_size,
                                dec_rdata_i.entry.desc);
    abort_rec.rnti_mask = dec_rdata_i.entry.rnti_mask;
    abort_rec.pbch = dec_rdata_i.entry.pbch;
    abort_rec.v = dec_rdata_i.entry.v;
    abort_rec.desc_mask = DESC_MASK_W'(dec_rdata_i.merge.desc_mask);
    if (!aborted_i[ctx_q][abort_idx_q]) begin
      abort_rec.stage = ABORT_QUEUED;
    end else if (in_decode_i[ctx_q][abort_idx_q]) begin
      abort_rec.stage = ABORT_DECODE;
    end else begin
      abort_rec.stage = ABORT_SETUP;
    end

    end_rec = '0;
    end_rec.hdr.rec_type = REC_SLOT_END;
    end_rec.hdr.slot = counts.slot;
    end_rec.decodes = counts.decodes;
    end_rec.skips = counts.skips;
    end_rec.aborts = aborts_q;
    end_rec.pairs = counts.pairs;
    end_rec.merged = counts.merged;
    end_rec.overrun = overrun_i;
    end_rec.flags[SE_NO_TABLES] = counts.no_tables;
    end_rec.flags[SE_LATE_COMMIT] = late_valid_i && (late_slot_i == counts.slot);
    end_rec.flags[SE_ENUM_DEADLINE] = counts.enum_cut;
    end_rec.flags[SE_ENUM_BUDGET] = counts.budget;
    end_rec.flags[SE_DEADLINE] = counts.deadline && (aborts_q != '0);

    case (state_q)
      EMIT_SKIP_PUSH: push_data = rec_t'(skip_rec);
      EMIT_ABORT_PUSH: push_data = rec_t'(abort_rec);
      default: push_data = rec_t'(end_rec);
    endcase
  end

  assign push = (state_q == EMIT_SKIP_PUSH) || (state_q == EMIT_ABORT_PUSH) ||
                (state_q == EMIT_END);
  assign end_o = (state_q == EMIT_END) && push_ready;
  assign abort_rec_o = (state_q == EMIT_ABORT_PUSH) && push_ready;
  assign active_o = (state_q != EMIT_IDLE);
  assign ctx_o = ctx_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= EMIT_IDLE;
      ctx_q <= 1'b0;
      left_q <= '0;
      aborts_q <= '0;
      todo_q <= '0;
      abort_idx_q <= '0;
    end else begin
      case (state_q)
        EMIT_IDLE: begin
          if (start_i) begin
            ctx_q <= start_ctx_i;
            left_q <= counts_i[start_ctx_i].skips;
            aborts_q <= '0;
            todo_q <= abort_todo_i[start_ctx_i];
            state_q <= (counts_i[start_ctx_i].skips != '0) ? EMIT_SKIP_READ : EMIT_ABORT_FIND;
          end
        end
        EMIT_SKIP_READ: begin
          state_q <= EMIT_SKIP_PUSH;
        end
        EMIT_SKIP_PUSH: begin
          if (push_ready) begin
            left_q <= left_q - 1'b1;
            state_q <= (left_q == FIELD_W'(1)) ? EMIT_ABORT_FIND : EMIT_SKIP_READ;
          end
        end
        EMIT_ABORT_FIND: begin
          if (abort_found) begin
            abort_idx_q <= abort_first;
            state_q <= EMIT_ABORT_READ;
          end else begin
            state_q <= EMIT_END;
          end
        end
        EMIT_ABORT_READ: begin
          todo_q[abort_idx_q] <= 1'b0;
          state_q <= EMIT_ABORT_PUSH;
        end
        EMIT_ABORT_PUSH: begin
          if (push_ready) begin
            aborts_q <= aborts_q + 1'b1;
            state_q <= EMIT_ABORT_FIND;
          end
        end
        EMIT_END: begin
          if (push_ready) begin
            state_q <= EMIT_IDLE;
          end
        end
        default: state_q <= EMIT_IDLE;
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
    .in_valid_i (push),
    .in_ready_o (push_ready),
    .in_data_i  (push_data),
    .out_valid_o(rec_valid_o),
    .out_ready_i(rec_ready_i),
    .out_data_o (rec_o),
    .count_o    (fifo_count)
  );

  logic unused_count;
  assign unused_count = ^{fifo_count, dec_rdata_i.entry.global_cce, dec_rdata_i.entry.cinit,
                         dec_rdata_i.entry.cce_zero_any, dec_rdata_i.entry.cce_sat_any,
                         dec_rdata_i.merge.rnti_owner, dec_rdata_i.merge.rnti_multi};

  `UMT_ASSERT(skip_store_bound, skip_count_q <= SKIP_CNT_W'(SKIP_DEPTH))
  `UMT_ASSERT(skip_store_never_full, skip_count_q != SKIP_CNT_W'(SKIP_DEPTH))
  `UMT_ASSERT(no_start_while_busy, start_i |-> state_q == EMIT_IDLE)
  `UMT_ASSERT(rec_stable, rec_valid_o && !rec_ready_i |=> rec_valid_o && $stable(rec_o))

endmodule
