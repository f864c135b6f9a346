`include "umt_scl_model.svh"

module umt_pm_sort_tb;
  import umt_pkg::*;

  localparam int unsigned RANDOM_SELECTIONS = 20000;
  localparam int unsigned TIMEOUT_CYCLES = 200000;
  localparam pm_t PM_MAX = '1;

  typedef struct {
    logic [LIST_SIZE-1:0] parent_active;
    pm_t [LIST_SIZE-1:0] parent_metric;
    logic [LIST_SIZE-1:0][LIST_SIZE-1:0] prop_valid;
    pm_t [LIST_SIZE-1:0][LIST_SIZE-1:0] prop_penalty;
    logic [LIST_SIZE-1:0][LIST_SIZE-1:0][RANK_W-1:0] prop_rank;
  } selection_t;

  typedef struct {
    longint unsigned cycle;
    logic [LIST_SIZE-1:0] active;
    logic [LIST_SIZE-1:0][PATH_W-1:0] parent;
    logic [LIST_SIZE-1:0][RANK_W-1:0] rank;
    pm_t [LIST_SIZE-1:0] metric;
    pm_t min_metric;
  } result_t;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic in_valid;
  selection_t stimulus;

  logic out_valid;
  logic [LIST_SIZE-1:0] surv_active;
  logic [LIST_SIZE-1:0][PATH_W-1:0] surv_parent;
  logic [LIST_SIZE-1:0][RANK_W-1:0] surv_rank;
  pm_t [LIST_SIZE-1:0] surv_metric;
  pm_t min_metric;
  logic [LIST_SIZE-1:0][PATH_W-1:0] next_parent, next_parent_q;
  logic [LIST_SIZE-1:0][RANK_W-1:0] next_rank, next_rank_q;

  umt_pm_sort dut (
      .clk_i(clk),
      .rst_ni(rst_n),
      .in_valid_i(in_valid),
      .parent_active_i(stimulus.parent_active),
      .parent_metric_i(stimulus.parent_metric),
      .prop_valid_i(stimulus.prop_valid),
      .prop_penalty_i(stimulus.prop_penalty),
      .prop_rank_i(stimulus.prop_rank),
      .out_valid_o(out_valid),
      .surv_active_o(surv_active),
      .surv_parent_o(surv_parent),
      .surv_rank_o(surv_rank),
      .surv_metric_o(surv_metric),
      .next_parent_o(next_parent),
      .next_rank_o(next_rank),
      .min_metric_o(min_metric)
  );

  // parent and rank given one cycle ahead of the survivors
  always @(posedge clk) begin
    next_parent_q <= next_parent;
    next_rank_q   <= next_rank;
  end

  always #1 clk = !clk;

  // xorshift generator, seeded from the command line
  longint unsigned rng_state;

  function automatic longint unsigned next_random();
    rng_state ^= rng_state << 13;
    rng_state ^= rng_state >> 7;
    rng_state ^= rng_state << 17;
    return rng_state;
  endfunction

  function automatic int unsigned pick(int unsigned limit);
    return int'(next_random() % longint'(limit));
  endfunction

  // reference selection: a plain sort of every proposal by (metric, parent, rank)
  function automatic result_t reference(selection_t sel);
    result_t result;
    logic [PM_W+PATH_W+RANK_W-1:0] keys[$];
    logic [PM_W+PATH_W+RANK_W-1:0] key;
    int unsigned total;

    for (int path = 0; path < LIST_SIZE; path++) begin
      if (!sel.parent_active[path]) continue;
      for (int entry = 0; entry < LIST_SIZE; entry++) begin
        if (!sel.prop_valid[path][entry]) continue;
        total = int'(sel.parent_metric[path]) + int'(sel.prop_penalty[path][entry]);
        if (total > int'(PM_MAX)) total = int'(PM_MAX);
        keys.push_back({PM_W'(total), PATH_W'(path), sel.prop_rank[path][entry]});
      end
    end

    for (int i = 1; i < keys.size(); i++) begin
      key = keys[i];
      for (int j = i - 1; j >= 0; j--) begin
        if (keys[j] <= key) break;
        keys[j+1] = keys[j];
        keys[j]   = key;
      end
    end

    result = '{default: '0};
    if (keys.size() > 0) result.min_metric = keys[0][PM_W+PATH_W+RANK_W-1-:PM_W];
    for (int slot = 0; slot < LIST_SIZE && slot < keys.size(); slot++) begin
      result.active[slot] = 1'b1;
      result.metric[slot] = keys[slot][PM_W+PATH_W+RANK_W-1-:PM_W] - result.min_metric;
      result.parent[slot] = keys[slot][PATH_W+RANK_W-1-:PATH_W];
      result.rank[slot]   = keys[slot][RANK_W-1:0];
    end
    return result;
  endfunction

  // the shared model's selection, indexed by rank, must agree with the plain sort
  function automatic void check_model(selection_t sel, result_t want);
    umt_scl_model::selection_t model;
    pm_t parent_metric[LIST_SIZE];
    int unsigned count[LIST_SIZE];
    int unsigned penalty[LIST_SIZE][LIST_SIZE];
    logic agree;

    for (int path = 0; path < LIST_SIZE; path++) begin
      parent_metric[path] = sel.parent_metric[path];
      count[path] = 0;
      for (int entry = 0; entry < LIST_SIZE; entry++) penalty[path][entry] = 0;
      for (int entry = 0; entry < LIST_SIZE; entry++) begin
        if (sel.prop_valid[path][entry]) begin
          count[path]++;
          penalty[path][sel.prop_rank[path][entry]] = sel.prop_penalty[path][entry];
        end
      end
    end
    model = umt_scl_model::select(sel.parent_active, parent_metric, count, penalty);

    agree = model.active == want.active && model.m0 == want.min_metric;
    for (int slot = 0; slot < LIST_SIZE; slot++) begin
      if (want.active[slot] && (model.metric[slot] != want.metric[slot]
          || model.parent[slot] != int'(want.parent[slot])
          || model.rank[slot] != int'(want.rank[slot]))) begin
        agree = 1'b0;
      end
    end
    if (!agree)
      fail($sformatf("model selection disagrees with the plain sort at cycle %0d", cycle));
  endfunction

  // proposal lists as the core builds them, sorted by (penalty, rank)
  typedef enum int {
    STYLE_RANKED,
    STYLE_PAIR,
    STYLE_SHUFFLED
  } style_e;

  function automatic void fill_path(ref selection_t sel, input int path, input int count,
                                    input style_e style, input int unsigned penalty_range);
    pm_t penalty[LIST_SIZE];
    logic [RANK_W-1:0] rank[LIST_SIZE];
    pm_t swap_penalty;
    logic [RANK_W-1:0] swap_rank;
    int other;

    for (int entry = 0; entry < LIST_SIZE; entry++) begin
      penalty[entry] = pm_t'(pick(penalty_range));
      rank[entry] = RANK_W'(entry);
    end
    if (style == STYLE_SHUFFLED || style == STYLE_PAIR) begin
      for (int entry = count - 1; entry > 0; entry--) begin
        other = int'(pick(entry + 1));
        swap_rank = rank[entry];
        rank[entry] = rank[other];
        rank[other] = swap_rank;
      end
    end
    for (int i = 0; i < count; i++) begin
      for (int j = 0; j + 1 < count - i; j++) begin
        if ({penalty[j], rank[j]} > {penalty[j+1], rank[j+1]}) begin
          swap_penalty = penalty[j];
          penalty[j] = penalty[j+1];
          penalty[j+1] = swap_penalty;
          swap_rank = rank[j];
          rank[j] = rank[j+1];
          rank[j+1] = swap_rank;
        end
      end
    end
    // ranks are the rate-1 and SPC places, so the ranked style keeps rank = entry
    if (style == STYLE_RANKED) begin
      for (int entry = 0; entry < count; entry++) rank[entry] = RANK_W'(entry);
    end

    for (int entry = 0; entry < LIST_SIZE; entry++) begin
      sel.prop_valid[path][entry] = entry < count;
      sel.prop_penalty[path][entry] = (entry < count) ? penalty[entry] : pm_t'(next_random());
      sel.prop_rank[path][entry] = (entry < count) ? rank[entry] : RANK_W'(next_random());
    end
  endfunction

  function automatic selection_t random_selection();
    selection_t sel;
    int unsigned metric_range;
    int unsigned penalty_range;
    style_e style;
    int count;

    case (pick(
        5
    ))
      0: metric_range = 4;
      1: metric_range = 64;
      2: metric_range = 1 << PM_W;
      default: metric_range = 2000;
    endcase
    case (pick(
        5
    ))
      0: penalty_range = 3;
      1: penalty_range = 1 << PM_W;
      2: penalty_range = 64;
      default: penalty_range = 2045;
    endcase
    style = style_e'(pick(3));

    sel.parent_active = LIST_SIZE'(next_random());
    if (pick(8) == 0) sel.parent_active = LIST_SIZE'(1);
    if (pick(16) == 0) sel.parent_active = '1;
    for (int path = 0; path < LIST_SIZE; path++) begin
      sel.parent_metric[path] = pm_t'(pick(metric_range));
      if (pick(10) == 0) sel.parent_metric[path] = PM_MAX - pm_t'(pick(4));
      // inactive paths carry leftover state that must be ignored
      if (!sel.parent_active[path]) sel.parent_metric[path] = pm_t'(next_random());
      count = (style == STYLE_PAIR) ? 2 : int'(pick(LIST_SIZE + 1));
      if (style != STYLE_PAIR && pick(3) == 0) count = LIST_SIZE;
      if (pick(20) == 0) count = 0;
      fill_path(sel, path, count, style, penalty_range);
    end
    return sel;
  endfunction

  function automatic selection_t empty_selection();
    selection_t sel;
    sel.parent_active = '0;
    sel.parent_metric = '0;
    sel.prop_valid = '0;
    sel.prop_penalty = '0;
    sel.prop_rank = '0;
    return sel;
  endfunction

  // directed cases
  selection_t directed[$];

  task automatic build_directed();
    selection_t sel;

    // decode start, one path and a single bit
    sel = empty_selection();
    sel.parent_active[0] = 1'b1;
    sel.prop_valid[0][1:0] = 2'b11;
    sel.prop_penalty[0][1] = 37;
    sel.prop_rank[0][0] = 1;
    directed.push_back(sel);

    // decode start, one path and a rate-1 node
    sel = empty_selection();
    sel.parent_active[0] = 1'b1;
    for (int entry = 0; entry < LIST_SIZE; entry++) begin
      sel.prop_valid[0][entry] = 1'b1;
      sel.prop_penalty[0][entry] = pm_t'(entry * 3);
      sel.prop_rank[0][entry] = RANK_W'(entry);
    end
    directed.push_back(sel);

    // fewer than eight proposals
    sel = empty_selection();
    for (int path = 1; path < 4; path++) begin
      sel.parent_active[path] = 1'b1;
      sel.parent_metric[path] = pm_t'(10 * path);
      sel.prop_valid[path][1:0] = 2'b11;
      sel.prop_penalty[path][1] = 5;
      sel.prop_rank[path][1] = 1;
    end
    directed.push_back(sel);

    // no proposals at all
    directed.push_back(empty_selection());
    sel = empty_selection();
    sel.prop_valid = '1;
    directed.push_back(sel);

    // every key ties on metric, the parent and rank decide
    sel = empty_selection();
    sel.parent_active = '1;
    sel.prop_valid = '1;
    for (int path = 0; path < LIST_SIZE; path++) begin
      for (int entry = 0; entry < LIST_SIZE; entry++) begin
        sel.prop_rank[path][entry] = RANK_W'(entry);
      end
    end
    directed.push_back(sel);

    // every metric saturated, ranks reversed against penalty order
    sel = empty_selection();
    sel.parent_active = '1;
    for (int path = 0; path < LIST_SIZE; path++) begin
      sel.parent_metric[path] = PM_MAX - pm_t'(path);
      for (int entry = 0; entry < LIST_SIZE; entry++) begin
        sel.prop_valid[path][entry] = 1'b1;
        sel.prop_penalty[path][entry] = pm_t'(100 + entry);
        sel.prop_rank[path][entry] = RANK_W'(LIST_SIZE - 1 - entry);
      end
    end
    directed.push_back(sel);

    // single bits where only the second choice saturates first
    sel = empty_selection();
    sel.parent_active = '1;
    for (int path = 0; path < LIST_SIZE; path++) begin
      sel.parent_metric[path] = pm_t'(65000 + path);
      sel.prop_valid[path][1:0] = 2'b11;
      sel.prop_penalty[path][0] = pm_t'(600 - path);
      sel.prop_penalty[path][1] = pm_t'(700);
      sel.prop_rank[path][0] = 1;
      sel.prop_rank[path][1] = 0;
    end
    directed.push_back(sel);

    // largest penalty on a zero metric
    sel = empty_selection();
    sel.parent_active = 8'b1000_0001;
    sel.prop_valid[0] = '1;
    sel.prop_valid[7][0] = 1'b1;
    for (int entry = 0; entry < LIST_SIZE; entry++) begin
      sel.prop_penalty[0][entry] = PM_MAX;
      sel.prop_rank[0][entry] = RANK_W'(entry);
    end
    sel.prop_penalty[7][0] = PM_MAX - 1;
    directed.push_back(sel);

    // one path holds every survivor
    sel = empty_selection();
    sel.parent_active = '1;
    sel.prop_valid = '1;
    for (int path = 0; path < LIST_SIZE; path++) begin
      sel.parent_metric[path] = (path == 5) ? 0 : 9000;
      for (int entry = 0; entry < LIST_SIZE; entry++) begin
        sel.prop_penalty[path][entry] = pm_t'(entry);
        sel.prop_rank[path][entry] = RANK_W'(entry);
      end
    end
    directed.push_back(sel);
  endtask

  // scoreboard
  result_t expected[$];
  longint unsigned cycle = 0;
  int unsigned checked = 0;
  string failure = "";
  int unsigned latency;

  always @(posedge clk) cycle <= cycle + 1;

  function automatic void fail(string reason);
    if (failure == "") failure = reason;
  endfunction

  always @(posedge clk) begin
    if (rst_n && out_valid) begin
      if (expected.size() == 0) begin
        fail($sformatf("output at cycle %0d with no selection outstanding", cycle));
      end else begin
        result_t want;
        want = expected.pop_front();
        if (cycle != want.cycle) begin
          fail($sformatf("output at cycle %0d, expected at %0d", cycle, want.cycle));
        end
        if (surv_active != want.active || min_metric != want.min_metric) begin
          fail($sformatf(
               "selection %0d: active %b m0 %0d, expected active %b m0 %0d",
               checked,
               surv_active,
               min_metric,
               want.active,
               want.min_metric
               ));
        end
        for (int slot = 0; slot < LIST_SIZE; slot++) begin
          if (want.active[slot] && (surv_parent[slot] != want.parent[slot]
              || surv_rank[slot] != want.rank[slot] || surv_metric[slot] != want.metric[slot]))
          begin
            fail($sformatf(
                 "selection %0d slot %0d: parent %0d rank %0d metric %0d, expected %0d %0d %0d",
                 checked,
                 slot,
                 surv_parent[slot],
                 surv_rank[slot],
                 surv_metric[slot],
                 want.parent[slot],
                 want.rank[slot],
                 want.metric[slot]
                 ));
          end
          if (want.active[slot] && (next_parent_q[slot] != want.parent[slot]
              || next_rank_q[slot] != want.rank[slot])) begin
            fail($sformatf(
                 "selection %0d slot %0d: parent %0d rank %0d a cycle ahead, expected %0d %0d",
                 checked,
                 slot,
                 next_parent_q[slot],
                 next_rank_q[slot],
                 want.parent[slot],
                 want.rank[slot]
                 ));
          end
        end
        checked++;
      end
    end else if (rst_n && expected.size() > 0 && cycle > expected[0].cycle) begin
      fail($sformatf("no output for the selection due at cycle %0d", expected[0].cycle));
    end
  end

  task automatic drive(selection_t sel);
    result_t want;
    stimulus = sel;
    in_valid = 1'b1;
    want = reference(sel);
    check_model(sel, want);
    want.cycle = cycle + latency;
    expected.push_back(want);
    @(negedge clk);
  endtask

  task automatic idle(int cycles);
    in_valid = 1'b0;
    stimulus = random_selection();
    repeat (cycles) begin
      @(negedge clk);
    end
  endtask

  task automatic drain();
    in_valid = 1'b0;
    repeat (latency + 2) @(negedge clk);
    if (expected.size() != 0) fail($sformatf("%0d selections never came out", expected.size()));
  endtask

  // reset in mid-traffic drops every selection in flight
  task automatic reset_in_traffic();
    repeat (5) drive(random_selection());
    in_valid = 1'b0;
    rst_n = 1'b0;
    expected.delete();
    repeat (3) @(negedge clk);
    if (out_valid) fail("out_valid_o high during reset");
    rst_n = 1'b1;

    // the scoreboard flags any output that is not the one due
    drive(random_selection());
  endtask

  initial begin
    int unsigned seed;
    if (!$value$plusargs("UMT_SEED=%d", seed)) seed = 1;
    rng_state = 64'h9E37_79B9_7F4A_7C15 ^ longint'(seed);
    latency   = dut.LATENCY;

    in_valid  = 1'b0;
    stimulus  = empty_selection();
    build_directed();
    repeat (4) @(negedge clk);
    if (out_valid) fail("out_valid_o high during reset");
    rst_n = 1'b1;

    // directed, spaced and back to back
    foreach (directed[i]) begin
      drive(directed[i]);
      idle(latency);
    end
    foreach (directed[i]) drive(directed[i]);
    drain();

    reset_in_traffic();
    drain();

    // random, every cycle with occasional gaps
    for (int unsigned count = 0; count < RANDOM_SELECTIONS; count++) begin
      drive(random_selection());
      if (pick(16) == 0) idle(int'(pick(4)));
    end
    drain();
    reset_in_traffic();
    drain();

    if (failure == "" && checked == 0) fail("no selection checked");
    if (failure == "") $display("TEST pm_sort PASSED");
    else $display("TEST pm_sort FAILED: %s", failure);
    $finish;
  end

  initial begin
    repeat (TIMEOUT_CYCLES) @(posedge clk);
    $display("TEST pm_sort FAILED: timeout after %0d cycles", TIMEOUT_CYCLES);
    $finish;
  end

  umt_unit_guard #(
      .NAME("pm_sort")
  ) u_guard ();
endmodule
