module umt_pm_sort_fv
  import umt_pkg::*;
#(
  // low metric bits left free in proofs, see narrow below
  parameter int unsigned FREE_BITS = PM_W,
  // valid entries per path, 2 for the single-bit and repetition shape
  parameter int unsigned MAX_ENTRIES = LIST_SIZE,
  // free low metric bits of the keys that enter a merge layer in the stage proofs
  parameter int unsigned KEY_FREE_BITS = PM_W,
  // stage proofs of the first two merge layers on two key values only
  parameter bit ZERO_ONE = 1'b0
) (
  input logic clk_i,
  input logic rst_ni,
  input logic in_valid_i,
  input logic [LIST_SIZE-1:0] parent_active_i,
  input pm_t [LIST_SIZE-1:0] parent_metric_i,
  input logic [LIST_SIZE-1:0][LIST_SIZE-1:0] prop_valid_i,
  input pm_t [LIST_SIZE-1:0][LIST_SIZE-1:0] prop_penalty_i,
  input logic [LIST_SIZE-1:0][LIST_SIZE-1:0][RANK_W-1:0] prop_rank_i
);

  localparam int unsigned LIST_LOG2 = $clog2(LIST_SIZE);
  localparam int unsigned LATENCY = LIST_LOG2 * (LIST_LOG2 + 1) + 2;
  localparam int unsigned KEY_W = PM_W + PATH_W + RANK_W;
  localparam int unsigned TALLY_W = $clog2(LIST_SIZE * LIST_SIZE + 1);
  localparam pm_t PM_MAX = '1;

  typedef logic [KEY_W-1:0] key_t;

  typedef struct packed {
    logic [LIST_SIZE-1:0] parent_active;
    pm_t [LIST_SIZE-1:0] parent_metric;
    logic [LIST_SIZE-1:0][LIST_SIZE-1:0] prop_valid;
    pm_t [LIST_SIZE-1:0][LIST_SIZE-1:0] prop_penalty;
    logic [LIST_SIZE-1:0][LIST_SIZE-1:0][RANK_W-1:0] prop_rank;
  } request_t;

  request_t drive;
  logic out_valid;
  logic [LIST_SIZE-1:0] surv_active;
  logic [LIST_SIZE-1:0][PATH_W-1:0] surv_parent;
  logic [LIST_SIZE-1:0][RANK_W-1:0] surv_rank;
  pm_t [LIST_SIZE-1:0] surv_metric;
  pm_t min_metric;

  umt_pm_sort u_dut (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .in_valid_i     (in_valid_i),
    .parent_active_i(drive.parent_active),
    .parent_metric_i(drive.parent_metric),
    .prop_valid_i   (drive.prop_valid),
    .prop_penalty_i (drive.prop_penalty),
    .prop_rank_i    (drive.prop_rank),
    .out_valid_o    (out_valid),
    .surv_active_o  (surv_active),
    .surv_parent_o  (surv_parent),
    .surv_rank_o    (surv_rank),
    .surv_metric_o  (surv_metric),
    .min_metric_o   (min_metric)
  );

  // metrics narrowed to FREE_BITS low bits and one bit copied to every higher bit, so that
  // both small and saturating sums remain
  function automatic pm_t narrow(pm_t value);
    pm_t result;
    result = value;
    for (int bit_index = FREE_BITS + 1; bit_index < PM_W; bit_index++) begin
      result[bit_index] = value[(FREE_BITS < PM_W) ? FREE_BITS : PM_W - 1];
    end
    return result;
  endfunction

  always_comb begin
    drive.parent_active = parent_active_i;
    drive.prop_rank = prop_rank_i;
    for (int path = 0; path < LIST_SIZE; path++) begin
      drive.parent_metric[path] = narrow(parent_metric_i[path]);
      for (int entry = 0; entry < LIST_SIZE; entry++) begin
        drive.prop_valid[path][entry] = prop_valid_i[path][entry] && (entry < MAX_ENTRIES);
        drive.prop_penalty[path][entry] = narrow(prop_penalty_i[path][entry]);
      end
    end
  end

  // request rules of the unit
  logic request_legal;

  always_comb begin
    request_legal = 1'b1;
    for (int path = 0; path < LIST_SIZE; path++) begin
      if (drive.parent_active[path]) begin
        for (int entry = 1; entry < LIST_SIZE; entry++) begin
          if (drive.prop_valid[path][entry]) begin
            if (!drive.prop_valid[path][entry-1]) begin
              request_legal = 1'b0;
            end
            if ({drive.prop_penalty[path][entry-1], drive.prop_rank[path][entry-1]} >=
                {drive.prop_penalty[path][entry], drive.prop_rank[path][entry]}) begin
              request_legal = 1'b0;
            end
          end
          for (int other = 0; other < entry; other++) begin
            if (drive.prop_valid[path][entry] &&
                drive.prop_rank[path][other] == drive.prop_rank[path][entry]) begin
              request_legal = 1'b0;
            end
          end
        end
      end
    end
  end

  request_legal_a : assume property (@(posedge clk_i) !in_valid_i || request_legal);

// the stage checks hold for any register contents, so their proofs may start anywhere
`ifndef UMT_FV_FREE_START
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
    shadow_q[0] <= drive;
    for (int stage = 1; stage < LATENCY; stage++) begin
      shadow_q[stage] <= shadow_q[stage-1];
    end
  end

  assign request = shadow_q[LATENCY-1];

  // expected keys
  logic [LIST_SIZE-1:0][LIST_SIZE-1:0] exists;
  key_t [LIST_SIZE-1:0][LIST_SIZE-1:0] prop_key;
  key_t [LIST_SIZE-1:0] surv_key;
  logic [TALLY_W-1:0] proposals;
  logic [TALLY_W-1:0] survivors;
  pm_t smallest;

  always_comb begin
    logic [PM_W:0] total;

    proposals = '0;
    smallest = PM_MAX;
    for (int path = 0; path < LIST_SIZE; path++) begin
      for (int entry = 0; entry < LIST_SIZE; entry++) begin
        total = {1'b0, request.parent_metric[path]} + {1'b0, request.prop_penalty[path][entry]};
        if (total[PM_W]) begin
          total = {1'b0, PM_MAX};
        end
        exists[path][entry] = request.parent_active[path] && request.prop_valid[path][entry];
        prop_key[path][entry] = {total[PM_W-1:0], PATH_W'(path), request.prop_rank[path][entry]};
        if (exists[path][entry]) begin
          proposals += 1'b1;
          if (total[PM_W-1:0] < smallest) begin
            smallest = total[PM_W-1:0];
          end
        end
      end
    end
    if (proposals == '0) begin
      smallest = '0;
    end

    survivors = '0;
    for (int slot = 0; slot < LIST_SIZE; slot++) begin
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

    count_ok = (survivors == ((proposals < TALLY_W'(LIST_SIZE)) ? proposals : TALLY_W'(LIST_SIZE)));
    contiguous_ok = 1'b1;
    ascending_ok = 1'b1;
    distinct_ok = 1'b1;
    member_ok = 1'b1;
    smallest_ok = 1'b1;
    inactive_ok = 1'b1;

    for (int slot = 0; slot < LIST_SIZE; slot++) begin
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
`ifndef UMT_FV_FREE_START
      found = 1'b0;
      for (int path = 0; path < LIST_SIZE; path++) begin
        for (int entry = 0; entry < LIST_SIZE; entry++) begin
          if (exists[path][entry] && prop_key[path][entry] == surv_key[slot]) begin
            found = 1'b1;
          end
        end
      end
      if (surv_active[slot] && !found) begin
        member_ok = 1'b0;
      end
`endif
      if (!surv_active[slot] &&
          (surv_parent[slot] != '0 || surv_rank[slot] != '0 || surv_metric[slot] != '0)) begin
        inactive_ok = 1'b0;
      end
    end

    // a proposal left out must rank after a full survivor list
`ifndef UMT_FV_FREE_START
    for (int path = 0; path < LIST_SIZE; path++) begin
      for (int entry = 0; entry < LIST_SIZE; entry++) begin
        taken = 1'b0;
        for (int slot = 0; slot < LIST_SIZE; slot++) begin
          if (surv_active[slot] && surv_parent[slot] == PATH_W'(path) &&
              surv_rank[slot] == request.prop_rank[path][entry]) begin
            taken = 1'b1;
          end
        end
        if (exists[path][entry] && !taken &&
            !(surv_active[LIST_SIZE-1] && prop_key[path][entry] > surv_key[LIST_SIZE-1])) begin
          smallest_ok = 1'b0;
        end
      end
    end
`endif

    normalized_ok = (min_metric == smallest) && (!surv_active[0] || surv_metric[0] == '0);
  end

  // properties, one expression each; the stage proofs start from any state, where these
  // end-to-end checks do not apply
`ifndef UMT_FV_FREE_START
  latency_a : assert property (@(posedge clk_i) !rst_ni || out_valid == shadow_valid_q[LATENCY-1]);
  count_a : assert property (@(posedge clk_i) !rst_ni || !out_valid || count_ok);
  contiguous_a : assert property (@(posedge clk_i) !rst_ni || !out_valid || contiguous_ok);
  ascending_a : assert property (@(posedge clk_i) !rst_ni || !out_valid || ascending_ok);
  distinct_a : assert property (@(posedge clk_i) !rst_ni || !out_valid || distinct_ok);
  member_a : assert property (@(posedge clk_i) !rst_ni || !out_valid || member_ok);
  smallest_a : assert property (@(posedge clk_i) !rst_ni || !out_valid || smallest_ok);
  normalized_a : assert property (@(posedge clk_i) !rst_ni || !out_valid || normalized_ok);
  inactive_a : assert property (@(posedge clk_i) !rst_ni || !out_valid || inactive_ok);
`endif

`ifdef UMT_FV_STAGES
  // stage checks on the unit's own pipeline registers, each a small proof of its own
  //
  // A stage is checked whenever the unit's valid bit says that its output came from the
  // input held one stage earlier, so the checks need no reset and hold for any register
  // contents that the stage before guarantees.
  localparam int unsigned MERGE_CYCLES = LIST_LOG2 + 1;
  localparam int unsigned FIRST_OUT = 1 + MERGE_CYCLES;
  localparam int unsigned SECOND_OUT = 1 + 2 * MERGE_CYCLES;

  typedef logic [KEY_W:0] full_key_t;
  typedef full_key_t [LIST_SIZE-1:0] full_list_t;
  typedef full_list_t [LIST_SIZE-1:0] full_grid_t;

  full_grid_t [2:0] layer_keys;
  full_grid_t [2:0][MERGE_CYCLES-1:0] layer_hist_q;
  logic [2:0] age_q = '0;
  logic [LATENCY-1:0] stage_valid;
  logic history;
  full_list_t surv_full;

  assign layer_keys[0] = u_dut.order_key_q;
  assign layer_keys[1] = u_dut.net_q[MERGE_CYCLES-1];
  assign layer_keys[2] = u_dut.net_q[2*MERGE_CYCLES-1];
  assign stage_valid = u_dut.valid_q;
  assign history = (age_q == 3'(MERGE_CYCLES));

  always_ff @(posedge clk_i) begin
    if (!history) begin
      age_q <= age_q + 1'b1;
    end
    for (int layer = 0; layer < 3; layer++) begin
      layer_hist_q[layer][0] <= layer_keys[layer];
      for (int stage = 1; stage < MERGE_CYCLES; stage++) begin
        layer_hist_q[layer][stage] <= layer_hist_q[layer][stage-1];
      end
    end
  end

  always_comb begin
    for (int slot = 0; slot < LIST_SIZE; slot++) begin
      surv_full[slot] = {!surv_active[slot], surv_key[slot]};
    end
  end

  // add and reorder: each path's list holds its own proposals, sorted, absent ones last
  request_t request_ordered;
  logic order_ok;

  assign request_ordered = shadow_q[1];

  always_comb begin
    logic [PM_W:0] total;
    logic found;
    logic [TALLY_W-1:0] present;
    logic [TALLY_W-1:0] expected;

    order_ok = 1'b1;
    for (int path = 0; path < LIST_SIZE; path++) begin
      present = '0;
      expected = '0;
      for (int entry = 0; entry < LIST_SIZE; entry++) begin
        if (entry > 0 && layer_keys[0][path][entry-1] >= layer_keys[0][path][entry]) begin
          order_ok = 1'b0;
        end
        present += TALLY_W'(!layer_keys[0][path][entry][KEY_W]);
        expected += TALLY_W'(request_ordered.parent_active[path] &&
                             request_ordered.prop_valid[path][entry]);
        found = 1'b0;
        for (int other = 0; other < LIST_SIZE; other++) begin
          total = {1'b0, request_ordered.parent_metric[path]} +
                  {1'b0, request_ordered.prop_penalty[path][other]};
          if (total[PM_W]) begin
            total = {1'b0, PM_MAX};
          end
          if (request_ordered.parent_active[path] && request_ordered.prop_valid[path][other] &&
              layer_keys[0][path][entry] == {1'b0, total[PM_W-1:0], PATH_W'(path),
                                             request_ordered.prop_rank[path][other]}) begin
            found = 1'b1;
          end
        end
        if (!layer_keys[0][path][entry][KEY_W] && !found) begin
          order_ok = 1'b0;
        end
        if (layer_keys[0][path][entry][KEY_W] &&
            layer_keys[0][path][entry][KEY_W-1-:PM_W+PATH_W] != {PM_MAX, PATH_W'(path)}) begin
          order_ok = 1'b0;
        end
      end
      if (present != expected) begin
        order_ok = 1'b0;
      end
    end
  end

  // a merge keeps the eight smallest of its 16 inputs in ascending order: its outputs rise,
  // each is an input, and an input left out ranks after the last output
  function automatic logic member_in(full_list_t first, full_list_t second, full_key_t key);
    logic member;
    member = 1'b0;
    for (int entry = 0; entry < LIST_SIZE; entry++) begin
      member |= (first[entry] == key) || (second[entry] == key);
    end
    return member;
  endfunction

  function automatic logic kept(full_list_t merged, full_key_t key);
    logic found;
    found = (key > merged[LIST_SIZE-1]);
    for (int slot = 0; slot < LIST_SIZE; slot++) begin
      found |= (merged[slot] == key);
    end
    return found;
  endfunction

  function automatic logic merge_ok(full_list_t first, full_list_t second, full_list_t merged);
    logic ok;
    ok = 1'b1;
    for (int slot = 0; slot < LIST_SIZE; slot++) begin
      if (slot > 0 && merged[slot-1] >= merged[slot]) begin
        ok = 1'b0;
      end
      if (!member_in(first, second, merged[slot])) begin
        ok = 1'b0;
      end
      if (!kept(merged, first[slot]) || !kept(merged, second[slot])) begin
        ok = 1'b0;
      end
    end
    return ok;
  endfunction

  // merge inputs as the stage before leaves them: lists ascending, keys distinct
  //
  // A merge layer only compares and exchanges, so its outputs depend on the order of its
  // inputs alone. Keys whose upper metric bits copy bit KEY_FREE_BITS still take every
  // order of 16 distinct keys, which keeps the proof complete while it shrinks.
  function automatic logic key_narrow(full_key_t key);
    logic ok;
    ok = 1'b1;
    for (int bit_index = KEY_FREE_BITS + 1; bit_index < PM_W; bit_index++) begin
      if (key[PATH_W+RANK_W+bit_index] != key[PATH_W+RANK_W+KEY_FREE_BITS]) begin
        ok = 1'b0;
      end
    end
    return ok;
  endfunction

  function automatic logic inputs_ok(full_list_t first, full_list_t second);
    logic ok;
    ok = 1'b1;
    for (int entry = 0; entry < LIST_SIZE; entry++) begin
      if (KEY_FREE_BITS < PM_W && !(key_narrow(first[entry]) && key_narrow(second[entry]))) begin
        ok = 1'b0;
      end
      if (entry > 0 && (first[entry-1] >= first[entry] || second[entry-1] >= second[entry])) begin
        ok = 1'b0;
      end
      for (int other = 0; other < LIST_SIZE; other++) begin
        if (first[entry] == second[other]) begin
          ok = 1'b0;
        end
      end
    end
    return ok;
  endfunction

  // A merge layer is a network of key minima and maxima. By the 0-1 principle it keeps the
  // eight smallest of any two ascending lists in order if it does so whenever every input
  // key is one of two values, so with ZERO_ONE the first two layers are proved on a low and
  // a high key of free value, held for the whole trace.
  full_key_t low_key_q;
  full_key_t high_key_q;

  always_ff @(posedge clk_i) begin
    low_key_q <= low_key_q;
    high_key_q <= high_key_q;
  end

  function automatic logic two_valued(full_list_t first, full_list_t second);
    logic ok;
    ok = (low_key_q < high_key_q);
    for (int entry = 0; entry < LIST_SIZE; entry++) begin
      if (entry > 0 && (first[entry-1] > first[entry] || second[entry-1] > second[entry])) begin
        ok = 1'b0;
      end
      if ((first[entry] != low_key_q && first[entry] != high_key_q) ||
          (second[entry] != low_key_q && second[entry] != high_key_q)) begin
        ok = 1'b0;
      end
    end
    return ok;
  endfunction

  function automatic logic two_valued_ok(full_list_t first, full_list_t second,
                                         full_list_t merged);
    logic ok;
    logic [TALLY_W-1:0] low_in;
    logic [TALLY_W-1:0] low_out;
    ok = 1'b1;
    low_in = '0;
    low_out = '0;
    for (int entry = 0; entry < LIST_SIZE; entry++) begin
      low_in += TALLY_W'(first[entry] == low_key_q) + TALLY_W'(second[entry] == low_key_q);
      low_out += TALLY_W'(merged[entry] == low_key_q);
      if (merged[entry] != low_key_q && merged[entry] != high_key_q) begin
        ok = 1'b0;
      end
      if (entry > 0 && merged[entry-1] > merged[entry]) begin
        ok = 1'b0;
      end
    end
    if (low_out != ((low_in < TALLY_W'(LIST_SIZE)) ? low_in : TALLY_W'(LIST_SIZE))) begin
      ok = 1'b0;
    end
    return ok;
  endfunction

  logic merge_first_in, merge_first_ok;
  logic merge_second_in, merge_second_ok;
  logic merge_last_in, merge_last_ok;

  always_comb begin
    full_list_t first, second;
    logic [TALLY_W-1:0] present;

    merge_first_in = 1'b1;
    merge_first_ok = 1'b1;
    for (int list = 0; list < 4; list++) begin
      if (ZERO_ONE) begin
        merge_first_in &= two_valued(layer_keys[0][2*list], layer_keys[0][2*list+1]);
        merge_first_ok &= two_valued_ok(layer_hist_q[0][MERGE_CYCLES-1][2*list],
                                        layer_hist_q[0][MERGE_CYCLES-1][2*list+1],
                                        layer_keys[1][list]);
      end else begin
        merge_first_in &= inputs_ok(layer_keys[0][2*list], layer_keys[0][2*list+1]);
        merge_first_ok &= merge_ok(layer_hist_q[0][MERGE_CYCLES-1][2*list],
                                   layer_hist_q[0][MERGE_CYCLES-1][2*list+1], layer_keys[1][list]);
      end
    end

    merge_second_in = 1'b1;
    merge_second_ok = 1'b1;
    for (int list = 0; list < 2; list++) begin
      if (ZERO_ONE) begin
        merge_second_in &= two_valued(layer_keys[1][2*list], layer_keys[1][2*list+1]);
        merge_second_ok &= two_valued_ok(layer_hist_q[1][MERGE_CYCLES-1][2*list],
                                         layer_hist_q[1][MERGE_CYCLES-1][2*list+1],
                                         layer_keys[2][list]);
      end else begin
        merge_second_in &= inputs_ok(layer_keys[1][2*list], layer_keys[1][2*list+1]);
        merge_second_ok &= merge_ok(layer_hist_q[1][MERGE_CYCLES-1][2*list],
                                    layer_hist_q[1][MERGE_CYCLES-1][2*list+1], layer_keys[2][list]);
      end
    end

    // the last merge clears absent survivors, so only the active ones are placed
    merge_last_in = inputs_ok(layer_keys[2][0], layer_keys[2][1]);
    first = layer_hist_q[2][MERGE_CYCLES-1][0];
    second = layer_hist_q[2][MERGE_CYCLES-1][1];
    merge_last_ok = contiguous_ok && (!surv_active[0] || surv_metric[0] == '0);
    present = '0;
    for (int entry = 0; entry < LIST_SIZE; entry++) begin
      present += TALLY_W'(!first[entry][KEY_W]) + TALLY_W'(!second[entry][KEY_W]);
    end
    if (survivors != ((present < TALLY_W'(LIST_SIZE)) ? present : TALLY_W'(LIST_SIZE))) begin
      merge_last_ok = 1'b0;
    end
    if (!surv_active[0] && min_metric != '0) begin
      merge_last_ok = 1'b0;
    end
    for (int slot = 0; slot < LIST_SIZE; slot++) begin
      if (surv_active[slot] && !member_in(first, second, surv_full[slot])) begin
        merge_last_ok = 1'b0;
      end
      if (slot > 0 && surv_active[slot] && surv_full[slot-1] >= surv_full[slot]) begin
        merge_last_ok = 1'b0;
      end
      if ((!first[slot][KEY_W] && !kept(surv_full, first[slot])) ||
          (!second[slot][KEY_W] && !kept(surv_full, second[slot]))) begin
        merge_last_ok = 1'b0;
      end
    end
  end

  // each stage takes what the stage before it leaves
  merge_first_in_a : assume property (@(posedge clk_i) !stage_valid[1] || merge_first_in);
  merge_second_in_a : assume property (@(posedge clk_i)
      !stage_valid[FIRST_OUT] || merge_second_in);
  merge_last_in_a : assume property (@(posedge clk_i) !stage_valid[SECOND_OUT] || merge_last_in);

  order_stage_a : assert property (@(posedge clk_i)
      !rst_ni || age_q < 3'd2 || !stage_valid[1] || order_ok);
  merge_first_a : assert property (@(posedge clk_i)
      !rst_ni || !history || !stage_valid[FIRST_OUT] || merge_first_ok);
  merge_second_a : assert property (@(posedge clk_i)
      !rst_ni || !history || !stage_valid[SECOND_OUT] || merge_second_ok);
  merge_last_a : assert property (@(posedge clk_i)
      !rst_ni || !history || !out_valid || merge_last_ok);

`ifndef FORMAL
  order_stage_c : assert property (@(posedge clk_i) disable iff (!rst_ni)
      age_q >= 3'd2 && stage_valid[1] |-> order_ok);
  merge_first_c : assert property (@(posedge clk_i) disable iff (!rst_ni)
      history && stage_valid[FIRST_OUT] |-> merge_first_ok);
  merge_second_c : assert property (@(posedge clk_i) disable iff (!rst_ni)
      history && stage_valid[SECOND_OUT] |-> merge_second_ok);
  merge_last_c : assert property (@(posedge clk_i) disable iff (!rst_ni)
      history && out_valid |-> merge_last_ok);
`endif
`endif

  // reachability
  full_list_r : cover property (@(posedge clk_i) rst_ni && out_valid && surv_active[LIST_SIZE-1]);
  short_list_r : cover property (@(posedge clk_i) rst_ni && out_valid && surv_active[1] &&
      !surv_active[LIST_SIZE-1]);
  saturated_r : cover property (@(posedge clk_i) rst_ni && out_valid && surv_active[LIST_SIZE-1] &&
      surv_key[LIST_SIZE-1][KEY_W-1-:PM_W] == PM_MAX);

`ifndef FORMAL
  // the same properties as concurrent assertions
  latency_c : assert property (@(posedge clk_i) disable iff (!rst_ni)
      in_valid_i |-> ##LATENCY out_valid);
  idle_c : assert property (@(posedge clk_i) disable iff (!rst_ni)
      !in_valid_i |-> ##LATENCY !out_valid);
  count_c : assert property (@(posedge clk_i) disable iff (!rst_ni) out_valid |-> count_ok);
  contiguous_c : assert property (@(posedge clk_i) disable iff (!rst_ni)
      out_valid |-> contiguous_ok);
  ascending_c : assert property (@(posedge clk_i) disable iff (!rst_ni)
      out_valid |-> ascending_ok);
  distinct_c : assert property (@(posedge clk_i) disable iff (!rst_ni) out_valid |-> distinct_ok);
  member_c : assert property (@(posedge clk_i) disable iff (!rst_ni) out_valid |-> member_ok);
  smallest_c : assert property (@(posedge clk_i) disable iff (!rst_ni) out_valid |-> smallest_ok);
  normalized_c : assert property (@(posedge clk_i) disable iff (!rst_ni)
      out_valid |-> normalized_ok);
  inactive_c : assert property (@(posedge clk_i) disable iff (!rst_ni) out_valid |-> inactive_ok);
`endif

endmodule
