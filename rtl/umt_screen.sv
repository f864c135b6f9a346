module umt_screen
  import umt_pkg::*;
(
    input  logic                                    clk_i,
    input  logic                                    rst_ni,
    input  logic                                    start_i,
    input  screen_cfg_t                             cfg_i,
    input  al_e                                     al_i,
    input  logic                                    pbch_i,
    input  logic        [ABS_SUM_W-1:0]             abs_sum_i,
    input  logic        [LLR_CNT_W-1:0]             zero_count_i,
    input  logic        [LLR_CNT_W-1:0]             neg_count_i,
    input  logic        [LLR_CNT_W-1:0]             sat_count_i,
    input  logic        [ NUM_RNTI-1:0]             match_i,
    input  logic        [ NUM_RNTI-1:0][PATH_W-1:0] best_path_i,
    input  metric_t     [ NUM_RNTI-1:0]             best_metric_i,
    input  metric_t                                 min_metric_i,
    output logic        [   PATH_W-1:0]             payload_path_o,
    input  logic        [    MAX_A-1:0]             payload_i,
    input  slot_t                                   slot_i,
    input  logic        [   CELL_W-1:0]             cell_i,
    input  logic        [    CCE_W-1:0]             first_cce_i,
    input  logic        [      A_W-1:0]             dci_size_i,
    input  logic        [      V_W-1:0]             v_i,
    input  logic        [  CINIT_W-1:0]             n_id_i,
    input  logic        [   DESC_W-1:0]             desc_i,
    input  logic        [DESC_MASK_W-1:0]           desc_mask_i,
    input  logic        [ NUM_RNTI-1:0][DESC_W-1:0] rnti_owner_i,
    input  logic        [ NUM_RNTI-1:0]             rnti_multi_i,
    input  rnti_t       [ NUM_RNTI-1:0]             rnti_value_i,
    input  logic                                    cce_zero_any_i,
    input  logic                                    cce_sat_any_i,
    output logic                                    rec_valid_o,
    input  logic                                    rec_ready_i,
    output rec_t                                    rec_o,
    output logic                                    busy_o,
    output logic                                    done_o
);
  `include "umt_assert.svh"

  // E = 108 AL is applied as 64 + 32 + 8 + 4, then a shift by the AL code
  localparam int unsigned E_SHIFT_A = 6;
  localparam int unsigned E_SHIFT_B = 5;
  localparam int unsigned E_SHIFT_C = 3;
  localparam int unsigned E_SHIFT_D = 2;
  localparam int unsigned AL_SHIFT_MAX = 4;
  localparam int unsigned THRESH_E_W = THRESH_W + 7 + AL_SHIFT_MAX;
  localparam int unsigned FIELD_W = 8;
  localparam int unsigned FIELD_E_W = FIELD_W + 7 + AL_SHIFT_MAX;
  localparam int unsigned METRIC_SCALE = 4;
  localparam int unsigned MEAN_SCALE = 2;
  localparam int unsigned COUNT_SCALE = 8;
  localparam int unsigned DIFF_W = METRIC_W + METRIC_SCALE + 1;
  localparam int unsigned COMPARE_W = ABS_SUM_W + MEAN_SCALE + 1;
  localparam int unsigned BAL_W = E_W + 1;
  // saturated fraction in 1/64 units, with 64 / 108 taken as 607 / 1024
  localparam int unsigned SAT_W = LLR_CNT_W + 10;
  localparam int unsigned SAT_SHIFT = 10;
  localparam int unsigned SAT_SHIFT_A = 9;
  localparam int unsigned SAT_SHIFT_B = 6;
  localparam int unsigned SAT_SHIFT_C = 5;
  localparam int unsigned RNTI_IDX_MAX = NUM_RNTI - 1;

  typedef enum logic [2:0] {
    ST_IDLE,
    ST_PRODUCT,
    ST_SUM,
    ST_SCALE,
    ST_METRIC,
    ST_VERDICT,
    ST_LOAD,
    ST_EMIT
  } state_e;

  state_e state_q, state_d;

  // job sampled at start
  screen_cfg_t cfg_q;
  al_e al_q;
  logic pbch_q;
  logic [ABS_SUM_W-1:0] abs_sum_q;
  logic [LLR_CNT_W-1:0] zero_count_q, neg_count_q, sat_count_q;
  logic [NUM_RNTI-1:0] match_q;
  metric_t [NUM_RNTI-1:0] best_metric_q;
  metric_t min_metric_q;

  always_ff @(posedge clk_i) begin
    if (start_i) begin
      cfg_q <= cfg_i;
      al_q <= al_i;
      pbch_q <= pbch_i;
      abs_sum_q <= abs_sum_i;
      zero_count_q <= zero_count_i;
      neg_count_q <= neg_count_i;
      sat_count_q <= sat_count_i;
      best_metric_q <= best_metric_i;
      // a pbch decode is screened with the winner's metric, or the smallest one without a match
      if (pbch_i) begin
        match_q <= NUM_RNTI'(match_i[0]);
        min_metric_q <= match_i[0] ? best_metric_i[0] : min_metric_i;
      end else begin
        match_q <= match_i;
        min_metric_q <= min_metric_i;
      end
    end
  end

  // partial products of the settings by 108
  function automatic logic [THRESH_E_W-1:0] times_108_high(logic [THRESH_W-1:0] value);
    return (THRESH_E_W'(value) << E_SHIFT_A) + (THRESH_E_W'(value) << E_SHIFT_B);
  endfunction

  function automatic logic [THRESH_E_W-1:0] times_108_low(logic [THRESH_W-1:0] value);
    return (THRESH_E_W'(value) << E_SHIFT_C) + (THRESH_E_W'(value) << E_SHIFT_D);
  endfunction

  function automatic logic [FIELD_E_W-1:0] field_108_high(logic [FIELD_W-1:0] value);
    return (FIELD_E_W'(value) << E_SHIFT_A) + (FIELD_E_W'(value) << E_SHIFT_B);
  endfunction

  function automatic logic [FIELD_E_W-1:0] field_108_low(logic [FIELD_W-1:0] value);
    return (FIELD_E_W'(value) << E_SHIFT_C) + (FIELD_E_W'(value) << E_SHIFT_D);
  endfunction

  logic [THRESH_E_W-1:0] thresh_high_q, thresh_low_q;
  logic [FIELD_E_W-1:0] mean_high_q, mean_low_q;
  logic [FIELD_E_W-1:0] zero_high_q, zero_low_q;
  logic [FIELD_E_W-1:0] band_high_q, band_low_q;
  logic [SAT_W-1:0] sat_high_q, sat_low_q;
  logic [BAL_W-1:0] balance_q;
  logic [BAL_W-1:0] twice_neg, e_bits;

  assign twice_neg = {1'b0, neg_count_q, 1'b0};
  assign e_bits = BAL_W'(al_e_bits(al_q));

  always_ff @(posedge clk_i) begin
    if (state_q == ST_PRODUCT) begin
      thresh_high_q <= times_108_high(cfg_q.thresh);
      thresh_low_q <= times_108_low(cfg_q.thresh);
      mean_high_q <= field_108_high(cfg_q.min_mean);
      mean_low_q <= field_108_low(cfg_q.min_mean);
      zero_high_q <= field_108_high(cfg_q.zero_max);
      zero_low_q <= field_108_low(cfg_q.zero_max);
      band_high_q <= field_108_high(cfg_q.bal_band);
      band_low_q <= field_108_low(cfg_q.bal_band);
      sat_high_q <= (SAT_W'(sat_count_q) << SAT_SHIFT_A) + (SAT_W'(sat_count_q) << SAT_SHIFT_B);
      sat_low_q <= (SAT_W'(sat_count_q) << SAT_SHIFT_C) - SAT_W'(sat_count_q);
      balance_q <= (twice_neg >= e_bits) ? (twice_neg - e_bits) : (e_bits - twice_neg);
    end
  end

  // settings times E, quality tests and saturated fraction
  logic [THRESH_E_W-1:0] thresh_e_q;
  logic mean_pass_q, zero_pass_q, balance_pass_q;
  logic [ SATFRAC_W-1:0] sat_frac_q;
  logic [THRESH_E_W-1:0] thresh_108_q;
  logic [FIELD_E_W-1:0] mean_108_q, zero_108_q, band_108_q;
  logic [SAT_W-1:0] sat_607_q;
  logic [FIELD_E_W-1:0] mean_e, zero_e, band_e;
  logic [SAT_W-1:0] sat_scaled;

  always_ff @(posedge clk_i) begin
    if (state_q == ST_SUM) begin
      thresh_108_q <= thresh_high_q + thresh_low_q;
      mean_108_q <= mean_high_q + mean_low_q;
      zero_108_q <= zero_high_q + zero_low_q;
      band_108_q <= band_high_q + band_low_q;
      sat_607_q <= sat_high_q + sat_low_q;
    end
  end

  assign mean_e = mean_108_q << al_q;
  assign zero_e = zero_108_q << al_q;
  assign band_e = band_108_q << al_q;
  assign sat_scaled = (sat_607_q >> SAT_SHIFT) >> al_q;

  always_ff @(posedge clk_i) begin
    if (state_q == ST_SCALE) begin
      thresh_e_q <= thresh_108_q << al_q;
      mean_pass_q <= (COMPARE_W'(abs_sum_q) << MEAN_SCALE) >= COMPARE_W'(mean_e);
      zero_pass_q <= (COMPARE_W'(zero_count_q) << COUNT_SCALE) <= COMPARE_W'(zero_e);
      balance_pass_q <= (COMPARE_W'(balance_q) << COUNT_SCALE) <= COMPARE_W'(band_e);
      sat_frac_q <= (sat_scaled > SAT_W'({SATFRAC_W{1'b1}})) ? '1 : SATFRAC_W'(sat_scaled);
    end
  end

  // metric margins, THRESH x E - 16 M
  logic [NUM_RNTI-1:0][DIFF_W-1:0] margin_q;
  logic [DIFF_W-1:0] min_margin_q;

  // two's complement, so the top bit is set when 16 M is above THRESH x E
  function automatic logic [DIFF_W-1:0] margin(logic [THRESH_E_W-1:0] thresh_e, metric_t metric);
    return DIFF_W'(thresh_e) - (DIFF_W'(metric) << METRIC_SCALE);
  endfunction

  always_ff @(posedge clk_i) begin
    if (state_q == ST_METRIC) begin
      for (int unsigned rnti = 0; rnti < NUM_RNTI; rnti++) begin
        margin_q[rnti] <= margin(thresh_e_q, best_metric_q[rnti]);
      end
      min_margin_q <= margin(thresh_e_q, min_metric_q);
    end
  end

  // per-rnti verdict and reliability
  logic [NUM_RNTI-1:0] pass_q;
  logic [NUM_RNTI-1:0][RELIAB_W-1:0] reliability_q;
  logic [3:0] dtx_fail_q;
  logic quality_pass;

  assign quality_pass = mean_pass_q && zero_pass_q && balance_pass_q;

  always_ff @(posedge clk_i) begin
    if (state_q == ST_VERDICT) begin
      for (int unsigned rnti = 0; rnti < NUM_RNTI; rnti++) begin
        logic [DIFF_W-1:0] per_cce;
        per_cce = (margin_q[rnti] >> METRIC_SCALE) >> al_q;
        pass_q[rnti] <= match_q[rnti] && !margin_q[rnti][DIFF_W-1] && quality_pass;
        reliability_q[rnti] <= (per_cce > DIFF_W'({RELIAB_W{1'b1}})) ? '1 : RELIAB_W'(per_cce);
      end
      dtx_fail_q <= {!balance_pass_q, !zero_pass_q, !mean_pass_q, min_margin_q[DIFF_W-1]};
    end
  end

  // record emission, one per cycle
  logic [NUM_RNTI-1:0] pending_q, pending_d;
  logic dtx_pending_q, dtx_pending_d;
  logic sel_valid_q, sel_valid_d;
  logic [RNTI_IDX_W-1:0] sel_idx_q, sel_idx_d;
  logic [PATH_W-1:0] payload_path_q, payload_path_d;
  logic rec_valid_q, rec_valid_d;
  rec_t rec_q, rec_d;
  logic done_q, done_d;
  logic out_free, sel_free, sel_take, last_accepted;
  logic sel_aged_q;
  logic [RNTI_IDX_W-1:0] next_idx;
  rec_dci_t dci;
  rec_dtx_t dtx;
  rec_pbch_t pbch;
  logic pbch_decoded;

  assign out_free = !rec_valid_q || rec_ready_i;
  assign sel_take = out_free && sel_valid_q && sel_aged_q;
  assign sel_free = !sel_valid_q || sel_take;

  always_comb begin
    next_idx = '0;
    for (int unsigned rnti = 0; rnti < NUM_RNTI; rnti++) begin
      if (pending_q[RNTI_IDX_MAX-rnti]) next_idx = RNTI_IDX_W'(RNTI_IDX_MAX - rnti);
    end
  end

  always_comb begin
    dci = '0;
    dci.hdr.slot = slot_i;
    dci.hdr.flag = rnti_multi_i[sel_idx_q];
    dci.hdr.rec_type = REC_DCI;
    dci.cand.cell_id = cell_i;
    dci.cand.al = al_q;
    dci.cand.first_cce = first_cce_i;
    dci.cand.dci_size = dci_size_i;
    dci.cand.desc = rnti_owner_i[sel_idx_q];
    dci.rnti_idx = sel_idx_q;
    dci.rnti = rnti_value_i[sel_idx_q];
    dci.metric = (best_metric_q[sel_idx_q] > metric_t'({PM_W{1'b1}})) ?
        '1 : PM_W'(best_metric_q[sel_idx_q]);
    dci.reliability = reliability_q[sel_idx_q];
    dci.sat_frac = sat_frac_q;
    dci.cce_zero_any = cce_zero_any_i;
    dci.cce_sat_any = cce_sat_any_i;
    dci.payload = payload_i;

    dtx = '0;
    dtx.hdr.slot = slot_i;
    dtx.hdr.rec_type = REC_DTX;
    dtx.cand.cell_id = cell_i;
    dtx.cand.al = al_q;
    dtx.cand.first_cce = first_cce_i;
    dtx.cand.dci_size = dci_size_i;
    dtx.cand.desc = desc_i;
    dtx.desc_mask = desc_mask_i;
    dtx.metric = min_metric_q;
    dtx.abs_sum = abs_sum_q;
    dtx.zero_count = zero_count_q;
    dtx.neg_count = neg_count_q;
    dtx.crc_match = |match_q;
    dtx.fail = dtx_fail_q;

    pbch = '0;
    pbch.hdr.slot = slot_i;
    pbch.hdr.rec_type = REC_PBCH;
    pbch.cand = dtx.cand;
    pbch.metric = min_metric_q;
    pbch.abs_sum = abs_sum_q;
    pbch.zero_count = zero_count_q;
    pbch.neg_count = neg_count_q;
    pbch.fail = dtx_fail_q;
    pbch.desc_mask = desc_mask_i;
    if (pbch_decoded) begin
      pbch.result = PBCH_DECODED;
      pbch.reliability = reliability_q[0];
      pbch.payload = payload_i[PBCH_A-1:0];
    end else if (match_q[0]) begin
      pbch.result = PBCH_SCREENED_OUT;
    end else begin
      pbch.result = PBCH_CRC_FAILED;
    end
    pbch.v = v_i;
    pbch.sat_frac = sat_frac_q;
    pbch.cce_zero_any = cce_zero_any_i;
    pbch.cce_sat_any = cce_sat_any_i;
    pbch.n_id = n_id_i;
  end

  assign pbch_decoded = pass_q[0];

  // the payload register of umt_crc follows payload_path_o by one cycle
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sel_aged_q <= 1'b0;
    end else if ((state_q == ST_EMIT) && sel_free) begin
      sel_aged_q <= 1'b0;
    end else begin
      sel_aged_q <= sel_valid_q;
    end
  end

  assign last_accepted = (state_q == ST_EMIT) && (pending_q == '0) && !sel_valid_q &&
      !dtx_pending_q && out_free;

  always_comb begin
    state_d = state_q;
    pending_d = pending_q;
    dtx_pending_d = dtx_pending_q;
    sel_valid_d = sel_valid_q;
    sel_idx_d = sel_idx_q;
    payload_path_d = payload_path_q;
    rec_valid_d = rec_valid_q;
    rec_d = rec_q;
    done_d = 1'b0;

    case (state_q)
      ST_IDLE: ;
      ST_PRODUCT: state_d = ST_SUM;
      ST_SUM: state_d = ST_SCALE;
      ST_SCALE: state_d = ST_METRIC;
      ST_METRIC: state_d = ST_VERDICT;
      ST_VERDICT: state_d = ST_LOAD;
      // a pbch decode always takes the record path of lane 0, which fetches its payload
      ST_LOAD: begin
        pending_d = pbch_q ? NUM_RNTI'(1) : pass_q;
        dtx_pending_d = !pbch_q && (pass_q == '0) && cfg_q.dtx_enable;
        sel_valid_d = 1'b0;
        state_d = ST_EMIT;
      end
      ST_EMIT: begin
        if (rec_valid_q && rec_ready_i) rec_valid_d = 1'b0;

        if (sel_take) begin
          rec_valid_d = 1'b1;
          rec_d = pbch_q ? rec_t'(pbch) : rec_t'(dci);
        end else if (out_free && !sel_valid_q && dtx_pending_q && (pending_q == '0)) begin
          rec_valid_d = 1'b1;
          rec_d = rec_t'(dtx);
          dtx_pending_d = 1'b0;
        end

        if (sel_free) begin
          sel_valid_d = (pending_q != '0);
          sel_idx_d = next_idx;
          payload_path_d = best_path_i[next_idx];
          pending_d[next_idx] = 1'b0;
        end

        if (last_accepted) begin
          state_d = ST_IDLE;
          done_d  = 1'b1;
        end
      end
      default: state_d = ST_IDLE;
    endcase

    if (start_i) state_d = ST_PRODUCT;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= ST_IDLE;
      pending_q <= '0;
      dtx_pending_q <= 1'b0;
      sel_valid_q <= 1'b0;
      sel_idx_q <= '0;
      payload_path_q <= '0;
      rec_valid_q <= 1'b0;
      rec_q <= '0;
      done_q <= 1'b0;
    end else begin
      state_q <= state_d;
      sel_valid_q <= sel_valid_d;
      sel_idx_q <= sel_idx_d;
      payload_path_q <= payload_path_d;
      rec_valid_q <= rec_valid_d;
      rec_q <= rec_d;
      done_q <= done_d;
      pending_q <= pending_d;
      dtx_pending_q <= dtx_pending_d;
    end
  end

  assign payload_path_o = payload_path_q;
  assign rec_valid_o = rec_valid_q;
  assign rec_o = rec_q;
  assign busy_o = (state_q != ST_IDLE);
  assign done_o = done_q;

  `UMT_ASSERT(a_no_start_while_busy, start_i |-> !busy_o)
  `UMT_ASSERT(a_rec_stable, rec_valid_o && !rec_ready_i |=> rec_valid_o && $stable(rec_o))
  `UMT_ASSERT(a_match_in_mask_order, sel_valid_q && !pbch_q |-> pass_q[sel_idx_q])
  `UMT_ASSERT(a_pbch_lane_zero, sel_valid_q && pbch_q |-> sel_idx_q == '0)
  `UMT_ASSERT(a_pbch_at_al8, start_i && pbch_i |-> al_i == PBCH_AL)
  `UMT_ASSERT(a_done_pulse, done_o |=> !done_o)
  `UMT_ASSERT(a_idle_quiet, (state_q == ST_IDLE) |-> !rec_valid_o)
  `UMT_ASSERT_KNOWN(a_rec_valid_known, rec_valid_o)
  `UMT_ASSERT_KNOWN(a_rec_known, rec_valid_o ? rec_o[REC_W-MAX_A-1:0] : '0)

endmodule
