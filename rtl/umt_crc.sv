module umt_crc
  import umt_pkg::*;
  import umt_tables_pkg::*;
(
    input  logic                                clk_i,
    input  logic                                rst_ni,
    input  logic                                start_i,
    input  logic    [      K_W-1:0]             k_i,
    input  logic    [      A_W-1:0]             a_i,
    input  logic                                pbch_i,
    input  logic    [LIST_SIZE-1:0]             surv_active_i,
    input  metric_t [LIST_SIZE-1:0]             surv_metric_i,
    input  logic    [LIST_SIZE-1:0][ MAX_K-1:0] surv_bits_i,
    input  logic    [ NUM_RNTI-1:0]             rnti_mask_i,
    input  rnti_t   [ NUM_RNTI-1:0]             rnti_value_i,
    output logic                                busy_o,
    output logic                                done_o,
    output logic    [ NUM_RNTI-1:0]             match_o,
    output logic    [ NUM_RNTI-1:0][PATH_W-1:0] best_path_o,
    output metric_t [ NUM_RNTI-1:0]             best_metric_o,
    output metric_t                             best_overall_metric_o,
    input  logic    [   PATH_W-1:0]             payload_path_i,
    output logic    [    MAX_A-1:0]             payload_o
);
  `include "umt_assert.svh"

  localparam int unsigned LANES = IL_ROW;
  localparam int unsigned LANE_W = $clog2(LANES);
  localparam int unsigned ROW_W = $clog2(IL_ROWS);
  localparam int unsigned TAKE_W = LANE_W + 1;
  localparam int unsigned PATTERN_W = 8;
  localparam int unsigned CHECK_W = CRC_W - RNTI_W;
  localparam int unsigned PIPE_STAGES = 3;
  localparam int unsigned DRAIN_W = $clog2(PIPE_STAGES + 1);
  localparam logic [ROW_W-1:0] LAST_ROW = ROW_W'(IL_ROWS - 1);

  typedef enum logic [2:0] {
    ST_IDLE,
    ST_PREP,
    ST_WALK,
    ST_DRAIN,
    ST_MATCH,
    ST_SELECT
  } state_e;

  state_e state_q, state_d;
  logic [ROW_W-1:0] row_q, row_d;
  logic [DRAIN_W-1:0] drain_q, drain_d;
  logic done_q;

  // job captured at start, so the core can begin its next decode
  logic [K_W-1:0] k_q;
  logic [A_W-1:0] a_q;
  logic pbch_q;
  logic [PATTERN_W-1:0] drop_q;
  logic [MAX_A-1:0] payload_mask_q;
  logic [LIST_SIZE-1:0] active_q;
  metric_t [LIST_SIZE-1:0] metric_q;
  logic [NUM_RNTI-1:0] mask_q;
  rnti_t [NUM_RNTI-1:0] rnti_q;
  logic [LIST_SIZE-1:0][LIST_SIZE-1:0] beats_q;

  always_ff @(posedge clk_i) begin
    if (start_i) begin
      k_q      <= k_i;
      a_q      <= a_i;
      pbch_q   <= pbch_i;
      active_q <= surv_active_i;
      metric_q <= surv_metric_i;
      mask_q   <= rnti_mask_i;
      rnti_q   <= rnti_value_i;
    end
    if (state_q == ST_PREP) begin
      drop_q <= PATTERN_W'(MAX_K) - k_q;
      payload_mask_q <= ~({MAX_A{1'b1}} << a_q);
      for (int unsigned path = 0; path < LIST_SIZE; path++) begin
        for (int unsigned other = 0; other < LIST_SIZE; other++) begin
          beats_q[path][other] <= (metric_q[path] < metric_q[other]) ||
              ((metric_q[path] == metric_q[other]) && (path < other));
        end
      end
    end
  end

  // stage r, pattern and column rom rows
  logic r_valid_q;
  logic [ROW_W-1:0] r_row_q;
  logic [LANES*PATTERN_W-1:0] r_pattern_q;
  logic [LANES*CRC_W-1:0] r_column_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      r_valid_q <= 1'b0;
      r_row_q   <= '0;
    end else begin
      r_valid_q <= (state_q == ST_WALK);
      r_row_q   <= row_q;
    end
  end

  always_ff @(posedge clk_i) begin
    r_pattern_q <= il_pattern_row(row_q);
    r_column_q  <= crc_column_row(row_q);
  end

  // stage k, interleaver entries kept for this K and their order among the row
  logic k_valid_q;
  logic [ROW_W-1:0] k_row_q;
  logic [LANES-1:0] k_kept_q;
  logic [LANES-1:0][LANE_W-1:0] k_prefix_q;
  logic [TAKE_W-1:0] k_take_q;
  logic [LANES*CRC_W-1:0] k_column_q;
  logic [LANES-1:0] kept;
  logic [LANES-1:0][LANE_W-1:0] prefix;
  logic [TAKE_W-1:0] take;

  always_comb begin
    take = '0;
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      kept[lane] = ((r_row_q * LANES + lane) < MAX_K) &&
          (r_pattern_q[lane*PATTERN_W+:PATTERN_W] >= drop_q);
      prefix[lane] = LANE_W'(take);
      take = take + {{(TAKE_W - 1) {1'b0}}, kept[lane]};
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      k_valid_q <= 1'b0;
      k_row_q   <= '0;
    end else begin
      k_valid_q <= r_valid_q;
      k_row_q   <= r_row_q;
    end
  end

  always_ff @(posedge clk_i) begin
    k_kept_q   <= kept;
    k_prefix_q <= prefix;
    k_take_q   <= take;
    k_column_q <= r_column_q;
  end

  // survivor bits, syndromes and frames
  logic [LIST_SIZE-1:0][CRC_W-1:0] syndrome_q;
  logic [CRC_W-1:0] leading_ones;
  logic [MAX_A-1:0] payload_q;

  // the pbch crc runs over the block alone
  assign leading_ones = pbch_q ? '0 : crc_ones(k_q);

  umt_crc_paths u_paths (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .start_i       (start_i),
      .surv_bits_i   (surv_bits_i),
      .prep_i        (state_q == ST_PREP),
      .leading_ones_i(leading_ones),
      .k_valid_i     (k_valid_q),
      .k_row_i       (k_row_q),
      .k_kept_i      (k_kept_q),
      .k_prefix_i    (k_prefix_q),
      .k_take_i      (k_take_q),
      .k_column_i    (k_column_q),
      .drop_i        (drop_q),
      .payload_mask_i(payload_mask_q),
      .payload_path_i(payload_path_i),
      .syndrome_o    (syndrome_q),
      .payload_o     (payload_q)
  );

  // rnti match, and a pbch match on a zero syndrome reported in lane 0
  logic [LIST_SIZE-1:0][NUM_RNTI-1:0] hit_q;

  always_ff @(posedge clk_i) begin
    if (state_q == ST_MATCH) begin
      for (int unsigned path = 0; path < LIST_SIZE; path++) begin
        for (int unsigned rnti = 0; rnti < NUM_RNTI; rnti++) begin
          if (pbch_q) begin
            hit_q[path][rnti] <= active_q[path] && (rnti == 0) && (syndrome_q[path] == '0);
          end else begin
            hit_q[path][rnti] <= active_q[path] && mask_q[rnti] &&
                (syndrome_q[path][CRC_W-1-:CHECK_W] == '0) &&
                (syndrome_q[path][RNTI_W-1:0] == rnti_q[rnti]);
          end
        end
      end
    end
  end

  // smallest metric among the candidate paths, lowest slot on a tie
  function automatic logic [PATH_W-1:0] pick_path(logic [LIST_SIZE-1:0] candidate,
                                                  logic [LIST_SIZE-1:0][LIST_SIZE-1:0] beats);
    logic [PATH_W-1:0] result;
    logic wins;
    result = '0;
    for (int unsigned path = 0; path < LIST_SIZE; path++) begin
      wins = candidate[path];
      for (int unsigned other = 0; other < LIST_SIZE; other++) begin
        if (other != path && candidate[other] && !beats[path][other]) wins = 1'b0;
      end
      if (wins) result |= PATH_W'(path);
    end
    return result;
  endfunction

  logic [NUM_RNTI-1:0] match_q;
  logic [NUM_RNTI-1:0][PATH_W-1:0] best_path_q;
  metric_t [NUM_RNTI-1:0] best_metric_q;
  metric_t best_overall_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      match_q <= '0;
    end else if (start_i) begin
      match_q <= '0;
    end else if (state_q == ST_SELECT) begin
      for (int unsigned rnti = 0; rnti < NUM_RNTI; rnti++) begin
        match_q[rnti] <= (hit_q[0][rnti] || hit_q[1][rnti] || hit_q[2][rnti] || hit_q[3][rnti] ||
            hit_q[4][rnti] || hit_q[5][rnti] || hit_q[6][rnti] || hit_q[7][rnti]);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (state_q == ST_SELECT) begin
      for (int unsigned rnti = 0; rnti < NUM_RNTI; rnti++) begin
        logic [LIST_SIZE-1:0] candidate;
        logic [PATH_W-1:0] winner;
        for (int unsigned path = 0; path < LIST_SIZE; path++) begin
          candidate[path] = hit_q[path][rnti];
        end
        winner = pick_path(candidate, beats_q);
        best_path_q[rnti]   <= winner;
        best_metric_q[rnti] <= metric_q[winner];
      end
      best_overall_q <= metric_q[pick_path(active_q, beats_q)];
    end
  end

  assign payload_o = payload_q;

  // sequencing
  always_comb begin
    state_d = state_q;
    row_d   = row_q;
    drain_d = drain_q;

    case (state_q)
      ST_IDLE:   ;
      ST_PREP: begin
        state_d = ST_WALK;
        row_d   = '0;
      end
      ST_WALK: begin
        row_d = row_q + 1'b1;
        if (row_q == LAST_ROW) begin
          state_d = ST_DRAIN;
          drain_d = '0;
        end
      end
      ST_DRAIN: begin
        drain_d = drain_q + 1'b1;
        if (drain_q == DRAIN_W'(PIPE_STAGES - 1)) state_d = ST_MATCH;
      end
      ST_MATCH:  state_d = ST_SELECT;
      ST_SELECT: state_d = ST_IDLE;
      default:   state_d = ST_IDLE;
    endcase

    if (start_i) state_d = ST_PREP;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= ST_IDLE;
      row_q   <= '0;
      drain_q <= '0;
      done_q  <= 1'b0;
    end else begin
      state_q <= state_d;
      row_q   <= row_d;
      drain_q <= drain_d;
      done_q  <= (state_q == ST_SELECT);
    end
  end

  assign busy_o = (state_q != ST_IDLE);
  assign done_o = done_q;
  assign match_o = match_q;
  assign best_path_o = best_path_q;
  assign best_metric_o = best_metric_q;
  assign best_overall_metric_o = best_overall_q;

  `UMT_ASSERT(a_no_start_while_busy, start_i |-> !busy_o)
  `UMT_ASSERT(a_k_in_range, start_i |-> (k_i >= K_W'(MIN_K)) && (k_i <= K_W'(MAX_K)))
  `UMT_ASSERT(a_a_fits_k, start_i |-> (a_i + K_W'(CRC_W) <= k_i) && (a_i != '0))
  `UMT_ASSERT(a_first_path_active, start_i |-> surv_active_i[0])
  `UMT_ASSERT(a_pbch_code, start_i && pbch_i |-> (k_i == K_W'(PBCH_K)) && (a_i == A_W'(PBCH_A)))
  `UMT_ASSERT(a_pbch_lane_zero, done_o && pbch_q |-> match_o[NUM_RNTI-1:1] == '0)
  `UMT_ASSERT(a_done_pulse, done_o |=> !done_o)
  `UMT_ASSERT_KNOWN(a_done_known, done_o)
  `UMT_ASSERT_KNOWN(a_result_known, done_o ? {match_o, best_path_o, best_overall_metric_o} : '0)

endmodule
