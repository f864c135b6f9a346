module umt_engine
  import umt_pkg::*;
#(
    parameter int unsigned ENGINE_ID = 0
) (
    input  logic                       clk_i,
    input  logic                       rst_ni,
    input  logic                       job_valid_i,
    output logic                       job_ready_o,
    input  job_t                       job_i,
    input  logic                       tick_i,
    output logic      [           2:0] report_valid_o,
    output report_t   [           2:0] report_o,
    output logic                       rd_req_o,
    output logic      [REG_ADDR_W-1:0] rd_addr_o,
    input  logic                       rd_gnt_i,
    input  logic                       rd_valid_i,
    input  reg_word_t                  rd_data_i,
    input  logic      [ BANK_CCES-1:0] cce_zero_i,
    input  logic      [ BANK_CCES-1:0] cce_sat_i,
    output logic                       rec_valid_o,
    input  logic                       rec_ready_i,
    output rec_t                       rec_o
);
  `include "umt_assert.svh"

  localparam int unsigned LANE_VERDICT = 0;
  localparam int unsigned LANE_SETUP = 1;
  localparam int unsigned LANE_DECODE = 2;
  localparam int unsigned MIN_A_PAD = 12;
  localparam logic [METRIC_W-1:0] METRIC_MAX = '1;
  localparam logic [COUNT_W-1:0] CYCLES_MAX = '1;

  // n and mode for rate recovery, which needs them before codecfg has them
  function automatic logic [3:0] code_log2(al_e al);
    case (al)
      AL1: return 4'd7;
      AL2: return 4'd8;
      AL4, AL8, AL16: return 4'd9;
      default: return 4'd9;
    endcase
  endfunction

  function automatic rm_mode_e code_mode(al_e al, logic [A_W-1:0] a);
    logic [15:0] k_bits;
    logic [15:0] e_bits;
    logic [15:0] n_bits;
    k_bits = 16'((a > A_W'(MIN_A_PAD)) ? a : A_W'(MIN_A_PAD)) + 16'(CRC_W);
    e_bits = 16'(al_e_bits(al));
    n_bits = 16'(1'b1) << code_log2(al);
    if (e_bits >= n_bits) begin
      return RM_REPETITION;
    end else if ((k_bits << 4) <= (e_bits << 3) - e_bits) begin
      return RM_PUNCTURING;
    end
    return RM_SHORTENING;
  endfunction

  // setup stage
  logic accept;
  logic setup_valid_q;
  job_t setup_job_q;
  logic cfg_done_q;
  logic setup_done;
  logic to_decode;
  logic rcv_ready;
  logic rcv_done;
  logic cfg_busy;
  logic cfg_done;
  logic [3:0] cfg_n_log2;
  rm_mode_e cfg_mode;
  logic [K_W-1:0] cfg_k;
  logic [E_W-1:0] cfg_e;
  logic [MAX_N-1:0] cfg_frozen;
  node_class_e [NODE_IDS-1:0] cfg_node_class;
  logic [ABS_SUM_W-1:0] rcv_abs_sum;
  logic [LLR_CNT_W-1:0] rcv_zero_count;
  logic [LLR_CNT_W-1:0] rcv_neg_count;
  logic [LLR_CNT_W-1:0] rcv_sat_count;
  logic ch_we;
  logic [N_IDX_W-1:0] ch_idx;
  llr_t [BEAT_LLRS-1:0] ch_llr;
  logic ch_last;

  // The tick is registered here rather than once for every engine, so that each engine's
  // abort fans out from a register of its own. It acts in the cycle the scheduler sees it.
  logic abort_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      abort_q <= 1'b0;
    end else begin
      abort_q <= tick_i;
    end
  end

  assign job_ready_o = !setup_valid_q && rcv_ready && !cfg_busy;
  assign accept = job_valid_i && job_ready_o;
  assign setup_done = setup_valid_q && rcv_done && cfg_done_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      setup_valid_q <= 1'b0;
      cfg_done_q <= 1'b0;
    end else begin
      if (abort_q || to_decode) begin
        setup_valid_q <= 1'b0;
      end else if (accept) begin
        setup_valid_q <= 1'b1;
      end

      if (accept || abort_q) begin
        cfg_done_q <= 1'b0;
      end else if (cfg_done) begin
        cfg_done_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (accept) begin
      setup_job_q <= job_i;
    end
  end

  umt_ratercv u_ratercv (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .start_i(accept),
      .ready_o(rcv_ready),
      .abort_i(abort_q),
      .coreset_i(job_i.coreset),
      .first_cce_i(job_i.first_cce),
      .global_cce_i(job_i.global_cce),
      .al_i(job_i.al),
      .cinit_i(job_i.cinit),
      .pbch_i(job_i.pbch),
      .v_i(job_i.v),
      .n_log2_i(code_log2(job_i.al)),
      .mode_i(code_mode(job_i.al, job_i.dci_size)),
      .rd_req_o(rd_req_o),
      .rd_addr_o(rd_addr_o),
      .rd_gnt_i(rd_gnt_i),
      .rd_valid_i(rd_valid_i),
      .rd_data_i(rd_data_i),
      .setup_done_o(rcv_done),
      .abs_sum_o(rcv_abs_sum),
      .zero_count_o(rcv_zero_count),
      .neg_count_o(rcv_neg_count),
      .sat_count_o(rcv_sat_count),
      .xfer_start_i(to_decode),
      .ch_we_o(ch_we),
      .ch_idx_o(ch_idx),
      .ch_llr_o(ch_llr),
      .ch_last_o(ch_last)
  );

  umt_codecfg u_codecfg (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .start_i(accept),
      .abort_i(abort_q),
      .al_i(job_i.al),
      .dci_size_i(job_i.dci_size),
      .busy_o(cfg_busy),
      .done_o(cfg_done),
      .n_log2_o(cfg_n_log2),
      .mode_o(cfg_mode),
      .k_o(cfg_k),
      .e_o(cfg_e),
      .frozen_o(cfg_frozen),
      .node_class_o(cfg_node_class)
  );

  // decode stage, with its own copy of the code tables
  logic decode_valid_q;
  job_t decode_job_q;
  logic [ABS_SUM_W-1:0] decode_abs_sum_q;
  logic [LLR_CNT_W-1:0] decode_zero_count_q;
  logic [LLR_CNT_W-1:0] decode_neg_count_q;
  logic [LLR_CNT_W-1:0] decode_sat_count_q;
  logic [K_W-1:0] decode_k_q;
  logic [3:0] decode_n_log2_q;
  logic [MAX_N-1:0] decode_frozen_q;
  node_class_e [NODE_IDS-1:0] decode_node_class_q;
  logic core_start_q;
  logic core_finished_q;
  logic core_busy;
  logic core_done;
  logic [LIST_SIZE-1:0] surv_active;
  pm_t [LIST_SIZE-1:0] surv_metric;
  metric_t surv_offset;
  logic [LIST_SIZE-1:0][MAX_K-1:0] surv_bits;
  logic verdict_ready;
  logic to_verdict;
  logic decode_load;

  // The decode stage's data load leaves out the abort, which keeps the abort off its wide
  // enable. A load in the abort cycle is never used, because the stage stays empty.
  assign decode_load = setup_done && !decode_valid_q && !core_busy;
  assign to_decode  = decode_load && !abort_q;
  assign to_verdict = decode_valid_q && core_finished_q && verdict_ready && !abort_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      decode_valid_q <= 1'b0;
      core_start_q <= 1'b0;
      core_finished_q <= 1'b0;
    end else begin
      if (abort_q || to_verdict) begin
        decode_valid_q <= 1'b0;
      end else if (to_decode) begin
        decode_valid_q <= 1'b1;
      end

      core_start_q <= decode_valid_q && ch_we && ch_last && !abort_q;

      if (abort_q || to_decode) begin
        core_finished_q <= 1'b0;
      end else if (decode_valid_q && core_done) begin
        core_finished_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (decode_load) begin
      decode_job_q <= setup_job_q;
      decode_abs_sum_q <= rcv_abs_sum;
      decode_zero_count_q <= rcv_zero_count;
      decode_neg_count_q <= rcv_neg_count;
      decode_sat_count_q <= rcv_sat_count;
      decode_k_q <= cfg_k;
      decode_n_log2_q <= cfg_n_log2;
      decode_frozen_q <= cfg_frozen;
      decode_node_class_q <= cfg_node_class;
    end
  end

  umt_scl_core u_core (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .start_i(core_start_q),
      .n_log2_i(decode_n_log2_q),
      .k_i(decode_k_q),
      .frozen_i(decode_frozen_q),
      .node_class_i(decode_node_class_q),
      .abort_next_i(tick_i),
      .abort_i(abort_q),
      .ch_we_i(ch_we && decode_valid_q),
      .ch_idx_i(ch_idx),
      .ch_llr_i(ch_llr),
      .busy_o(core_busy),
      .done_o(core_done),
      .surv_active_o(surv_active),
      .surv_metric_o(surv_metric),
      .offset_o(surv_offset),
      .surv_bits_o(surv_bits)
  );

  // reported metric, offset plus path metric
  metric_t [LIST_SIZE-1:0] reported_metric;

  always_comb begin
    for (int unsigned path = 0; path < LIST_SIZE; path++) begin
      logic [METRIC_W:0] sum;
      sum = {1'b0, surv_offset} + (METRIC_W + 1)'(surv_metric[path]);
      reported_metric[path] = sum[METRIC_W] ? METRIC_MAX : sum[METRIC_W-1:0];
    end
  end

  // verdict stage
  logic verdict_done;
  logic verdict_parity;
  logic [DEC_W-1:0] verdict_dec_idx;

  umt_engine_verdict u_verdict (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .load_i(to_verdict),
      .ready_o(verdict_ready),
      .job_i(decode_job_q),
      .abs_sum_i(decode_abs_sum_q),
      .zero_count_i(decode_zero_count_q),
      .neg_count_i(decode_neg_count_q),
      .sat_count_i(decode_sat_count_q),
      .k_i(decode_k_q),
      .surv_active_i(surv_active),
      .surv_metric_i(reported_metric),
      .surv_bits_i(surv_bits),
      .done_o(verdict_done),
      .done_parity_o(verdict_parity),
      .done_dec_idx_o(verdict_dec_idx),
      .rec_valid_o(rec_valid_o),
      .rec_ready_i(rec_ready_i),
      .rec_o(rec_o)
  );

  // decode time, from the first channel write to the verdict report
  logic decode_timing_q;
  logic [COUNT_W-1:0] decode_time_q;
  logic [COUNT_W-1:0] verdict_time_q;
  logic [COUNT_W-1:0] decode_cycles_q;
  logic decode_cycles_valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      decode_timing_q <= 1'b0;
      decode_time_q <= '0;
      verdict_time_q <= '0;
      decode_cycles_q <= '0;
      decode_cycles_valid_q <= 1'b0;
    end else begin
      if (to_decode) begin
        decode_timing_q <= 1'b0;
        decode_time_q   <= '0;
      end else if (decode_valid_q && (decode_timing_q || ch_we)) begin
        decode_timing_q <= 1'b1;
        decode_time_q   <= (decode_time_q == CYCLES_MAX) ? decode_time_q : decode_time_q + 1'b1;
      end

      if (to_verdict) begin
        verdict_time_q <= (decode_time_q == CYCLES_MAX) ? decode_time_q : decode_time_q + 1'b1;
      end else if (verdict_time_q != CYCLES_MAX) begin
        verdict_time_q <= verdict_time_q + 1'b1;
      end

      decode_cycles_valid_q <= verdict_done;
      if (verdict_done) begin
        decode_cycles_q <= verdict_time_q;
      end
    end
  end

  // abort reports, one cycle after the abort
  logic setup_report_valid_q;
  logic decode_report_valid_q;
  report_t setup_report_q;
  report_t decode_report_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      setup_report_valid_q <= 1'b0;
      decode_report_valid_q <= 1'b0;
      setup_report_q <= '0;
      decode_report_q <= '0;
    end else begin
      setup_report_valid_q <= abort_q && (setup_valid_q || accept);
      decode_report_valid_q <= abort_q && decode_valid_q;
      setup_report_q <= '{
          aborted: 1'b1,
          stage: ABORT_SETUP,
          slot_parity: setup_valid_q ? setup_job_q.slot_parity : job_i.slot_parity,
          dec_idx: setup_valid_q ? setup_job_q.dec_idx : job_i.dec_idx
      };
      decode_report_q <= '{
          aborted: 1'b1,
          stage: ABORT_DECODE,
          slot_parity: decode_job_q.slot_parity,
          dec_idx: decode_job_q.dec_idx
      };
    end
  end

  // the screen's done already comes one cycle after the last record entered the fifo
  assign report_valid_o[LANE_VERDICT] = verdict_done;
  assign report_valid_o[LANE_SETUP] = setup_report_valid_q;
  assign report_valid_o[LANE_DECODE] = decode_report_valid_q;
  assign report_o[LANE_VERDICT] = '{
          aborted: 1'b0,
          stage: ABORT_QUEUED,
          slot_parity: verdict_parity,
          dec_idx: verdict_dec_idx
      };
  assign report_o[LANE_SETUP] = setup_report_q;
  assign report_o[LANE_DECODE] = decode_report_q;

  // the job carries the candidate's flag summary, so the bank flags are not needed here
  logic unused_inputs;
  assign unused_inputs = ^{cce_zero_i, cce_sat_i, cfg_e, cfg_mode};

  `UMT_ASSERT_INIT(engine_id_in_range, ENGINE_ID < NUM_ENGINES)
  `UMT_ASSERT_KNOWN(job_valid_known, job_valid_i)
  `UMT_ASSERT_KNOWN(tick_known, tick_i)
  `UMT_ASSERT_KNOWN(rec_ready_known, rec_ready_i)
  `UMT_ASSERT_KNOWN(report_valid_known, report_valid_o)
  `UMT_ASSERT(setup_n_matches_codecfg, cfg_done && setup_valid_q |-> cfg_n_log2 == code_log2(
                                       setup_job_q.al))
  `UMT_ASSERT(setup_mode_matches_codecfg, cfg_done && setup_valid_q |-> cfg_mode == code_mode(
                                          setup_job_q.al, setup_job_q.dci_size))
  `UMT_ASSERT(pbch_job_code, job_valid_i && job_i.pbch |-> (job_i.al == PBCH_AL) &&
                             (job_i.dci_size == A_W'(PBCH_A)) && (job_i.rnti_mask == '0))
  `UMT_ASSERT(pdcch_job_v, job_valid_i && !job_i.pbch |-> job_i.v == '0)
  `UMT_ASSERT(core_idle_on_write, ch_we && decode_valid_q |-> !core_busy)
  `UMT_ASSERT(verdict_lane_alone, report_valid_o[LANE_VERDICT] |-> !report_o[LANE_VERDICT].aborted)
  `UMT_ASSERT(rec_valid_stable, rec_valid_o && !rec_ready_i |=> rec_valid_o)
  `UMT_ASSERT(decode_time_covers_permute,
              decode_cycles_valid_q |-> decode_cycles_q > COUNT_W'(NUM_SUBBLOCKS))
  `UMT_COVER(three_jobs_held, setup_valid_q && decode_valid_q && !verdict_ready)

endmodule
