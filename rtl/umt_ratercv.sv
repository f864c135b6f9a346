module umt_ratercv
  import umt_pkg::*;
(
    input  logic                       clk_i,
    input  logic                       rst_ni,
    input  logic                       start_i,
    output logic                       ready_o,
    input  logic                       abort_i,
    input  coreset_t                   coreset_i,
    input  logic      [     CCE_W-1:0] first_cce_i,
    input  logic      [     CCE_W-1:0] global_cce_i,
    input  al_e                        al_i,
    input  logic      [   CINIT_W-1:0] cinit_i,
    input  logic                       pbch_i,
    input  logic      [       V_W-1:0] v_i,
    input  logic      [           3:0] n_log2_i,
    input  rm_mode_e                   mode_i,
    output logic                       rd_req_o,
    output logic      [REG_ADDR_W-1:0] rd_addr_o,
    input  logic                       rd_gnt_i,
    input  logic                       rd_valid_i,
    input  reg_word_t                  rd_data_i,
    output logic                       setup_done_o,
    output logic      [ ABS_SUM_W-1:0] abs_sum_o,
    output logic      [ LLR_CNT_W-1:0] zero_count_o,
    output logic      [ LLR_CNT_W-1:0] neg_count_o,
    output logic      [ LLR_CNT_W-1:0] sat_count_o,
    input  logic                       xfer_start_i,
    output logic                       ch_we_o,
    output logic      [   N_IDX_W-1:0] ch_idx_o,
    output llr_t      [ BEAT_LLRS-1:0] ch_llr_o,
    output logic                       ch_last_o
);
  `include "umt_assert.svh"

  localparam int unsigned REG_CNT_W = 7;
  localparam int unsigned K_IDX_W = E_W;
  localparam int unsigned OUTSTANDING_W = 4;
  localparam int unsigned MAG_W = LLR_W;
  localparam int unsigned GROUPS = 3;
  localparam int unsigned GROUP_LANES = LLRS_PER_REG / GROUPS;
  localparam int unsigned GROUP_SUM_W = MAG_W + 3;
  localparam int unsigned LANE_CNT_W = 5;
  localparam int unsigned BLOCK_W = 5;

  localparam logic [BLOCK_W-1:0] SUBBLOCK_PATTERN[NUM_SUBBLOCKS] = '{
      5'd0,
      5'd1,
      5'd2,
      5'd4,
      5'd3,
      5'd5,
      5'd6,
      5'd7,
      5'd8,
      5'd16,
      5'd9,
      5'd17,
      5'd10,
      5'd18,
      5'd11,
      5'd19,
      5'd12,
      5'd20,
      5'd13,
      5'd21,
      5'd14,
      5'd22,
      5'd15,
      5'd23,
      5'd24,
      5'd25,
      5'd26,
      5'd28,
      5'd27,
      5'd29,
      5'd30,
      5'd31
  };

  typedef enum logic [1:0] {
    ST_IDLE,
    ST_GATHER,
    ST_DONE,
    ST_XFER
  } state_e;

  state_e state_d, state_q;
  logic start;
  logic order_busy;
  logic [OUTSTANDING_W-1:0] outstanding_q;
  logic [OUTSTANDING_W-1:0] outstanding_d;
  logic [OUTSTANDING_W-1:0] stale_q;
  logic take_reg;

  assign start = start_i && ready_o;
  assign ready_o = (state_q == ST_IDLE) && !order_busy;
  assign take_reg = rd_valid_i && (stale_q == '0) && (state_q == ST_GATHER);

  // job parameters
  logic [3:0] n_log2_q;
  rm_mode_e mode_q;
  logic [E_W-1:0] e_bits_q;
  logic [REG_CNT_W-1:0] regs_total_q;
  logic [N_IDX_W:0] code_len;
  logic [E_W-1:0] e_bits;

  assign code_len = (N_IDX_W + 1)'(1'b1) << n_log2_i;
  assign e_bits   = al_e_bits(al_i);

  always_ff @(posedge clk_i) begin
    if (start) begin
      n_log2_q <= n_log2_i;
      mode_q <= mode_i;
      e_bits_q <= e_bits;
      regs_total_q <= REG_CNT_W'(REGS_PER_CCE) << al_i;
    end
  end

  // reg order and bank requests
  umt_ratercv_order u_order (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .start_i(start),
      .abort_i(abort_i),
      .coreset_i(coreset_i),
      .first_cce_i(first_cce_i),
      .global_cce_i(global_cce_i),
      .al_i(al_i),
      .pbch_i(pbch_i),
      .busy_o(order_busy),
      .req_o(rd_req_o),
      .addr_o(rd_addr_o),
      .gnt_i(rd_gnt_i)
  );

  // reads still in flight at an abort return before any read of the next job, because the
  // bank latency is fixed, so the next job can start at once and drop that many returns
  assign outstanding_d = outstanding_q + OUTSTANDING_W'(rd_req_o && rd_gnt_i)
      - OUTSTANDING_W'(rd_valid_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      outstanding_q <= '0;
      stale_q <= '0;
    end else begin
      outstanding_q <= outstanding_d;
      if (abort_i) begin
        stale_q <= outstanding_d;
      end else if (rd_valid_i && (stale_q != '0)) begin
        stale_q <= stale_q - 1'b1;
      end
    end
  end

  // scrambling sequence
  logic [LLRS_PER_REG-1:0] scram_bits;

  umt_ratercv_scram u_scram (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .load_i(start),
      .cinit_i(cinit_i),
      .v_i(v_i),
      .advance_i(take_reg),
      .bits_o(scram_bits)
  );

  // circular-buffer position of each reg
  logic [REG_CNT_W-1:0] regs_seen_q;
  logic [K_IDX_W-1:0] k_base_q;
  logic [N_IDX_W-1:0] m_base_q;
  logic [N_IDX_W:0] m_next;
  logic [N_IDX_W:0] code_len_q;
  logic [LLRS_PER_REG-1:0] lane_first;

  assign code_len_q = (N_IDX_W + 1)'(1'b1) << n_log2_q;
  assign m_next = {1'b0, m_base_q} + (N_IDX_W + 1)'(LLRS_PER_REG);

  always_comb begin
    for (int unsigned t = 0; t < LLRS_PER_REG; t++) begin
      lane_first[t] = (mode_q != RM_REPETITION)
          || ((k_base_q + K_IDX_W'(t)) < K_IDX_W'(code_len_q));
    end
  end

  always_ff @(posedge clk_i) begin
    if (start) begin
      regs_seen_q <= '0;
      k_base_q <= '0;
      m_base_q <= (mode_i == RM_PUNCTURING) ? N_IDX_W'(code_len - (N_IDX_W + 1)'(e_bits)) : '0;
    end else if (take_reg) begin
      regs_seen_q <= regs_seen_q + 1'b1;
      k_base_q <= k_base_q + K_IDX_W'(LLRS_PER_REG);
      if ((mode_q == RM_REPETITION) && (m_next >= code_len_q)) begin
        m_base_q <= N_IDX_W'(m_next - code_len_q);
      end else begin
        m_base_q <= N_IDX_W'(m_next);
      end
    end
  end

  // the stream port clamps -128, which could not be negated here
  logic has_min_llr;

  always_comb begin
    has_min_llr = 1'b0;
    for (int unsigned t = 0; t < LLRS_PER_REG; t++) begin
      has_min_llr = has_min_llr || (rd_data_i[t*LLR_W+:LLR_W] == 8'h80);
    end
  end

  // stage 0, capture
  typedef llr_t [LLRS_PER_REG-1:0] reg_llrs_t;

  logic valid0_q, last0_q;
  reg_llrs_t llr0_q;
  logic [LLRS_PER_REG-1:0] scram0_q;
  logic [LLRS_PER_REG-1:0] first0_q;
  logic [N_IDX_W-1:0] base0_q;

  always_ff @(posedge clk_i) begin
    if (take_reg) begin
      llr0_q   <= reg_llrs_t'(rd_data_i);
      scram0_q <= scram_bits;
      first0_q <= lane_first;
      base0_q  <= m_base_q;
      last0_q  <= (regs_seen_q == regs_total_q - 1'b1);
    end
  end

  // stage 1, descramble and classify
  logic valid1_q, last1_q;
  llr_t [LLRS_PER_REG-1:0] llr1_q;
  logic [LLRS_PER_REG-1:0][MAG_W-1:0] mag1_q;
  logic [LLRS_PER_REG-1:0] zero1_q;
  logic [LLRS_PER_REG-1:0] neg1_q;
  logic [LLRS_PER_REG-1:0] sat1_q;
  logic [LLRS_PER_REG-1:0] first1_q;
  logic [N_IDX_W-1:0] base1_q;

  always_ff @(posedge clk_i) begin
    if (valid0_q) begin
      for (int unsigned t = 0; t < LLRS_PER_REG; t++) begin
        llr1_q[t]  <= scram0_q[t] ? -llr0_q[t] : llr0_q[t];
        mag1_q[t]  <= llr0_q[t][LLR_W-1] ? $unsigned(-llr0_q[t]) : $unsigned(llr0_q[t]);
        zero1_q[t] <= (llr0_q[t] == '0);
        neg1_q[t]  <= (llr0_q[t] < 0);
        sat1_q[t]  <= (llr0_q[t] >= llr_t'(LLR_MAX)) || (llr0_q[t] <= -llr_t'(LLR_MAX));
      end
      first1_q <= first0_q;
      base1_q  <= base0_q;
      last1_q  <= last0_q;
    end
  end

  // stage 2, partial quality sums
  logic valid2_q, last2_q;
  logic [GROUPS-1:0][GROUP_SUM_W-1:0] group_sum_q;
  logic [LANE_CNT_W-1:0] zero2_q, neg2_q, sat2_q;
  logic [GROUPS-1:0][GROUP_SUM_W-1:0] group_sum;
  logic [LANE_CNT_W-1:0] zero_lanes, neg_lanes, sat_lanes;

  always_comb begin
    for (int unsigned g = 0; g < GROUPS; g++) begin
      group_sum[g] = '0;
      for (int unsigned i = 0; i < GROUP_LANES; i++) begin
        group_sum[g] = group_sum[g] + GROUP_SUM_W'(mag1_q[g*GROUP_LANES+i]);
      end
    end
    zero_lanes = '0;
    neg_lanes  = '0;
    sat_lanes  = '0;
    for (int unsigned t = 0; t < LLRS_PER_REG; t++) begin
      zero_lanes = zero_lanes + LANE_CNT_W'(zero1_q[t]);
      neg_lanes  = neg_lanes + LANE_CNT_W'(neg1_q[t]);
      sat_lanes  = sat_lanes + LANE_CNT_W'(sat1_q[t]);
    end
  end

  always_ff @(posedge clk_i) begin
    if (valid1_q) begin
      group_sum_q <= group_sum;
      zero2_q <= zero_lanes;
      neg2_q <= neg_lanes;
      sat2_q <= sat_lanes;
    end
  end

  // stage 3, accumulate
  logic [ABS_SUM_W-1:0] abs_sum_q;
  logic [LLR_CNT_W-1:0] zero_count_q, neg_count_q, sat_count_q;

  always_ff @(posedge clk_i) begin
    if (start) begin
      abs_sum_q <= '0;
      zero_count_q <= '0;
      neg_count_q <= '0;
      sat_count_q <= '0;
    end else if (valid2_q) begin
      abs_sum_q <= abs_sum_q + ABS_SUM_W'(group_sum_q[0]) + ABS_SUM_W'(group_sum_q[1])
          + ABS_SUM_W'(group_sum_q[2]);
      zero_count_q <= zero_count_q + LLR_CNT_W'(zero2_q);
      neg_count_q <= neg_count_q + LLR_CNT_W'(neg2_q);
      sat_count_q <= sat_count_q + LLR_CNT_W'(sat2_q);
    end
  end

  // y buffer
  logic [BLOCK_W-1:0] xfer_block_q;
  logic xfer_issue_q;
  logic ybuf_valid;
  logic [BLOCK_W-1:0] ybuf_block;
  ysum_t [BEAT_LLRS-1:0] ybuf_y;

  umt_ratercv_ybuf u_ybuf (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .n_log2_i(n_log2_q),
      .wr_valid_i(valid1_q),
      .wr_base_i(base1_q),
      .wr_first_i(first1_q),
      .wr_llr_i(llr1_q),
      .rd_valid_i(xfer_issue_q),
      .rd_block_i(xfer_block_q),
      .rd_valid_o(ybuf_valid),
      .rd_block_o(ybuf_block),
      .rd_y_o(ybuf_y)
  );

  // control
  always_comb begin
    state_d = state_q;
    case (state_q)
      ST_IDLE: begin
        if (start) begin
          state_d = ST_GATHER;
        end
      end
      ST_GATHER: begin
        if (valid2_q && last2_q) begin
          state_d = ST_DONE;
        end
      end
      ST_DONE: begin
        if (xfer_start_i) begin
          state_d = ST_XFER;
        end
      end
      ST_XFER: begin
        if (ch_we_o && ch_last_o) begin
          state_d = ST_IDLE;
        end
      end
      default: state_d = ST_IDLE;
    endcase
    if (abort_i) begin
      state_d = ST_IDLE;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= ST_IDLE;
      valid0_q <= 1'b0;
      valid1_q <= 1'b0;
      valid2_q <= 1'b0;
      last2_q <= 1'b0;
      xfer_issue_q <= 1'b0;
      xfer_block_q <= '0;
    end else begin
      state_q  <= state_d;
      valid0_q <= take_reg && !abort_i;
      valid1_q <= valid0_q && !abort_i;
      valid2_q <= valid1_q && !abort_i;
      last2_q  <= last1_q;

      if (abort_i) begin
        xfer_issue_q <= 1'b0;
        xfer_block_q <= '0;
      end else if (state_q == ST_DONE && xfer_start_i) begin
        xfer_issue_q <= 1'b1;
        xfer_block_q <= '0;
      end else if (xfer_issue_q) begin
        xfer_block_q <= xfer_block_q + 1'b1;
        if (xfer_block_q == BLOCK_W'(NUM_SUBBLOCKS - 1)) begin
          xfer_issue_q <= 1'b0;
        end
      end
    end
  end

  // channel write, saturate and fill punctured and shortened positions
  logic [N_IDX_W-1:0] block_start;
  logic [N_IDX_W-1:0] code_block_start;
  logic [N_IDX_W:0] punct_end;
  logic [4:0] lanes_used;
  llr_t [BEAT_LLRS-1:0] ch_llr;

  assign block_start = N_IDX_W'(ybuf_block) << (n_log2_q - 4'd5);
  assign code_block_start = N_IDX_W'(SUBBLOCK_PATTERN[ybuf_block]) << (n_log2_q - 4'd5);
  assign punct_end = code_len_q - (N_IDX_W + 1)'(e_bits_q);
  assign lanes_used = 5'd1 << (n_log2_q - 4'd5);

  always_comb begin
    for (int unsigned l = 0; l < BEAT_LLRS; l++) begin
      logic [E_W-1:0] position;
      position = E_W'(block_start) + E_W'(l);
      if (5'(l) >= lanes_used) begin
        ch_llr[l] = '0;
      end else if ((mode_q == RM_PUNCTURING) && (position < E_W'(punct_end))) begin
        ch_llr[l] = '0;
      end else if ((mode_q == RM_SHORTENING) && (position >= e_bits_q)) begin
        ch_llr[l] = llr_t'(LLR_MAX);
      end else if (ybuf_y[l] > ysum_t'(LLR_MAX)) begin
        ch_llr[l] = llr_t'(LLR_MAX);
      end else if (ybuf_y[l] < -ysum_t'(LLR_MAX)) begin
        ch_llr[l] = -llr_t'(LLR_MAX);
      end else begin
        ch_llr[l] = llr_t'(ybuf_y[l]);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ch_we_o   <= 1'b0;
      ch_last_o <= 1'b0;
    end else begin
      ch_we_o   <= ybuf_valid && (state_q == ST_XFER) && !abort_i;
      ch_last_o <= ybuf_valid && (ybuf_block == BLOCK_W'(NUM_SUBBLOCKS - 1));
    end
  end

  always_ff @(posedge clk_i) begin
    if (ybuf_valid) begin
      ch_idx_o <= code_block_start;
      ch_llr_o <= ch_llr;
    end
  end

  assign setup_done_o = (state_q == ST_DONE);
  assign abs_sum_o = abs_sum_q;
  assign zero_count_o = zero_count_q;
  assign neg_count_o = neg_count_q;
  assign sat_count_o = sat_count_q;

  `UMT_ASSERT_KNOWN(start_known, start_i)
  `UMT_ASSERT_KNOWN(abort_known, abort_i)
  `UMT_ASSERT_KNOWN(rd_valid_known, rd_valid_i)
  `UMT_ASSERT_KNOWN(xfer_start_known, xfer_start_i)
  `UMT_ASSERT(start_when_ready, start_i |-> ready_o)
  `UMT_ASSERT(xfer_after_setup, xfer_start_i |-> state_q == ST_DONE)
  `UMT_ASSERT(valid_only_outstanding, rd_valid_i |-> outstanding_q != '0)
  `UMT_ASSERT(outstanding_bound, outstanding_q <= OUTSTANDING_W'(REG_RD_LAT + 1))
  `UMT_ASSERT(stale_within_outstanding, stale_q <= outstanding_q)
  `UMT_ASSERT(code_len_legal, state_q != ST_IDLE |-> n_log2_q inside {4'd7, 4'd8, 4'd9})
  `UMT_ASSERT(no_extra_regs, take_reg |-> regs_seen_q < regs_total_q)
  `UMT_ASSERT(llr_clamped, take_reg |-> !has_min_llr)
  `UMT_ASSERT(ch_write_in_xfer, ch_we_o |-> state_q == ST_XFER)
  `UMT_COVER(xfer_done, ch_we_o && ch_last_o)

endmodule
