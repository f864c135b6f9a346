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
    output logic [METRIC_BITS-1:0]                                   min_metric_o
);
  `include "umt_assert.svh"

  localparam int unsigned LIST_LOG2 = $clog2(PATH_COUNT);
  localparam int unsigned MERGE_STEPS = LIST_LOG2 + 1;
  localparam int unsigned NET_LEVELS = LIST_LOG2 * MERGE_STEPS;
  localparam int unsigned HEAD_LEVEL = NET_LEVELS - MERGE_STEPS;
  localparam int unsigned NORM_DELAY = MERGE_STEPS - 1;
  localparam int unsigned LATENCY = NET_LEVELS + 2;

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
  typedef logic [LIST_LOG2-1:0] position_t;

  function automatic key_t key_min(key_t a, key_t b);
    return (a < b) ? a : b;
  endfunction

  function automatic key_t key_max(key_t a, key_t b);
    return (a < b) ? b : a;
  endfunction

  logic [LATENCY-1:0] valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[LATENCY-2:0], in_valid_i};
    end
  end

  // proposal metrics
  key_grid_t sum_key_d, sum_key_q;
  logic [PATH_COUNT-1:0][PATH_COUNT-1:0] sum_top_d, sum_top_q;
  logic [PATH_COUNT-1:0][PATH_COUNT-1:0][METRIC_BITS:0] sum_total;

  always_comb begin
    sum_total = '0;
    sum_key_d = '0;
    sum_top_d = '0;
    if (in_valid_i) begin
      for (int unsigned path = 0; path < PATH_COUNT; path++) begin
        for (int unsigned entry = 0; entry < PATH_COUNT; entry++) begin
          sum_total[path][entry] = {1'b0, parent_metric_i[path]}
                                 + {1'b0, prop_penalty_i[path][entry]};
          sum_key_d[path][entry].absent = 1'b1;
          sum_key_d[path][entry].metric = PM_MAX;
          sum_key_d[path][entry].parent = INDEX_W'(path);
          sum_key_d[path][entry].rank = INDEX_W'(entry);
          if (parent_active_i[path] && prop_valid_i[path][entry]) begin
            sum_key_d[path][entry].absent = 1'b0;
            sum_key_d[path][entry].rank   = prop_rank_i[path][entry];
            if (!sum_total[path][entry][METRIC_BITS]) begin
              sum_key_d[path][entry].metric = sum_total[path][entry][METRIC_BITS-1:0];
            end
          end
          sum_top_d[path][entry] = !sum_key_d[path][entry].absent
                                   && (sum_key_d[path][entry].metric == PM_MAX);
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (in_valid_i) begin
      sum_key_q <= sum_key_d;
      sum_top_q <= sum_top_d;
    end
  end

  // rank order within the saturated tail
  //
  // A path's list arrives sorted by (penalty, rank). Saturation can merge penalties into
  // one metric, so entries at the top metric are reordered by rank here. Every other
  // entry keeps its place.
  key_grid_t order_key_d;
  logic [PATH_COUNT-1:0][PATH_COUNT-1:0] order_before;
  position_t [PATH_COUNT-1:0][PATH_COUNT-1:0] order_position;

  always_comb begin
    order_key_d = '0;
    order_before = '0;
    order_position = '0;
    if (valid_q[0]) begin
      for (int unsigned path = 0; path < PATH_COUNT; path++) begin
        for (int unsigned entry = 0; entry < PATH_COUNT; entry++) begin
          for (int unsigned other = 0; other < PATH_COUNT; other++) begin
            if (other < entry) begin
              order_before[entry][other] = !(sum_top_q[path][other] && sum_top_q[path][entry]
                  && (sum_key_q[path][other].rank > sum_key_q[path][entry].rank));
            end else begin
              order_before[entry][other] = sum_top_q[path][other] && sum_top_q[path][entry]
                  && (sum_key_q[path][other].rank < sum_key_q[path][entry].rank);
            end
            if (sum_key_q[path][other].absent) begin
              order_before[entry][other] = 1'b0;
            end
          end

          order_position[path][entry] = position_t'(entry);
          if (!sum_key_q[path][entry].absent) begin
            order_position[path][entry] = '0;
            for (int unsigned other = 0; other < PATH_COUNT; other++) begin
              order_position[path][entry] += position_t'(order_before[entry][other]);
            end
          end
        end

        for (int unsigned place = 0; place < PATH_COUNT; place++) begin
          order_key_d[path][place] = '0;
          for (int unsigned entry = 0; entry < PATH_COUNT; entry++) begin
            if (order_position[path][entry] == position_t'(place)) begin
              order_key_d[path][place] |= sum_key_q[path][entry];
            end
          end
        end
      end
    end
  end

  key_grid_t order_key_q;

  always_ff @(posedge clk_i) begin
    if (valid_q[0]) begin
      order_key_q <= order_key_d;
    end
  end

  // bitonic 2L-to-L merges, one compare-exchange level per register
  key_grid_t [NET_LEVELS-2:0] net_d;
  key_grid_t [NET_LEVELS-2:0] net_q;

  for (genvar level = 0; level < NET_LEVELS - 1; level++) begin : gen_level
    localparam int unsigned Layer = level / MERGE_STEPS;
    localparam int unsigned Step = level % MERGE_STEPS;
    localparam int unsigned ListsIn = PATH_COUNT >> Layer;
    localparam int unsigned ListsOut = (Step == 0) ? ListsIn / 2 : ListsIn;
    localparam int unsigned Distance = (Step == 0) ? 0 : PATH_COUNT >> Step;

    key_grid_t level_in;

    if (level == 0) begin : gen_first
      assign level_in = order_key_q;
    end else begin : gen_next
      assign level_in = net_q[level-1];
    end

    always_comb begin
      net_d[level] = '0;
      if (valid_q[level+1]) begin
        for (int unsigned list = 0; list < ListsOut; list++) begin
          for (int unsigned entry = 0; entry < PATH_COUNT; entry++) begin
            if (Step == 0) begin
              net_d[level][list][entry] =
                  key_min(level_in[2*list][entry], level_in[2*list+1][PATH_COUNT-1-entry]);
            end else if ((entry & Distance) == 0) begin
              net_d[level][list][entry] =
                  key_min(level_in[list][entry], level_in[list][entry+Distance]);
              net_d[level][list][entry+Distance] =
                  key_max(level_in[list][entry], level_in[list][entry+Distance]);
            end
          end
        end
      end
    end

    always_ff @(posedge clk_i) begin
      if (valid_q[level+1]) begin
        net_q[level] <= net_d[level];
      end
    end
  end

  // smallest metric from the heads of the last two lists
  key_t head_a, head_b;
  sort_pm_t head_min;
  sort_pm_t [NORM_DELAY-1:0] min_metric_q;

  if (HEAD_LEVEL == 0) begin : gen_head_order
    assign head_a = order_key_q[0][0];
    assign head_b = order_key_q[1][0];
  end else begin : gen_head_net
    assign head_a = net_q[HEAD_LEVEL-1][0][0];
    assign head_b = net_q[HEAD_LEVEL-1][1][0];
  end

  always_comb begin
    head_min = '0;
    if (!head_a.absent || !head_b.absent) begin
      head_min = (head_a < head_b) ? head_a.metric : head_b.metric;
    end
  end

  always_ff @(posedge clk_i) begin
    min_metric_q[0] <= head_min;
    for (int unsigned stage = 1; stage < NORM_DELAY; stage++) begin
      min_metric_q[stage] <= min_metric_q[stage-1];
    end
  end

  // last level with normalization
  //
  // The subtraction runs on both inputs of each compare-exchange in parallel with the
  // compare, so normalization costs no extra level.
  key_list_t last_in, last_norm;
  key_list_t surv_key_d, surv_key_q;
  sort_pm_t min_metric_d, min_metric_out_q;

  assign last_in = net_q[NET_LEVELS-2][0];
  assign min_metric_d = min_metric_q[NORM_DELAY-1];

  always_comb begin
    last_norm  = '0;
    surv_key_d = '0;
    if (valid_q[NET_LEVELS]) begin
      for (int unsigned entry = 0; entry < PATH_COUNT; entry++) begin
        last_norm[entry] = last_in[entry];
        last_norm[entry].metric = last_in[entry].metric - min_metric_d;
        if (last_in[entry].absent) begin
          last_norm[entry] = '0;
          last_norm[entry].absent = 1'b1;
        end
      end

      for (int unsigned entry = 0; entry < PATH_COUNT; entry += 2) begin
        if (last_in[entry+1] < last_in[entry]) begin
          surv_key_d[entry]   = last_norm[entry+1];
          surv_key_d[entry+1] = last_norm[entry];
        end else begin
          surv_key_d[entry]   = last_norm[entry];
          surv_key_d[entry+1] = last_norm[entry+1];
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (valid_q[NET_LEVELS]) begin
      surv_key_q <= surv_key_d;
      min_metric_out_q <= min_metric_d;
    end
  end

  assign out_valid_o  = valid_q[LATENCY-1];
  assign min_metric_o = min_metric_out_q;

  always_comb begin
    for (int unsigned slot = 0; slot < PATH_COUNT; slot++) begin
      surv_active_o[slot] = !surv_key_q[slot].absent;
      surv_parent_o[slot] = surv_key_q[slot].parent;
      surv_rank_o[slot]   = surv_key_q[slot].rank;
      surv_metric_o[slot] = surv_key_q[slot].metric;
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
