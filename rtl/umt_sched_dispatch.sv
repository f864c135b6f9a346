module umt_sched_dispatch
  import umt_pkg::*;
  import umt_sched_pkg::*;
#(
  parameter int unsigned DECODE_COUNT = NUM_DECODES,
  localparam int unsigned DEC_IDX_W = $clog2(DECODE_COUNT)
) (
  input logic clk_i,
  input logic rst_ni,
  input logic slot_tick_i,

  input logic clear_i,
  input logic clear_ctx_i,
  input logic append_i,
  input logic append_ctx_i,
  input logic [LIST_W-1:0] append_list_i,
  input logic [DEC_IDX_W-1:0] append_idx_i,

  input logic [NUM_CTX-1:0] run_i,
  input logic [NUM_CTX-1:0] start_i,
  input slot_t [NUM_CTX-1:0] ctx_slot_i,

  output logic dec_re_o,
  output logic [DEC_IDX_W-1:0] dec_raddr_o,
  input decode_t dec_rdata_i,

  input rnti_entry_t [NUM_RNTI-1:0] rnti_pool_i,
  input coreset_t [NUM_CELLS-1:0] dec_coreset_i,
  input screen_cfg_t screen_i,

  output logic [NUM_ENGINES-1:0] job_valid_o,
  output job_t job_o,
  input logic [NUM_ENGINES-1:0] job_ready_i,
  output logic job_fire_o,
  output logic [DEC_IDX_W-1:0] job_idx_o,

  output logic active_o,
  output logic ctx_o
);
  `include "umt_assert.svh"

  typedef enum logic [1:0] {
    DISP_IDLE,
    DISP_READ,
    DISP_LOAD,
    DISP_OFFER
  } disp_state_e;

  // per-list decodes in creation order
  logic [NUM_CTX-1:0][NUM_LISTS-1:0][DEC_IDX_W-1:0] head_q;
  logic [NUM_CTX-1:0][NUM_LISTS-1:0][DEC_IDX_W-1:0] tail_q;
  logic [NUM_CTX-1:0][NUM_LISTS-1:0] list_used_q;
  logic [NUM_CTX-1:0][DECODE_COUNT-1:0][DEC_IDX_W-1:0] next_q;

  disp_state_e state_q;
  logic ctx_q;
  logic [LIST_W-1:0] list_q;
  logic [DEC_IDX_W-1:0] idx_q;
  job_t job_q;
  logic [DEC_IDX_W-1:0] job_idx_q;
  logic [NUM_ENGINES-1:0] engine_pick;
  logic offer;
  logic more;
  logic [LIST_W-1:0] next_list;
  logic next_found;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_q <= '0;
      tail_q <= '0;
      list_used_q <= '0;
      next_q <= '0;
    end else begin
      if (clear_i) begin
        list_used_q[clear_ctx_i] <= '0;
      end
      if (append_i) begin
        tail_q[append_ctx_i][append_list_i] <= append_idx_i;
        if (list_used_q[append_ctx_i][append_list_i]) begin
          next_q[append_ctx_i][tail_q[append_ctx_i][append_list_i]] <= append_idx_i;
        end else begin
          head_q[append_ctx_i][append_list_i] <= append_idx_i;
          list_used_q[append_ctx_i][append_list_i] <= 1'b1;
        end
      end
    end
  end

  // next lower non-empty list
  always_comb begin
    next_found = 1'b0;
    next_list = '0;
    for (int list = 0; list < NUM_LISTS; list++) begin
      if (list_used_q[ctx_q][list] && (LIST_W'(list) < list_q)) begin
        next_found = 1'b1;
        next_list = LIST_W'(list);
      end
    end
  end

  assign more = (idx_q != tail_q[ctx_q][list_q]) || next_found;

  always_comb begin
    engine_pick = '0;
    for (int e = NUM_ENGINES - 1; e >= 0; e--) begin
      if (job_ready_i[e]) begin
        engine_pick = NUM_ENGINES'(1) << e;
      end
    end
  end

  assign offer = (state_q == DISP_OFFER) && run_i[ctx_q] && !slot_tick_i;
  assign job_valid_o = offer ? engine_pick : '0;
  assign job_fire_o = offer && (engine_pick != '0);
  assign job_idx_o = job_idx_q;
  assign active_o = (state_q != DISP_IDLE);
  assign ctx_o = ctx_q;
  assign dec_re_o = (state_q == DISP_READ);
  assign dec_raddr_o = idx_q;

  // screen settings are sampled at the handshake
  always_comb begin
    job_o = job_q;
    job_o.screen = screen_i;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= DISP_IDLE;
      ctx_q <= 1'b0;
      list_q <= '0;
      idx_q <= '0;
      job_q <= '0;
      job_idx_q <= '0;
    end else begin
      case (state_q)
        DISP_IDLE: begin
          for (int b = 0; b < NUM_CTX; b++) begin
            if (start_i[b] && !slot_tick_i) begin
              ctx_q <= 1'(b);
              state_q <= DISP_READ;
              for (int list = 0; list < NUM_LISTS; list++) begin
                if (list_used_q[b][list]) begin
                  list_q <= LIST_W'(list);
                  idx_q <= head_q[b][list];
                end
              end
            end
          end
        end
        DISP_READ: begin
          state_q <= DISP_LOAD;
        end
        DISP_LOAD: begin
          job_q.slot <= ctx_slot_i[ctx_q];
          job_q.slot_parity <= ctx_q;
          job_q.dec_idx <= DEC_W'(idx_q);
          job_q.cell_id <= dec_rdata_i.entry.cell_id;
          job_q.first_cce <= dec_rdata_i.entry.first_cce;
          job_q.global_cce <= dec_rdata_i.entry.global_cce;
          job_q.al <= dec_rdata_i.entry.al;
          job_q.dci_size <= dec_rdata_i.entry.dci_size;
          job_q.cinit <= dec_rdata_i.entry.cinit;
          job_q.pbch <= dec_rdata_i.entry.pbch;
          job_q.v <= dec_rdata_i.entry.v;
          job_q.desc <= dec_rdata_i.entry.desc;
          job_q.desc_mask <= DESC_MASK_W'(dec_rdata_i.merge.desc_mask);
          job_q.rnti_mask <= dec_rdata_i.entry.rnti_mask;
          job_q.rnti_owner <= dec_rdata_i.merge.rnti_owner;
          job_q.rnti_multi <= dec_rdata_i.merge.rnti_multi;
          for (int r = 0; r < NUM_RNTI; r++) begin
            job_q.rnti_value[r] <= rnti_pool_i[r].value;
          end
          job_q.coreset <= dec_coreset_i[dec_rdata_i.entry.cell_id[CELL_IDX_W-1:0]];
          job_q.screen <= '0;
          job_q.cce_zero_any <= dec_rdata_i.entry.cce_zero_any;
          job_q.cce_sat_any <= dec_rdata_i.entry.cce_sat_any;
          job_idx_q <= idx_q;
          state_q <= DISP_OFFER;
        end
        DISP_OFFER: begin
          if (job_fire_o) begin
            if (!more) begin
              state_q <= DISP_IDLE;
            end else begin
              state_q <= DISP_READ;
              if (idx_q != tail_q[ctx_q][list_q]) begin
                idx_q <= next_q[ctx_q][idx_q];
              end else begin
                list_q <= next_list;
                idx_q <= head_q[ctx_q][next_list];
              end
            end
          end
        end
        default: state_q <= DISP_IDLE;
      endcase

      // a closing slot dispatches nothing more
      if ((state_q != DISP_IDLE) && (slot_tick_i || !run_i[ctx_q])) begin
        state_q <= DISP_IDLE;
      end
    end
  end

  `UMT_ASSERT(one_job_offer, $onehot0(job_valid_o))
  `UMT_ASSERT(no_dispatch_at_tick, slot_tick_i |-> job_valid_o == '0)
  `UMT_ASSERT(no_append_while_running, append_i |-> !(active_o && (ctx_o == append_ctx_i)))
  `UMT_ASSERT(owner_in_mask_desc, job_fire_o |-> job_o.desc_mask[job_o.desc])

endmodule
