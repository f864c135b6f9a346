module umt_pm_sort
  import umt_pkg::*;
#(
    parameter  int unsigned PATH_COUNT  = LIST_SIZE,
    parameter  int unsigned METRIC_BITS = PM_W,
    localparam int unsigned INDEX_W     = $clog2(PATH_COUNT)
) (
    input  logic                                                     clk_i,
    input  logic                                                     rst_ni,
    input  logic                                                     in_valid_i,
    input  logic [ PATH_COUNT-1:0]                                   parent_active_i,
    input  logic [ PATH_COUNT-1:0][METRIC_BITS-1:0]                  parent_metric_i,
    input  logic [ PATH_COUNT-1:0][ PATH_COUNT-1:0]                  prop_valid_i,
    input  logic [ PATH_COUNT-1:0][ PATH_COUNT-1:0][METRIC_BITS-1:0] prop_penalty_i,
    input  logic [ PATH_COUNT-1:0][ PATH_COUNT-1:0][    INDEX_W-1:0] prop_rank_i,
    output logic                                                     out_valid_o,
    output logic [ PATH_COUNT-1:0]                                   surv_active_o,
    output logic [ PATH_COUNT-1:0][    INDEX_W-1:0]                  surv_parent_o,
    output logic [ PATH_COUNT-1:0][    INDEX_W-1:0]                  surv_rank_o,
    output logic [ PATH_COUNT-1:0][METRIC_BITS-1:0]                  surv_metric_o,
    output logic [ PATH_COUNT-1:0][    INDEX_W-1:0]                  next_parent_o,
    output logic [ PATH_COUNT-1:0][    INDEX_W-1:0]                  next_rank_o,
    output logic [METRIC_BITS-1:0]                                   min_metric_o
);
  `include "umt_assert.svh"

  localparam int unsigned LIST_LOG2 = $clog2(PATH_COUNT);
  localparam int unsigned MERGE_STEPS = LIST_LOG2 + 1;
  localparam int unsigned LATENCY = LIST_LOG2 * MERGE_STEPS + 2;

  typedef logic [METRIC_BITS-1:0] sort_pm_t;

  localparam sort_pm_t PM_MAX = '1;

  `UMT_ASSERT_INIT(path_count_power_of_two, PATH_COUNT >= 2 && 2 ** LIST_LOG2 == PATH_COUNT)
  `UMT_ASSERT_INIT(package_widths,
                   PATH_COUNT != LIST_SIZE || (INDEX_W == PATH_W && INDEX_W == RANK_W))

  // absent sorts after every present proposal, and the rest of the key is unique
  typedef struct packed {
    logic               absent;
    sort_pm_t           metric;
    logic [INDEX_W-1:0] parent;
    logic [INDEX_W-1:0] rank;
  } key_t;

  typedef key_t [PATH_COUNT-1:0] key_list_t;
  typedef key_list_t [PATH_COUNT-1:0] key_grid_t;

  logic [LATENCY-1:0] valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[LATENCY-2:0], in_valid_i};
    end
  end

  // proposal metrics and per-path order
  key_grid_t [LIST_LOG2:0] layer_key;

  umt_pm_sort_order #(
      .PATH_COUNT (PATH_COUNT),
      .METRIC_BITS(METRIC_BITS)
  ) u_order (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .load_i         ({valid_q[0], in_valid_i}),
      .parent_active_i(parent_active_i),
      .parent_metric_i(parent_metric_i),
      .prop_valid_i   (prop_valid_i),
      .prop_penalty_i (prop_penalty_i),
      .prop_rank_i    (prop_rank_i),
      .order_key_o    (layer_key[0])
  );

  // bitonic 2L-to-L merges, the last one normalizes
  for (genvar layer = 0; layer < LIST_LOG2; layer++) begin : gen_layer
    localparam int unsigned Merges = PATH_COUNT >> (layer + 1);

    for (genvar list = 0; list < PATH_COUNT; list++) begin : gen_list
      if (list < Merges) begin : gen_merge
        sort_pm_t min_metric;
        logic [PATH_COUNT-1:0][INDEX_W-1:0] next_parent;
        logic [PATH_COUNT-1:0][INDEX_W-1:0] next_rank;

        umt_pm_sort_merge #(
            .PATH_COUNT (PATH_COUNT),
            .METRIC_BITS(METRIC_BITS),
            .NORMALIZE  (layer == LIST_LOG2 - 1)
        ) u_merge (
            .clk_i        (clk_i),
            .rst_ni       (rst_ni),
            .load_i       (valid_q[1+layer*MERGE_STEPS+:MERGE_STEPS]),
            .first_i      (layer_key[layer][2*list]),
            .second_i     (layer_key[layer][2*list+1]),
            .merged_o     (layer_key[layer+1][list]),
            .next_parent_o(next_parent),
            .next_rank_o  (next_rank),
            .min_metric_o (min_metric)
        );

        if (layer == LIST_LOG2 - 1) begin : gen_survivors
          assign min_metric_o  = min_metric;
          assign next_parent_o = next_parent;
          assign next_rank_o   = next_rank;
        end else begin : gen_inner
          logic unused_outputs;
          assign unused_outputs = ^{min_metric, next_parent, next_rank};
        end
      end else begin : gen_unused
        assign layer_key[layer+1][list] = '0;
      end
    end
  end

  key_list_t surv_key;

  assign surv_key = layer_key[LIST_LOG2][0];
  assign out_valid_o = valid_q[LATENCY-1];

  always_comb begin
    for (int unsigned slot = 0; slot < PATH_COUNT; slot++) begin
      surv_active_o[slot] = !surv_key[slot].absent;
      surv_parent_o[slot] = surv_key[slot].parent;
      surv_rank_o[slot]   = surv_key[slot].rank;
      surv_metric_o[slot] = surv_key[slot].metric;
    end
  end

  // request checks
  logic [PATH_COUNT-1:0] request_contiguous, request_sorted, request_ranks_unique;

  always_comb begin
    request_contiguous = '1;
    request_sorted = '1;
    request_ranks_unique = '1;
    if (in_valid_i) begin
      for (int unsigned path = 0; path < PATH_COUNT; path++) begin
        for (int unsigned entry = 1; entry < PATH_COUNT; entry++) begin
          if (prop_valid_i[path][entry] && !prop_valid_i[path][entry-1]) begin
            request_contiguous[path] = 1'b0;
          end
          if (prop_valid_i[path][entry]
              && {prop_penalty_i[path][entry-1], prop_rank_i[path][entry-1]}
              >= {prop_penalty_i[path][entry], prop_rank_i[path][entry]}) begin
            request_sorted[path] = 1'b0;
          end
          for (int unsigned other = 0; other < entry; other++) begin
            if (prop_valid_i[path][entry]
                && prop_rank_i[path][other] == prop_rank_i[path][entry]) begin
              request_ranks_unique[path] = 1'b0;
            end
          end
        end
      end
    end
  end

  for (genvar path = 0; path < PATH_COUNT; path++) begin : gen_request_check
    `UMT_ASSERT(proposals_contiguous,
                in_valid_i && parent_active_i[path] |-> request_contiguous[path])
    `UMT_ASSERT(proposals_sorted, in_valid_i && parent_active_i[path] |-> request_sorted[path])
    `UMT_ASSERT(proposal_ranks_unique,
                in_valid_i && parent_active_i[path] |-> request_ranks_unique[path])
  end

  // survivor checks
  logic [PATH_COUNT-1:0] surv_contiguous, surv_sorted, surv_unique;

  always_comb begin
    surv_contiguous = '1;
    surv_sorted = '1;
    surv_unique = '1;
    if (out_valid_o) begin
      for (int unsigned slot = 0; slot < PATH_COUNT; slot++) begin
        if (slot > 0 && surv_active_o[slot]) begin
          surv_contiguous[slot] = surv_active_o[slot-1];
          surv_sorted[slot] = {surv_metric_o[slot-1], surv_parent_o[slot-1], surv_rank_o[slot-1]}
                            < {surv_metric_o[slot], surv_parent_o[slot], surv_rank_o[slot]};
        end
        for (int unsigned other = 0; other < slot; other++) begin
          if (surv_active_o[slot] && surv_active_o[other]
              && surv_parent_o[other] == surv_parent_o[slot]
              && surv_rank_o[other] == surv_rank_o[slot]) begin
            surv_unique[slot] = 1'b0;
          end
        end
      end
    end
  end

  `UMT_ASSERT(survivors_contiguous, out_valid_o |-> &surv_contiguous)
  `UMT_ASSERT(survivors_sorted, out_valid_o |-> &surv_sorted)
  `UMT_ASSERT(survivors_unique, out_valid_o |-> &surv_unique)
  `UMT_ASSERT(next_survivors_match, out_valid_o |-> surv_parent_o == $past(next_parent_o)
                                    && surv_rank_o == $past(next_rank_o))
  `UMT_ASSERT(survivor_zero_normalized, out_valid_o && surv_active_o[0] |-> surv_metric_o[0] == '0)
  `UMT_ASSERT_KNOWN(
      survivors_known,
      out_valid_o ? {surv_active_o, surv_parent_o, surv_rank_o, surv_metric_o, min_metric_o} : '0)

`ifndef UMT_ASSERT_OFF
  // survivors are the smallest proposals, checked against the request held beside the pipe
  typedef struct packed {
    logic [PATH_COUNT-1:0] parent_active;
    sort_pm_t [PATH_COUNT-1:0] parent_metric;
    logic [PATH_COUNT-1:0][PATH_COUNT-1:0] prop_valid;
    sort_pm_t [PATH_COUNT-1:0][PATH_COUNT-1:0] prop_penalty;
    logic [PATH_COUNT-1:0][PATH_COUNT-1:0][INDEX_W-1:0] prop_rank;
  } shadow_t;

  shadow_t [LATENCY-1:0] shadow_q;
  shadow_t shadow;
  logic [LATENCY-1:0] shadow_valid_q;
  logic smallest_ok;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      shadow_valid_q <= '0;
    end else begin
      shadow_valid_q <= {shadow_valid_q[LATENCY-2:0], in_valid_i};
    end
  end

  `UMT_ASSERT(fixed_latency, out_valid_o == shadow_valid_q[LATENCY-1])

  always_ff @(posedge clk_i) begin
    if (in_valid_i) begin
      shadow_q[0] <= {parent_active_i, parent_metric_i, prop_valid_i, prop_penalty_i, prop_rank_i};
    end
    for (int unsigned stage = 1; stage < LATENCY; stage++) begin
      if (shadow_valid_q[stage-1]) begin
        shadow_q[stage] <= shadow_q[stage-1];
      end
    end
  end

  assign shadow = shadow_q[LATENCY-1];

  always_comb begin
    logic [METRIC_BITS:0] total;
    logic [METRIC_BITS+INDEX_W+INDEX_W-1:0] key, last_key;
    logic found, taken;
    int unsigned proposals, survivors;

    total = '0;
    key = '0;
    found = 1'b0;
    taken = 1'b0;
    smallest_ok = 1'b1;
    proposals = 0;
    survivors = 0;
    last_key = '0;
    if (out_valid_o) begin
      for (int unsigned slot = 0; slot < PATH_COUNT; slot++) begin
        if (surv_active_o[slot]) begin
          survivors++;
          last_key = {surv_metric_o[slot] + min_metric_o, surv_parent_o[slot], surv_rank_o[slot]};
        end
      end

      for (int unsigned path = 0; path < PATH_COUNT; path++) begin
        for (int unsigned entry = 0; entry < PATH_COUNT; entry++) begin
          if (shadow.parent_active[path] && shadow.prop_valid[path][entry]) begin
            proposals++;
            total = {1'b0, shadow.parent_metric[path]} + {1'b0, shadow.prop_penalty[path][entry]};
            if (total[METRIC_BITS]) total = {1'b0, PM_MAX};
            key   = {total[METRIC_BITS-1:0], INDEX_W'(path), shadow.prop_rank[path][entry]};
            taken = 1'b0;
            for (int unsigned slot = 0; slot < PATH_COUNT; slot++) begin
              if (surv_active_o[slot] && surv_parent_o[slot] == INDEX_W'(path)
                  && surv_rank_o[slot] == shadow.prop_rank[path][entry]) begin
                taken = 1'b1;
                if (surv_metric_o[slot] + min_metric_o != total[METRIC_BITS-1:0])
                  smallest_ok = 1'b0;
              end
            end
            if (!taken && survivors == PATH_COUNT && key < last_key) smallest_ok = 1'b0;
            if (key[METRIC_BITS+INDEX_W+INDEX_W-1-:METRIC_BITS] < min_metric_o) smallest_ok = 1'b0;
          end
        end
      end

      if (survivors != ((proposals < PATH_COUNT) ? proposals : PATH_COUNT)) smallest_ok = 1'b0;

      for (int unsigned slot = 0; slot < PATH_COUNT; slot++) begin
        found = 1'b0;
        for (int unsigned entry = 0; entry < PATH_COUNT; entry++) begin
          if (shadow.parent_active[surv_parent_o[slot]]
              && shadow.prop_valid[surv_parent_o[slot]][entry]
              && shadow.prop_rank[surv_parent_o[slot]][entry] == surv_rank_o[slot]) begin
            found = 1'b1;
          end
        end
        if (surv_active_o[slot] && !found) smallest_ok = 1'b0;
      end
    end
  end

  `UMT_ASSERT(survivors_smallest, out_valid_o |-> smallest_ok)
`endif

endmodule
