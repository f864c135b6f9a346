module umt_scl_core
  import umt_pkg::*;
(
    input  logic                                             clk_i,
    input  logic                                             rst_ni,
    input  logic                                             start_i,
    input  logic        [                    3:0]            n_log2_i,
    input  logic        [                K_W-1:0]            k_i,
    input  logic        [              MAX_N-1:0]            frozen_i,
    input  node_class_e [           NODE_IDS-1:0]            node_class_i,
    input  logic                                             abort_next_i,
    input  logic                                             abort_i,
    input  logic                                             ch_we_i,
    input  logic        [            N_IDX_W-1:0]            ch_idx_i,
    input  llr_t        [MAX_N/NUM_SUBBLOCKS-1:0]            ch_llr_i,
    output logic                                             busy_o,
    output logic                                             done_o,
    output logic        [          LIST_SIZE-1:0]            surv_active_o,
    output pm_t         [          LIST_SIZE-1:0]            surv_metric_o,
    output metric_t                                          offset_o,
    output logic        [          LIST_SIZE-1:0][MAX_K-1:0] surv_bits_o
);
  `include "umt_assert.svh"

  localparam int unsigned LOG_PE = $clog2(NUM_PE);
  localparam int unsigned CHUNK_W = (LOG_MAX_N - 1 > LOG_PE + 1) ? LOG_MAX_N - 1 - LOG_PE : 1;
  localparam int unsigned STAGE_W = 4;
  localparam int unsigned LEN_W = $clog2(NODE_MAX_R1 + 1);
  localparam int unsigned LOG_NODE_MAX = $clog2(NODE_MAX_R1);
  localparam int unsigned PIPE_CNT_W = 4;
  localparam int unsigned ABS_W = INT_LLR_W - 1;
  localparam logic [METRIC_W-1:0] OFFSET_MAX = '1;
  localparam logic [PM_W-1:0] METRIC_MAX = '1;
  localparam int unsigned SUM_LANES = 16;
  localparam int unsigned BETA_LANE_W = 8;
  localparam int unsigned BETA_LANES = NODE_MAX_R1 / BETA_LANE_W;

  typedef logic [PIPE_CNT_W-1:0] pipe_cnt_t;

  // control
  logic step_valid;
  logic step_g;
  logic step_root;
  logic [STAGE_W-1:0] step_stage;
  logic [CHUNK_W-1:0] step_chunk;
  logic [STAGE_W-1:0] next_stage;
  logic [CHUNK_W-1:0] next_chunk;
  logic next_root;
  logic step_first;
  logic step_last;
  node_class_e step_class;
  logic rate0_upd;
  logic wait_sel;
  logic [STAGE_W-1:0] node_stage;
  logic [STAGE_W-1:0] node_target;
  logic node_store;
  logic sel_done;
  logic pipes_idle;

  umt_scl_ctrl #(
      .SUM_LANES(SUM_LANES)
  ) u_ctrl (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .start_i      (start_i),
      .abort_i      (abort_i),
      .n_log2_i     (n_log2_i),
      .node_class_i (node_class_i),
      .sel_done_i   (sel_done),
      .pipes_idle_i (pipes_idle),
      .busy_o       (busy_o),
      .done_o       (done_o),
      .step_valid_o (step_valid),
      .step_g_o     (step_g),
      .step_root_o  (step_root),
      .step_stage_o (step_stage),
      .step_chunk_o (step_chunk),
      .step_first_o (step_first),
      .step_last_o  (step_last),
      .step_class_o (step_class),
      .rate0_upd_o  (rate0_upd),
      .wait_sel_o   (wait_sel),
      .next_stage_o (next_stage),
      .next_chunk_o (next_chunk),
      .next_root_o  (next_root),
      .node_stage_o (node_stage),
      .node_target_o(node_target),
      .node_store_o (node_store)
  );

  // path state
  logic [LIST_SIZE-1:0] active_q;
  pm_t [LIST_SIZE-1:0] metric_q;
  metric_t offset_q;

  // f and g array with its stage memories
  logic [LIST_SIZE-1:0][NUM_PE-1:0] step_beta;
  logic pe_calc_valid;
  logic pe_valid;
  int_llr_t [LIST_SIZE-1:0][NUM_PE-1:0] pe_llr;
  logic sv_valid_q;
  logic [LIST_SIZE-1:0][PATH_W-1:0] sv_parent_q;

  umt_scl_pe u_pe (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .n_log2_i     (n_log2_i),
      .active_i     (active_q),
      .flush_i      (abort_i),
      .ch_we_i      (ch_we_i && !busy_o),
      .ch_idx_i     (ch_idx_i),
      .ch_llr_i     (ch_llr_i),
      .step_valid_i (step_valid),
      .step_g_i     (step_g),
      .step_root_i  (step_root),
      .step_stage_i (step_stage),
      .step_chunk_i (step_chunk),
      .next_stage_i (next_stage),
      .next_chunk_i (next_chunk),
      .next_root_i  (next_root),
      .step_beta_i  (step_beta),
      .copy_valid_i (sv_valid_q),
      .copy_parent_i(sv_parent_q),
      .calc_valid_o (pe_calc_valid),
      .out_valid_o  (pe_valid),
      .out_llr_o    (pe_llr)
  );

  // tags of the step in the calc stage and of the step whose llrs leave the array
  node_class_e calc_class_q;
  logic [STAGE_W-1:0] calc_stage_q;
  logic calc_first_q;
  logic calc_last_q;
  node_class_e out_class_q;
  logic [STAGE_W-1:0] out_stage_q;
  logic out_first_q;
  logic out_last_q;
  logic out_live;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      calc_class_q <= NC_SPLIT;
      calc_stage_q <= '0;
      calc_first_q <= 1'b0;
      calc_last_q  <= 1'b0;
    end else if (step_valid) begin
      calc_class_q <= step_class;
      calc_stage_q <= step_stage;
      calc_first_q <= step_first;
      calc_last_q  <= step_last;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_class_q <= NC_SPLIT;
      out_stage_q <= '0;
      out_first_q <= 1'b0;
      out_last_q  <= 1'b0;
    end else if (pe_calc_valid) begin
      out_class_q <= calc_class_q;
      out_stage_q <= calc_stage_q;
      out_first_q <= calc_first_q;
      out_last_q  <= calc_last_q;
    end
  end

  assign out_live = pe_valid && !abort_i;

  // penalty sums and fast-node proposals
  logic sum_req;
  logic pat_req;
  logic [NUM_PE-1:0] sum_lane;
  int_llr_t [LIST_SIZE-1:0][NODE_MAX_R1-1:0] pat_llr;
  logic sum_ready;
  logic sum_out;
  pm_t [LIST_SIZE-1:0] sum_zero;
  pm_t [LIST_SIZE-1:0] sum_one;
  logic pat_ready;
  logic pat_out;
  logic [PATH_W-1:0] pat_path;
  logic pat_last;
  logic [LIST_SIZE-1:0] pat_prop_valid;
  pm_t [LIST_SIZE-1:0] pat_penalty;
  logic [LIST_SIZE-1:0][NODE_MAX_R1-1:0] pat_beta;

  assign sum_req = out_live && (out_class_q == NC_RATE0 || out_class_q == NC_REP);
  assign pat_req = out_live && (out_class_q == NC_RATE1 || out_class_q == NC_SPC);

  always_comb begin
    for (int unsigned lane = 0; lane < NUM_PE; lane++) begin
      sum_lane[lane] = (out_stage_q >= STAGE_W'(LOG_PE)) || (lane < (32'd1 << out_stage_q));
    end
    for (int unsigned path = 0; path < LIST_SIZE; path++) begin
      for (int unsigned lane = 0; lane < NODE_MAX_R1; lane++) begin
        pat_llr[path][lane] = pe_llr[path][lane];
      end
    end
  end

  umt_nodes #(
      .SUM_LANES(SUM_LANES)
  ) u_nodes (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .abort_i         (abort_i),
      .sum_valid_i     (sum_req),
      .sum_first_i     (out_first_q),
      .sum_last_i      (out_last_q),
      .sum_rep_i       (out_class_q == NC_REP),
      .sum_lane_i      (sum_lane),
      .sum_llr_i       (pe_llr),
      .sum_ready_o     (sum_ready),
      .sum_valid_o     (sum_out),
      .sum_zero_o      (sum_zero),
      .sum_one_o       (sum_one),
      .pat_valid_i     (pat_req),
      .pat_spc_i       (out_class_q == NC_SPC),
      .pat_size_log2_i (out_stage_q[2:0]),
      .pat_llr_i       (pat_llr),
      .pat_ready_o     (pat_ready),
      .pat_valid_o     (pat_out),
      .pat_path_o      (pat_path),
      .pat_last_o      (pat_last),
      .pat_prop_valid_o(pat_prop_valid),
      .pat_penalty_o   (pat_penalty),
      .pat_beta_o      (pat_beta)
  );

  // The node units drop their work at an abort. The sorter does not, so its results of
  // selections issued before an abort are dropped in order.
  logic sum_issue;
  logic sum_issue_rate0;
  logic sort_issue;
  logic sort_out;
  logic sum_out_live;
  logic pat_out_live;
  logic sort_out_live;
  pipe_cnt_t rate0_pend_d, rate0_pend_q;
  logic rep_pend_d, rep_pend_q;
  logic pat_pend_d, pat_pend_q;
  logic sort_pend_d, sort_pend_q;
  pipe_cnt_t sort_stale_d, sort_stale_q;

  assign sum_issue = sum_req && out_last_q;
  assign sum_issue_rate0 = sum_issue && out_class_q == NC_RATE0;
  assign sum_out_live = sum_out && !abort_i;
  assign pat_out_live = pat_out && !abort_i;
  assign sort_out_live = sort_out && sort_stale_q == '0;

  always_comb begin
    rate0_pend_d = rate0_pend_q;
    rep_pend_d   = rep_pend_q;
    pat_pend_d   = pat_pend_q;
    sort_pend_d  = sort_pend_q;
    sort_stale_d = sort_stale_q;

    if (sort_out && !sort_out_live) begin
      sort_stale_d = sort_stale_q - pipe_cnt_t'(1'b1);
    end

    if (sum_out_live && rate0_pend_q != '0) begin
      rate0_pend_d = rate0_pend_d - pipe_cnt_t'(1'b1);
    end else if (sum_out_live) begin
      rep_pend_d = 1'b0;
    end
    if (sum_issue_rate0) begin
      rate0_pend_d = rate0_pend_d + pipe_cnt_t'(1'b1);
    end
    if (sum_issue && !sum_issue_rate0) begin
      rep_pend_d = 1'b1;
    end
    if (pat_out_live && pat_last) begin
      pat_pend_d = 1'b0;
    end
    if (pat_req) begin
      pat_pend_d = 1'b1;
    end
    if (sort_out_live) begin
      sort_pend_d = 1'b0;
    end
    if (sort_issue) begin
      sort_pend_d = 1'b1;
    end

    if (abort_i) begin
      sort_stale_d = sort_stale_d + pipe_cnt_t'(sort_pend_d);
      rate0_pend_d = '0;
      rep_pend_d   = 1'b0;
      pat_pend_d   = 1'b0;
      sort_pend_d  = 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rate0_pend_q <= '0;
      rep_pend_q   <= 1'b0;
      pat_pend_q   <= 1'b0;
      sort_pend_q  <= 1'b0;
      sort_stale_q <= '0;
    end else begin
      rate0_pend_q <= rate0_pend_d;
      rep_pend_q   <= rep_pend_d;
      pat_pend_q   <= pat_pend_d;
      sort_pend_q  <= sort_pend_d;
      sort_stale_q <= sort_stale_d;
    end
  end

  // proposals, held until every rate-0 penalty before them has landed
  //
  // Rate-1 and SPC proposals arrive one path per cycle and are complete with the last path.
  logic prop_ready_q;
  logic prop_load;
  logic prop_complete;
  logic [LIST_SIZE-1:0] prop_row_load;
  logic [LIST_SIZE-1:0][LIST_SIZE-1:0] prop_valid_d, prop_valid_q;
  pm_t [LIST_SIZE-1:0][LIST_SIZE-1:0] prop_penalty_d, prop_penalty_q;
  logic [LIST_SIZE-1:0][LIST_SIZE-1:0][RANK_W-1:0] prop_rank_d, prop_rank_q;
  logic leaf_load;
  logic rep_load;

  assign leaf_load = out_live && out_class_q == NC_INFO_LEAF;
  assign rep_load  = sum_out_live && rate0_pend_q == '0 && !abort_i;
  assign prop_load = leaf_load || rep_load || pat_out_live;
  assign prop_complete = leaf_load || rep_load || (pat_out_live && pat_last);

  always_comb begin
    for (int unsigned path = 0; path < LIST_SIZE; path++) begin
      prop_row_load[path] = leaf_load || rep_load || (pat_out_live && pat_path == PATH_W'(path));
    end
  end

  logic [LIST_SIZE-1:0] leaf_hard;
  logic [LIST_SIZE-1:0][ABS_W-1:0] leaf_magnitude;

  always_comb begin
    for (int unsigned path = 0; path < LIST_SIZE; path++) begin
      leaf_hard[path] = (pe_llr[path][0] < 0);
      leaf_magnitude[path] =
          ABS_W'($unsigned(leaf_hard[path] ? -pe_llr[path][0] : pe_llr[path][0]));
    end
  end

  always_comb begin
    prop_valid_d = '0;
    prop_penalty_d = '0;
    prop_rank_d = '0;
    for (int unsigned path = 0; path < LIST_SIZE; path++) begin
      if (leaf_load) begin
        prop_valid_d[path][1:0] = {2{active_q[path]}};
        prop_penalty_d[path][0] = '0;
        prop_rank_d[path][0] = RANK_W'(leaf_hard[path]);
        prop_penalty_d[path][1] = PM_W'(leaf_magnitude[path]);
        prop_rank_d[path][1] = RANK_W'(!leaf_hard[path]);
      end else if (rep_load) begin
        prop_valid_d[path][1:0] = {2{active_q[path]}};
        if (sum_one[path] < sum_zero[path]) begin
          prop_penalty_d[path][0] = sum_one[path];
          prop_rank_d[path][0] = RANK_W'(1);
          prop_penalty_d[path][1] = sum_zero[path];
          prop_rank_d[path][1] = RANK_W'(0);
        end else begin
          prop_penalty_d[path][0] = sum_zero[path];
          prop_rank_d[path][0] = RANK_W'(0);
          prop_penalty_d[path][1] = sum_one[path];
          prop_rank_d[path][1] = RANK_W'(1);
        end
      end else begin
        for (int unsigned entry = 0; entry < LIST_SIZE; entry++) begin
          prop_valid_d[path][entry] = pat_prop_valid[entry] && active_q[path];
          prop_penalty_d[path][entry] = pat_penalty[entry];
          prop_rank_d[path][entry] = RANK_W'(entry);
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      prop_ready_q <= 1'b0;
    end else if (abort_i) begin
      prop_ready_q <= 1'b0;
    end else if (prop_complete) begin
      prop_ready_q <= 1'b1;
    end else if (sort_issue) begin
      prop_ready_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned path = 0; path < LIST_SIZE; path++) begin
      if (prop_row_load[path]) begin
        prop_valid_q[path] <= prop_valid_d[path];
        prop_penalty_q[path] <= prop_penalty_d[path];
        prop_rank_q[path] <= prop_rank_d[path];
      end
    end
  end

  // selection
  logic [LIST_SIZE-1:0] surv_active;
  logic [LIST_SIZE-1:0][PATH_W-1:0] surv_parent;
  logic [LIST_SIZE-1:0][RANK_W-1:0] surv_rank;
  pm_t [LIST_SIZE-1:0] surv_metric;
  pm_t min_metric;
  logic [LIST_SIZE-1:0][PATH_W-1:0] next_parent;
  logic [LIST_SIZE-1:0][RANK_W-1:0] next_rank;

  assign sort_issue = prop_ready_q && rate0_pend_q == '0 && !abort_i;

  umt_pm_sort u_pm_sort (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .in_valid_i     (sort_issue),
      .parent_active_i(active_q),
      .parent_metric_i(metric_q),
      .prop_valid_i   (prop_valid_q),
      .prop_penalty_i (prop_penalty_q),
      .prop_rank_i    (prop_rank_q),
      .out_valid_o    (sort_out),
      .surv_active_o  (surv_active),
      .surv_parent_o  (surv_parent),
      .surv_rank_o    (surv_rank),
      .surv_metric_o  (surv_metric),
      .next_parent_o  (next_parent),
      .next_rank_o    (next_rank),
      .min_metric_o   (min_metric)
  );

  // proposal betas by lane
  logic [LIST_SIZE-1:0][NODE_MAX_R1-1:0] surv_beta;

  for (genvar lane = 0; lane < BETA_LANES; lane++) begin : g_lane
    logic [LIST_SIZE-1:0][BETA_LANE_W-1:0] write_beta;
    logic [LIST_SIZE-1:0][BETA_LANE_W-1:0] read_beta;

    for (genvar entry = 0; entry < LIST_SIZE; entry++) begin : g_entry
      assign write_beta[entry] = pat_beta[entry][lane*BETA_LANE_W+:BETA_LANE_W];
    end

    umt_scl_core_beta u_beta (
        .clk_i        (clk_i),
        .rst_ni       (rst_ni),
        .write_i      (pat_out_live),
        .write_path_i (pat_path),
        .write_beta_i (write_beta),
        .read_parent_i(next_parent),
        .read_rank_i  (next_rank),
        .read_beta_o  (read_beta)
    );

    for (genvar path = 0; path < LIST_SIZE; path++) begin : g_path
      assign surv_beta[path][lane*BETA_LANE_W+:BETA_LANE_W] = read_beta[path];
    end
  end

  // survivor decisions
  function automatic logic [NODE_MAX_R1-1:0] polar_transform(logic [NODE_MAX_R1-1:0] value);
    logic [NODE_MAX_R1-1:0] result;
    result = value;
    for (int unsigned level = 0; level < LOG_NODE_MAX; level++) begin
      for (int unsigned idx = 0; idx < NODE_MAX_R1; idx++) begin
        if ((idx & (32'd1 << level)) == 0) begin
          result[idx] = result[idx] ^ result[idx+(32'd1<<level)];
        end
      end
    end
    return result;
  endfunction

  logic sv_load;
  logic [NODE_MAX_R1-1:0] size_mask;
  logic [LEN_W-1:0] node_size;
  logic fast_node;
  logic [LIST_SIZE-1:0][NODE_MAX_R1-1:0] sv_beta_d, sv_beta_q;
  logic [LIST_SIZE-1:0][NODE_MAX_R1-1:0] sv_info_d, sv_info_q;
  logic [LEN_W-1:0] sv_len_d, sv_len_q;
  logic sv_broadcast_q;
  logic [LIST_SIZE-1:0] sv_active_q;
  pm_t [LIST_SIZE-1:0] sv_metric_q;
  pm_t sv_min_q;

  assign sv_load   = sort_out_live && !abort_i;
  assign fast_node = (step_class == NC_RATE1) || (step_class == NC_SPC);
  assign node_size = LEN_W'(1'b1) << node_stage;
  assign size_mask = NODE_MAX_R1'((33'(1'b1) << node_size) - 33'(1'b1));

  always_comb begin
    logic [NODE_MAX_R1-1:0] chosen;
    logic [NODE_MAX_R1-1:0] u_bits;

    sv_len_d = LEN_W'(1'b1);
    if (step_class == NC_RATE1) begin
      sv_len_d = node_size;
    end else if (step_class == NC_SPC) begin
      sv_len_d = node_size - LEN_W'(1'b1);
    end
    sv_beta_d = '0;
    sv_info_d = '0;
    chosen = '0;
    u_bits = '0;
    if (sv_load) begin
      for (int unsigned path = 0; path < LIST_SIZE; path++) begin
        chosen = surv_beta[path] & size_mask;
        u_bits = polar_transform(chosen);
        if (fast_node) begin
          sv_beta_d[path] = chosen;
          sv_info_d[path] = (step_class == NC_SPC) ? (u_bits >> 1) : u_bits;
        end else begin
          sv_beta_d[path] = NODE_MAX_R1'(surv_rank[path][0]);
          sv_info_d[path] = NODE_MAX_R1'(surv_rank[path][0]);
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sv_valid_q <= 1'b0;
    end else begin
      sv_valid_q <= sv_load;
    end
  end

  always_ff @(posedge clk_i) begin
    if (sv_load) begin
      sv_parent_q <= surv_parent;
      sv_beta_q <= sv_beta_d;
      sv_info_q <= sv_info_d;
      sv_len_q <= sv_len_d;
      sv_broadcast_q <= !fast_node;
      sv_active_q <= surv_active;
      sv_metric_q <= surv_metric;
      sv_min_q <= min_metric;
    end
  end

  // The selection lands from a register that already knows the next cycle's abort, so
  // the abort does not pass through the parent copy selects of the partial sums.
  logic sel_done_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sel_done_q <= 1'b0;
    end else begin
      sel_done_q <= sv_load && !abort_next_i;
    end
  end

  assign sel_done = sel_done_q;

  // partial sums and decided bits
  logic upd_valid;
  logic [LIST_SIZE-1:0][NODE_MAX_R1-1:0] upd_beta;
  logic [LIST_SIZE-1:0][NODE_MAX_R1-1:0] upd_info;
  logic [K_W-1:0] info_count;

  assign upd_valid = rate0_upd || sel_done;
  always_comb begin
    upd_beta = '0;
    upd_info = '0;
    if (sel_done) begin
      upd_beta = sv_beta_q;
      upd_info = sv_info_q;
    end
  end

  umt_psum u_psum (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .start_i        (start_i && !busy_o),
      .rd_valid_i     (step_valid),
      .rd_stage_i     (step_stage),
      .rd_chunk_i     (step_chunk),
      .rd_beta_o      (step_beta),
      .upd_valid_i    (upd_valid),
      .upd_copy_i     (sel_done),
      .upd_parent_i   (sv_parent_q),
      .upd_stage_i    (node_stage),
      .upd_target_i   (node_target),
      .upd_store_i    (node_store),
      .upd_broadcast_i(sel_done ? sv_broadcast_q : 1'b1),
      .upd_beta_i     (upd_beta),
      .upd_info_i     (upd_info),
      .upd_info_len_i (sel_done ? sv_len_q : '0),
      .info_o         (surv_bits_o),
      .info_count_o   (info_count)
  );

  // metrics and offset
  logic rate0_land;

  assign rate0_land = sum_out_live && rate0_pend_q != '0 && !abort_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= '0;
      metric_q <= '0;
      offset_q <= '0;
    end else if (start_i && !busy_o) begin
      active_q <= LIST_SIZE'(1);
      metric_q <= '0;
      offset_q <= '0;
    end else if (sel_done) begin
      active_q <= sv_active_q;
      metric_q <= sv_metric_q;
      if ({1'b0, offset_q} + (METRIC_W + 1)'(sv_min_q) > (METRIC_W + 1)'(OFFSET_MAX)) begin
        offset_q <= OFFSET_MAX;
      end else begin
        offset_q <= offset_q + METRIC_W'(sv_min_q);
      end
    end else if (rate0_land) begin
      for (int unsigned path = 0; path < LIST_SIZE; path++) begin
        if ({1'b0, metric_q[path]} + {1'b0, sum_zero[path]} > {1'b0, METRIC_MAX}) begin
          metric_q[path] <= METRIC_MAX;
        end else begin
          metric_q[path] <= metric_q[path] + sum_zero[path];
        end
      end
    end
  end

  assign pipes_idle = !pe_calc_valid && !pe_valid && rate0_pend_q == '0 && !rep_pend_q && !pat_pend_q
      && !sort_pend_q && !prop_ready_q && !sv_valid_q;

  assign surv_active_o = active_q;
  assign surv_metric_o = metric_q;
  assign offset_o = offset_q;

  `UMT_ASSERT_INIT(pe_covers_fast_nodes, NUM_PE >= NODE_MAX_R1)
  `UMT_ASSERT_INIT(beta_lanes_cover_node, BETA_LANES * BETA_LANE_W == NODE_MAX_R1)
  `UMT_ASSERT(one_selection, sort_issue |-> !sort_pend_q && !sv_valid_q)
  `UMT_ASSERT(one_pattern, pat_req |-> !pat_pend_q && !prop_ready_q)
  `UMT_ASSERT(prop_not_overwritten, prop_load |-> !prop_ready_q)
  `UMT_ASSERT(sel_while_waiting, sv_load |-> wait_sel)
  `UMT_ASSERT(update_sources_exclusive, !(rate0_upd && sel_done))
  `UMT_ASSERT(abort_announced, sel_done == (sv_valid_q && !abort_i))
  `UMT_ASSERT(metric_sources_exclusive, !(rate0_land && sel_done))
  `UMT_ASSERT(pipe_counts_bounded, rate0_pend_q != '1 && sort_stale_q != '1)
  `UMT_ASSERT(sum_chunk_accepted, sum_req |-> sum_ready)
  `UMT_ASSERT(pattern_accepted, pat_req |-> pat_ready)
  `UMT_ASSERT(betas_held_in_selection, pat_out_live |-> !sort_pend_q)
  `UMT_ASSERT(no_channel_write_busy, ch_we_i |-> !busy_o)
  `UMT_ASSERT(no_start_busy, start_i |-> !busy_o)
  `UMT_ASSERT(info_count_is_k, done_o |-> info_count == k_i)
  `UMT_ASSERT(rep_sum_alone, sum_issue && !sum_issue_rate0 |-> !rep_pend_q)
  `UMT_ASSERT_KNOWN(done_known, done_o)
  `UMT_ASSERT_KNOWN(busy_known, busy_o)

  for (genvar path = 0; path < LIST_SIZE; path++) begin : g_copy_check
    `UMT_ASSERT(copy_from_active, sv_load && surv_active[path] |-> active_q[surv_parent[path]])
    `UMT_ASSERT(survivor_zero_active, sv_load |-> surv_active[0])
  end

  // the frozen mask is carried by the node class tree, so it is only checked
  // against the tree here
  for (genvar pos = 0; pos < MAX_N; pos++) begin : g_frozen_check
    `UMT_ASSERT(leaf_class_matches_mask,
                start_i && pos < (32'd1 << n_log2_i)
                && node_class_i[(32'd1 << n_log2_i) + pos] == NC_INFO_LEAF |-> !frozen_i[pos])
  end

endmodule
