module umt_pm_sort_fv
  import umt_pkg::*;
#(
    parameter  int unsigned PATH_COUNT  = LIST_SIZE,
    parameter  int unsigned METRIC_BITS = PM_W,
    localparam int unsigned INDEX_W     = $clog2(PATH_COUNT)
) (
    input logic                                                    clk_i,
    input logic                                                    rst_ni,
    input logic                                                    in_valid_i,
    input logic [PATH_COUNT-1:0]                                   parent_active_i,
    input logic [PATH_COUNT-1:0][METRIC_BITS-1:0]                  parent_metric_i,
    input logic [PATH_COUNT-1:0][ PATH_COUNT-1:0]                  prop_valid_i,
    input logic [PATH_COUNT-1:0][ PATH_COUNT-1:0][METRIC_BITS-1:0] prop_penalty_i,
    input logic [PATH_COUNT-1:0][ PATH_COUNT-1:0][    INDEX_W-1:0] prop_rank_i
);

  localparam int unsigned LIST_LOG2 = $clog2(PATH_COUNT);
  localparam int unsigned LATENCY = LIST_LOG2 * (LIST_LOG2 + 1) + 2;
  localparam int unsigned KEY_W = METRIC_BITS + 2 * INDEX_W;
  localparam int unsigned TALLY_W = $clog2(PATH_COUNT * PATH_COUNT + 1);
  localparam int unsigned AGE_W = $clog2(LATENCY + 1);

  typedef logic [METRIC_BITS-1:0] sort_pm_t;
  typedef logic [KEY_W-1:0] key_t;

  localparam sort_pm_t PM_MAX = '1;

  typedef struct packed {
    logic [PATH_COUNT-1:0] parent_active;
    sort_pm_t [PATH_COUNT-1:0] parent_metric;
    logic [PATH_COUNT-1:0][PATH_COUNT-1:0] prop_valid;
    sort_pm_t [PATH_COUNT-1:0][PATH_COUNT-1:0] prop_penalty;
    logic [PATH_COUNT-1:0][PATH_COUNT-1:0][INDEX_W-1:0] prop_rank;
  } request_t;

  logic out_valid;
  logic [PATH_COUNT-1:0] surv_active;
  logic [PATH_COUNT-1:0][INDEX_W-1:0] surv_parent;
  logic [PATH_COUNT-1:0][INDEX_W-1:0] surv_rank;
  sort_pm_t [PATH_COUNT-1:0] surv_metric;
  sort_pm_t min_metric;

  umt_pm_sort #(
      .PATH_COUNT (PATH_COUNT),
      .METRIC_BITS(METRIC_BITS)
  ) u_dut (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .in_valid_i     (in_valid_i),
      .parent_active_i(parent_active_i),
      .parent_metric_i(parent_metric_i),
      .prop_valid_i   (prop_valid_i),
      .prop_penalty_i (prop_penalty_i),
      .prop_rank_i    (prop_rank_i),
      .out_valid_o    (out_valid),
      .surv_active_o  (surv_active),
      .surv_parent_o  (surv_parent),
      .surv_rank_o    (surv_rank),
      .surv_metric_o  (surv_metric),
      .min_metric_o   (min_metric)
  );

  // request rules of the unit
  logic request_legal;

  always_comb begin
    request_legal = 1'b1;
    for (int path = 0; path < PATH_COUNT; path++) begin
      if (parent_active_i[path]) begin
        for (int entry = 1; entry < PATH_COUNT; entry++) begin
          if (prop_valid_i[path][entry]) begin
            if (!prop_valid_i[path][entry-1]) begin
              request_legal = 1'b0;
            end
            if ({prop_penalty_i[path][entry-1], prop_rank_i[path][entry-1]} >=
                {prop_penalty_i[path][entry], prop_rank_i[path][entry]}) begin
              request_legal = 1'b0;
            end
          end
          for (int other = 0; other < entry; other++) begin
            if (prop_valid_i[path][entry] && prop_rank_i[path][other] == prop_rank_i[path][entry])
            begin
              request_legal = 1'b0;
            end
          end
        end
      end
    end
  end

  request_legal_a :
  assume property (@(posedge clk_i) !in_valid_i || request_legal);

  // The free-start check begins in any state, reset or not, and looks at the survivors only
  // once every pipeline register has been written since the start (see the formal chapter).
  logic [AGE_W-1:0] age_q = '0;
  logic settled;

  always_ff @(posedge clk_i) begin
    if (!settled) begin
      age_q <= age_q + 1'b1;
    end
  end

`ifdef UMT_FV_FREE_START
  assign settled = (age_q == AGE_W'(LATENCY));
`else
  assign settled = 1'b1;
  `include "umt_fv_reset.svh"
`endif

  // request copy beside the pipe
  request_t [LATENCY-1:0] shadow_q;
  logic [LATENCY-1:0] shadow_valid_q;
  request_t request;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      shadow_valid_q <= '0;
    end else begin
      shadow_valid_q <= {shadow_valid_q[LATENCY-2:0], in_valid_i};
    end
  end

  always_ff @(posedge clk_i) begin
    shadow_q[0] <= {parent_active_i, parent_metric_i, prop_valid_i, prop_penalty_i, prop_rank_i};
    for (int stage = 1; stage < LATENCY; stage++) begin
      shadow_q[stage] <= shadow_q[stage-1];
    end
  end

  assign request = shadow_q[LATENCY-1];

  // expected keys
  logic [PATH_COUNT-1:0][PATH_COUNT-1:0] exists;
  key_t [PATH_COUNT-1:0][PATH_COUNT-1:0] prop_key;
  key_t [PATH_COUNT-1:0] surv_key;
  logic [TALLY_W-1:0] proposals;
  logic [TALLY_W-1:0] survivors;
  sort_pm_t smallest;

  always_comb begin
    logic [METRIC_BITS:0] total;

    proposals = '0;
    smallest  = PM_MAX;
    for (int path = 0; path < PATH_COUNT; path++) begin
      for (int entry = 0; entry < PATH_COUNT; entry++) begin
        total = {1'b0, request.parent_metric[path]} + {1'b0, request.prop_penalty[path][entry]};
        if (total[METRIC_BITS]) begin
          total = {1'b0, PM_MAX};
        end
        exists[path][entry] = request.parent_active[path] && request.prop_valid[path][entry];
        prop_key[path][entry] = {
          total[METRIC_BITS-1:0], INDEX_W'(path), request.prop_rank[path][entry]
        };
        if (exists[path][entry]) begin
          proposals += 1'b1;
          if (total[METRIC_BITS-1:0] < smallest) begin
            smallest = total[METRIC_BITS-1:0];
          end
        end
      end
    end
    if (proposals == '0) begin
      smallest = '0;
    end

    survivors = '0;
    for (int slot = 0; slot < PATH_COUNT; slot++) begin
      surv_key[slot] = {surv_metric[slot] + min_metric, surv_parent[slot], surv_rank[slot]};
      survivors += TALLY_W'(surv_active[slot]);
    end
  end

  // survivor checks
  logic count_ok;
  logic contiguous_ok;
  logic ascending_ok;
  logic distinct_ok;
  logic member_ok;
  logic smallest_ok;
  logic normalized_ok;
  logic inactive_ok;

  always_comb begin
    logic taken;
    logic found;

    count_ok = (survivors ==
                ((proposals < TALLY_W'(PATH_COUNT)) ? proposals : TALLY_W'(PATH_COUNT)));
    contiguous_ok = 1'b1;
    ascending_ok = 1'b1;
    distinct_ok = 1'b1;
    member_ok = 1'b1;
    smallest_ok = 1'b1;
    inactive_ok = 1'b1;

    for (int slot = 0; slot < PATH_COUNT; slot++) begin
      if (slot > 0 && surv_active[slot]) begin
        if (!surv_active[slot-1]) begin
          contiguous_ok = 1'b0;
        end
        if (surv_key[slot-1] >= surv_key[slot]) begin
          ascending_ok = 1'b0;
        end
      end
      for (int other = 0; other < slot; other++) begin
        if (surv_active[slot] && surv_active[other] && surv_parent[slot] == surv_parent[other] &&
            surv_rank[slot] == surv_rank[other]) begin
          distinct_ok = 1'b0;
        end
      end
      found = 1'b0;
      for (int path = 0; path < PATH_COUNT; path++) begin
        for (int entry = 0; entry < PATH_COUNT; entry++) begin
          if (exists[path][entry] && prop_key[path][entry] == surv_key[slot]) begin
            found = 1'b1;
          end
        end
      end
      if (surv_active[slot] && !found) begin
        member_ok = 1'b0;
      end
      if (!surv_active[slot] &&
          (surv_parent[slot] != '0 || surv_rank[slot] != '0 || surv_metric[slot] != '0)) begin
        inactive_ok = 1'b0;
      end
    end

    // a proposal left out must rank after a full survivor list
    for (int path = 0; path < PATH_COUNT; path++) begin
      for (int entry = 0; entry < PATH_COUNT; entry++) begin
        taken = 1'b0;
        for (int slot = 0; slot < PATH_COUNT; slot++) begin
          if (surv_active[slot] && surv_parent[slot] == INDEX_W'(path) &&
              surv_rank[slot] == request.prop_rank[path][entry]) begin
            taken = 1'b1;
          end
        end
        if (exists[path][entry] && !taken &&
            !(surv_active[PATH_COUNT-1] && prop_key[path][entry] > surv_key[PATH_COUNT-1])) begin
          smallest_ok = 1'b0;
        end
      end
    end

    normalized_ok = (min_metric == smallest) && (!surv_active[0] || surv_metric[0] == '0);
  end

  // properties, one expression each
  latency_a :
  assert property (@(posedge clk_i) !rst_ni || !settled || out_valid == shadow_valid_q[LATENCY-1]);
  count_a :
  assert property (@(posedge clk_i) !rst_ni || !settled || !out_valid || count_ok);
  contiguous_a :
  assert property (@(posedge clk_i) !rst_ni || !settled || !out_valid || contiguous_ok);
  ascending_a :
  assert property (@(posedge clk_i) !rst_ni || !settled || !out_valid || ascending_ok);
  distinct_a :
  assert property (@(posedge clk_i) !rst_ni || !settled || !out_valid || distinct_ok);
  member_a :
  assert property (@(posedge clk_i) !rst_ni || !settled || !out_valid || member_ok);
  smallest_a :
  assert property (@(posedge clk_i) !rst_ni || !settled || !out_valid || smallest_ok);
  normalized_a :
  assert property (@(posedge clk_i) !rst_ni || !settled || !out_valid || normalized_ok);
  inactive_a :
  assert property (@(posedge clk_i) !rst_ni || !settled || !out_valid || inactive_ok);

  // reachability
  full_list_r :
  cover property (@(posedge clk_i) rst_ni && out_valid && surv_active[PATH_COUNT-1]);
  short_list_r :
  cover property (@(posedge clk_i)
      rst_ni && out_valid && surv_active[0] && !surv_active[PATH_COUNT-1]);
  saturated_r :
  cover property (@(posedge clk_i)
      rst_ni && out_valid && surv_active[PATH_COUNT-1] &&
      surv_key[PATH_COUNT-1][KEY_W-1-:METRIC_BITS] == PM_MAX);

`ifndef FORMAL
  // the same properties as concurrent assertions
  latency_c :
  assert property (@(posedge clk_i) disable iff (!rst_ni) in_valid_i |-> ##LATENCY out_valid);
  idle_c :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !in_valid_i |-> ##LATENCY !out_valid);
  count_c :
  assert property (@(posedge clk_i) disable iff (!rst_ni) out_valid |-> count_ok);
  contiguous_c :
  assert property (@(posedge clk_i) disable iff (!rst_ni) out_valid |-> contiguous_ok);
  ascending_c :
  assert property (@(posedge clk_i) disable iff (!rst_ni) out_valid |-> ascending_ok);
  distinct_c :
  assert property (@(posedge clk_i) disable iff (!rst_ni) out_valid |-> distinct_ok);
  member_c :
  assert property (@(posedge clk_i) disable iff (!rst_ni) out_valid |-> member_ok);
  smallest_c :
  assert property (@(posedge clk_i) disable iff (!rst_ni) out_valid |-> smallest_ok);
  normalized_c :
  assert property (@(posedge clk_i) disable iff (!rst_ni) out_valid |-> normalized_ok);
  inactive_c :
  assert property (@(posedge clk_i) disable iff (!rst_ni) out_valid |-> inactive_ok);
`endif

endmodule
