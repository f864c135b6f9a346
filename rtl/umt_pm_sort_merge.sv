module umt_pm_sort_merge
  import umt_pkg::*;
#(
    parameter  int unsigned PATH_COUNT  = LIST_SIZE,
    parameter  int unsigned METRIC_BITS = PM_W,
    parameter  bit          NORMALIZE   = 1'b0,
    localparam int unsigned INDEX_W     = $clog2(PATH_COUNT),
    localparam int unsigned KEY_W       = 1 + METRIC_BITS + 2 * INDEX_W,
    localparam int unsigned STEPS       = $clog2(PATH_COUNT) + 1
) (
    input  logic                                clk_i,
    input  logic                                rst_ni,
    input  logic [      STEPS-1:0]              load_i,
    input  logic [ PATH_COUNT-1:0][  KEY_W-1:0] first_i,
    input  logic [ PATH_COUNT-1:0][  KEY_W-1:0] second_i,
    output logic [ PATH_COUNT-1:0][  KEY_W-1:0] merged_o,
    output logic [ PATH_COUNT-1:0][INDEX_W-1:0] next_parent_o,
    output logic [ PATH_COUNT-1:0][INDEX_W-1:0] next_rank_o,
    output logic [METRIC_BITS-1:0]              min_metric_o
);
  `include "umt_assert.svh"

  localparam int unsigned LIST_LOG2 = STEPS - 1;

  typedef logic [METRIC_BITS-1:0] sort_pm_t;

  typedef struct packed {
    logic               absent;
    sort_pm_t           metric;
    logic [INDEX_W-1:0] parent;
    logic [INDEX_W-1:0] rank;
  } key_t;

  typedef key_t [PATH_COUNT-1:0] key_list_t;

  function automatic key_t key_min(key_t a, key_t b);
    return (a < b) ? a : b;
  endfunction

  function automatic key_t key_max(key_t a, key_t b);
    return (a < b) ? b : a;
  endfunction

  key_list_t first, second;

  assign first  = first_i;
  assign second = second_i;

  // bitonic merge, one compare-exchange level per register
  key_list_t [STEPS-1:0] level_d;
  key_list_t [STEPS-1:0] level_q;

  always_comb begin
    level_d[0] = '0;
    if (load_i[0]) begin
      for (int unsigned entry = 0; entry < PATH_COUNT; entry++) begin
        level_d[0][entry] = key_min(first[entry], second[PATH_COUNT-1-entry]);
      end
    end
  end

  for (genvar step = 1; step < STEPS; step++) begin : gen_step
    localparam int unsigned Distance = PATH_COUNT >> step;

    key_list_t step_in;

    assign step_in = level_q[step-1];

    if (NORMALIZE && step == LIST_LOG2) begin : gen_last
      // The subtraction runs beside the compare, so normalization costs no extra level. The
      // smallest metric comes from the heads of both input lists.
      key_list_t step_norm;
      sort_pm_t head_min, min_metric_d, min_metric_out_q;
      sort_pm_t [STEPS-2:0] min_metric_q;

      always_comb begin
        head_min = '0;
        if (!first[0].absent || !second[0].absent) begin
          head_min = (first[0] < second[0]) ? first[0].metric : second[0].metric;
        end
      end

      always_ff @(posedge clk_i) begin
        min_metric_q[0] <= head_min;
        for (int unsigned stage = 1; stage < STEPS - 1; stage++) begin
          min_metric_q[stage] <= min_metric_q[stage-1];
        end
      end

      assign min_metric_d = min_metric_q[STEPS-2];

      always_ff @(posedge clk_i) begin
        if (load_i[step]) begin
          min_metric_out_q <= min_metric_d;
        end
      end

      assign min_metric_o = min_metric_out_q;

      always_comb begin
        level_d[step] = '0;
        step_norm = '0;
        if (load_i[step]) begin
          for (int unsigned entry = 0; entry < PATH_COUNT; entry++) begin
            step_norm[entry] = step_in[entry];
            step_norm[entry].metric = step_in[entry].metric - min_metric_d;
            if (step_in[entry].absent) begin
              step_norm[entry] = '0;
              step_norm[entry].absent = 1'b1;
            end
          end
          for (int unsigned entry = 0; entry < PATH_COUNT; entry += 2) begin
            if (step_in[entry+1] < step_in[entry]) begin
              level_d[step][entry]   = step_norm[entry+1];
              level_d[step][entry+1] = step_norm[entry];
            end else begin
              level_d[step][entry]   = step_norm[entry];
              level_d[step][entry+1] = step_norm[entry+1];
            end
          end
        end
      end
    end else begin : gen_half_cleaner
      always_comb begin
        level_d[step] = '0;
        if (load_i[step]) begin
          for (int unsigned entry = 0; entry < PATH_COUNT; entry++) begin
            if ((entry & Distance) == 0) begin
              level_d[step][entry] = key_min(step_in[entry], step_in[entry+Distance]);
              level_d[step][entry+Distance] = key_max(step_in[entry], step_in[entry+Distance]);
            end
          end
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned step = 0; step < STEPS; step++) begin
      if (load_i[step]) begin
        level_q[step] <= level_d[step];
      end
    end
  end

  assign merged_o = level_q[STEPS-1];

  // parent and rank that the merged list takes at the next edge
  //
  // They repeat the last level without its load, so that no path runs from load_i to them.
  key_list_t last_in;

  assign last_in = level_q[STEPS-2];

  always_comb begin
    logic exchange;
    int unsigned source;

    for (int unsigned entry = 0; entry < PATH_COUNT; entry += 2) begin
      exchange = last_in[entry+1] < last_in[entry];
      for (int unsigned side = 0; side < 2; side++) begin
        source = exchange ? entry + 1 - side : entry + side;
        next_parent_o[entry+side] = last_in[source].parent;
        next_rank_o[entry+side] = last_in[source].rank;
        if (NORMALIZE && last_in[source].absent) begin
          next_parent_o[entry+side] = '0;
          next_rank_o[entry+side]   = '0;
        end
      end
    end
  end

  if (!NORMALIZE) begin : gen_plain
    assign min_metric_o = '0;
  end

`ifndef UMT_ASSERT_OFF
  // both lists ascend on entry, so the merged list ascends
  key_list_t merged;
  logic [PATH_COUNT-1:0] inputs_ascending, merged_ascending;
  logic [STEPS-1:0] load_q;

  assign merged = merged_o;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      load_q <= '0;
    end else begin
      load_q <= load_i;
    end
  end

  always_comb begin
    inputs_ascending = '1;
    merged_ascending = '1;
    for (int unsigned entry = 1; entry < PATH_COUNT; entry++) begin
      inputs_ascending[entry] = first[entry-1] < first[entry] && second[entry-1] < second[entry];
      merged_ascending[entry] = merged[entry-1] < merged[entry] || merged[entry].absent;
    end
  end

  `UMT_ASSERT(merge_inputs_ascending, load_i[0] |-> &inputs_ascending)
  `UMT_ASSERT(merge_output_ascending, load_q[STEPS-1] |-> &merged_ascending)
`endif

endmodule
