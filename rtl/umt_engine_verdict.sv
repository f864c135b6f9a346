module umt_engine_verdict
  import umt_pkg::*;
(
    input  logic                               clk_i,
    input  logic                               rst_ni,
    input  logic                               load_i,
    output logic                               ready_o,
    input  job_t                               job_i,
    input  logic    [ABS_SUM_W-1:0]            abs_sum_i,
    input  logic    [LLR_CNT_W-1:0]            zero_count_i,
    input  logic    [LLR_CNT_W-1:0]            neg_count_i,
    input  logic    [LLR_CNT_W-1:0]            sat_count_i,
    input  logic    [      K_W-1:0]            k_i,
    input  logic    [LIST_SIZE-1:0]            surv_active_i,
    input  metric_t [LIST_SIZE-1:0]            surv_metric_i,
    input  logic    [LIST_SIZE-1:0][MAX_K-1:0] surv_bits_i,
    output logic                               done_o,
    output logic                               done_parity_o,
    output logic    [    DEC_W-1:0]            done_dec_idx_o,
    output logic                               rec_valid_o,
    input  logic                               rec_ready_i,
    output rec_t                               rec_o
);
  `include "umt_assert.svh"

  localparam int unsigned REC_FIFO_DEPTH = 4;
  localparam int unsigned REC_COUNT_W = $clog2(REC_FIFO_DEPTH + 1);

  typedef enum logic [1:0] {
    ST_IDLE,
    ST_CRC,
    ST_SCREEN
  } state_e;

  state_e state_d, state_q;
  logic screen_start_q;
  logic crc_done;
  logic screen_done;

  // own copy of the job and the sums, the crc samples the survivors at its start
  job_t job_q;
  logic [ABS_SUM_W-1:0] abs_sum_q;
  logic [LLR_CNT_W-1:0] zero_count_q;
  logic [LLR_CNT_W-1:0] neg_count_q;
  logic [LLR_CNT_W-1:0] sat_count_q;

  always_ff @(posedge clk_i) begin
    if (load_i) begin
      job_q <= job_i;
      abs_sum_q <= abs_sum_i;
      zero_count_q <= zero_count_i;
      neg_count_q <= neg_count_i;
      sat_count_q <= sat_count_i;
    end
  end

  always_comb begin
    state_d = state_q;
    case (state_q)
      ST_IDLE: begin
        if (load_i) begin
          state_d = ST_CRC;
        end
      end
      ST_CRC: begin
        if (crc_done) begin
          state_d = ST_SCREEN;
        end
      end
      ST_SCREEN: begin
        if (screen_done) begin
          state_d = ST_IDLE;
        end
      end
      default: state_d = ST_IDLE;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= ST_IDLE;
      screen_start_q <= 1'b0;
    end else begin
      state_q <= state_d;
      screen_start_q <= (state_q == ST_CRC) && crc_done;
    end
  end

  // crc and rnti match
  logic [NUM_RNTI-1:0] match;
  logic [NUM_RNTI-1:0][PATH_W-1:0] best_path;
  metric_t [NUM_RNTI-1:0] best_metric;
  metric_t best_overall_metric;
  logic [PATH_W-1:0] payload_path;
  logic [MAX_A-1:0] payload;
  logic crc_busy;

  umt_crc u_crc (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .start_i(load_i),
      .k_i(k_i),
      .a_i(job_i.dci_size),
      .surv_active_i(surv_active_i),
      .surv_metric_i(surv_metric_i),
      .surv_bits_i(surv_bits_i),
      .rnti_mask_i(job_i.rnti_mask),
      .rnti_value_i(job_i.rnti_value),
      .busy_o(crc_busy),
      .done_o(crc_done),
      .match_o(match),
      .best_path_o(best_path),
      .best_metric_o(best_metric),
      .best_overall_metric_o(best_overall_metric),
      .payload_path_i(payload_path),
      .payload_o(payload)
  );

  // screen and records
  logic screen_rec_valid;
  logic screen_rec_ready;
  rec_t screen_rec;
  logic screen_busy;

  umt_screen u_screen (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .start_i(screen_start_q),
      .cfg_i(job_q.screen),
      .al_i(job_q.al),
      .abs_sum_i(abs_sum_q),
      .zero_count_i(zero_count_q),
      .neg_count_i(neg_count_q),
      .sat_count_i(sat_count_q),
      .match_i(match),
      .best_path_i(best_path),
      .best_metric_i(best_metric),
      .min_metric_i(best_overall_metric),
      .payload_path_o(payload_path),
      .payload_i(payload),
      .slot_i(job_q.slot),
      .cell_i(job_q.cell_id),
      .first_cce_i(job_q.first_cce),
      .dci_size_i(job_q.dci_size),
      .desc_i(job_q.desc),
      .desc_mask_i(job_q.desc_mask),
      .rnti_owner_i(job_q.rnti_owner),
      .rnti_multi_i(job_q.rnti_multi),
      .rnti_value_i(job_q.rnti_value),
      .cce_zero_any_i(job_q.cce_zero_any),
      .cce_sat_any_i(job_q.cce_sat_any),
      .rec_valid_o(screen_rec_valid),
      .rec_ready_i(screen_rec_ready),
      .rec_o(screen_rec),
      .busy_o(screen_busy),
      .done_o(screen_done)
  );

  logic [REC_COUNT_W-1:0] rec_count;

  umt_fifo #(
      .WIDTH(REC_W),
      .DEPTH(REC_FIFO_DEPTH)
  ) u_rec_fifo (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .flush_i(1'b0),
      .in_valid_i(screen_rec_valid),
      .in_ready_o(screen_rec_ready),
      .in_data_i(screen_rec),
      .out_valid_o(rec_valid_o),
      .out_ready_i(rec_ready_i),
      .out_data_o(rec_o),
      .count_o(rec_count)
  );

  // the screen raises done in the cycle after its last record entered the fifo
  assign done_o = (state_q == ST_SCREEN) && screen_done;
  assign done_parity_o = job_q.slot_parity;
  assign done_dec_idx_o = job_q.dec_idx;
  assign ready_o = (state_q == ST_IDLE);

  logic unused_status;
  assign unused_status = ^{
      crc_busy,
      screen_busy,
      rec_count,
      job_q.global_cce,
      job_q.cinit,
      job_q.pbch,
      job_q.v,
      job_q.coreset,
      job_q.rnti_mask,
      job_q.screen
  };

  `UMT_ASSERT_KNOWN(load_known, load_i)
  `UMT_ASSERT(load_when_ready, load_i |-> ready_o)
  `UMT_ASSERT(crc_done_in_crc, crc_done |-> state_q == ST_CRC)
  `UMT_ASSERT(screen_done_in_screen, screen_done |-> state_q == ST_SCREEN)
  `UMT_ASSERT(rec_valid_stable, rec_valid_o && !rec_ready_i |=> rec_valid_o && $stable(rec_o))
  `UMT_ASSERT(no_seq_from_engine, rec_valid_o |-> rec_o[19:4] == '0)

endmodule
