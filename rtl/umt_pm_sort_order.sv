module umt_pm_sort_order
  import umt_pkg::*;
#(
    parameter  int unsigned PATH_COUNT  = LIST_SIZE,
    parameter  int unsigned METRIC_BITS = PM_W,
    localparam int unsigned INDEX_W     = $clog2(PATH_COUNT),
    localparam int unsigned KEY_W       = 1 + METRIC_BITS + 2 * INDEX_W
) (
    input  logic                                                    clk_i,
    input  logic                                                    rst_ni,
    input  logic [           1:0]                                   load_i,
    input  logic [PATH_COUNT-1:0]                                   parent_active_i,
    input  logic [PATH_COUNT-1:0][METRIC_BITS-1:0]                  parent_metric_i,
    input  logic [PATH_COUNT-1:0][ PATH_COUNT-1:0]                  prop_valid_i,
    input  logic [PATH_COUNT-1:0][ PATH_COUNT-1:0][METRIC_BITS-1:0] prop_penalty_i,
    input  logic [PATH_COUNT-1:0][ PATH_COUNT-1:0][    INDEX_W-1:0] prop_rank_i,
    output logic [PATH_COUNT-1:0][ PATH_COUNT-1:0][      KEY_W-1:0] order_key_o
);
  `include "umt_assert.svh"

  localparam int unsigned LIST_LOG2 = $clog2(PATH_COUNT);

  typedef logic [METRIC_BITS-1:0] sort_pm_t;

  localparam sort_pm_t PM_MAX = '1;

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

  // proposal metrics
  key_grid_t sum_key_d, sum_key_q;
  logic [PATH_COUNT-1:0][PATH_COUNT-1:0] sum_top_d, sum_top_q;
  logic [PATH_COUNT-1:0][PATH_COUNT-1:0][METRIC_BITS:0] sum_total;

  always_comb begin
    sum_total = '0;
    sum_key_d = '0;
    sum_top_d = '0;
    if (load_i[0]) begin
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
    if (load_i[0]) begin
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
    if (load_i[1]) begin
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
    if (load_i[1]) begin
      order_key_q <= order_key_d;
    end
  end

  assign order_key_o = order_key_q;

`ifndef UMT_ASSERT_OFF
  // every path leaves in ascending key order, absent entries last
  logic order_valid_q;
  logic [PATH_COUNT-1:0] order_ascending;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      order_valid_q <= 1'b0;
    end else begin
      order_valid_q <= load_i[1];
    end
  end

  always_comb begin
    order_ascending = '1;
    for (int unsigned path = 0; path < PATH_COUNT; path++) begin
      for (int unsigned entry = 1; entry < PATH_COUNT; entry++) begin
        if (order_key_q[path][entry-1] >= order_key_q[path][entry]) begin
          order_ascending[path] = 1'b0;
        end
      end
    end
  end

  `UMT_ASSERT(order_lists_ascending, order_valid_q |-> &order_ascending)
`endif

endmodule
