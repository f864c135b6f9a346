module umt_scl_ctrl
  import umt_pkg::*;
#(
    parameter  int unsigned SUM_LANES = 16,
    localparam int unsigned LOG_PE  = $clog2(NUM_PE),
    localparam int unsigned CHUNK_W = (LOG_MAX_N - 1 > LOG_PE + 1) ? LOG_MAX_N - 1 - LOG_PE : 1,
    localparam int unsigned STAGE_W = 4,
    localparam int unsigned NODE_W  = $clog2(NODE_IDS)
) (
    input  logic                       clk_i,
    input  logic                       rst_ni,
    input  logic                       start_i,
    input  logic                       abort_i,
    input  logic        [ STAGE_W-1:0] n_log2_i,
    input  node_class_e [NODE_IDS-1:0] node_class_i,
    input  logic                       sel_done_i,
    input  logic                       pipes_idle_i,
    output logic                       busy_o,
    output logic                       done_o,
    output logic                       step_valid_o,
    output logic                       step_g_o,
    output logic                       step_root_o,
    output logic        [ STAGE_W-1:0] step_stage_o,
    output logic        [ CHUNK_W-1:0] step_chunk_o,
    output logic                       step_first_o,
    output logic                       step_last_o,
    output node_class_e                step_class_o,
    output logic                       rate0_upd_o,
    output logic                       wait_sel_o,
    output logic        [ STAGE_W-1:0] next_stage_o,
    output logic        [ CHUNK_W-1:0] next_chunk_o,
    output logic                       next_root_o,
    output logic        [ STAGE_W-1:0] node_stage_o,
    output logic        [ STAGE_W-1:0] node_target_o,
    output logic                       node_store_o
);
  `include "umt_assert.svh"

  localparam logic [STAGE_W-1:0] FAST_MAX_STAGE = STAGE_W'($unsigned($clog2(NODE_MAX_R1)));
  localparam int unsigned HOLD_W = $clog2(2 * NUM_PE / SUM_LANES + 1);
  localparam int unsigned CLASS_W = $bits(node_class_e);

  typedef enum logic [1:0] {
    ST_IDLE,
    ST_STEP,
    ST_WAIT_SEL,
    ST_FINISH
  } state_e;

  state_e state_d, state_q;
  logic [NODE_W-1:0] node_d, node_q;
  logic [STAGE_W-1:0] stage_d, stage_q;
  logic [STAGE_W-1:0] n_log2_d, n_log2_q;
  logic [CHUNK_W-1:0] chunk_d, chunk_q;
  logic [CHUNK_W-1:0] chunk_last_d, chunk_last_q;
  logic g_d, g_q;
  logic done_d, done_q;
  logic [HOLD_W-1:0] hold_d, hold_q;
  node_class_e class_d, class_q;

  node_class_e child_class;
  node_class_e sibling_class;
  logic [STAGE_W-1:0] ones;
  logic [NODE_W-1:0] top;
  logic tree_done;
  logic node_end;
  logic start_now;
  logic descend_now;
  logic climb_now;
  logic ascend_now;
  logic walk_root;
  logic climb_root;
  logic [STAGE_W-1:0] climb_stage;
  logic [STAGE_W-1:0] walk_stage;
  logic [CHUNK_W-1:0] walk_chunk;

  function automatic logic [CHUNK_W-1:0] last_chunk(logic [STAGE_W-1:0] stage);
    logic [CHUNK_W-1:0] last;
    last = '0;
    for (int unsigned value = LOG_PE + 1; value < LOG_MAX_N; value++) begin
      if (stage == STAGE_W'(value)) begin
        last = CHUNK_W'((32'd1 << (value - LOG_PE)) - 32'd1);
      end
    end
    return last;
  endfunction

  // Cycles the penalty sums read a chunk of a rate-0 or repetition node from the held
  // output of the array, one block of SUM_LANES lanes per cycle and twice for a
  // repetition node. No step is issued until they have passed.
  function automatic logic [HOLD_W-1:0] sum_cycles(logic [STAGE_W-1:0] stage, logic repetition);
    int unsigned lanes;
    int unsigned blocks;
    lanes  = (stage >= STAGE_W'(LOG_PE)) ? NUM_PE : (32'd1 << stage);
    blocks = (lanes <= SUM_LANES) ? 1 : lanes / SUM_LANES;
    return HOLD_W'(repetition ? 2 * blocks : blocks);
  endfunction

  // first left ancestor of the node just completed, or the root when the
  // node index is all ones
  always_comb begin
    ones = '0;
    for (int unsigned level = 0; level < NODE_W; level++) begin
      if (node_q[level] && ones == STAGE_W'(level)) begin
        ones = ones + STAGE_W'(1'b1);
      end
    end
  end

  assign top = node_q >> ones;
  assign tree_done = ((node_q + NODE_W'(1'b1)) & node_q) == '0;
  assign climb_stage = stage_q + ones;

  assign node_end = state_q == ST_STEP && hold_q == '0 && chunk_q == chunk_last_q;
  assign start_now = state_q == ST_IDLE && start_i;
  assign descend_now = node_end && class_q == NC_SPLIT;
  assign climb_now = state_q == ST_WAIT_SEL && sel_done_i && !tree_done;
  assign ascend_now = climb_now || (node_end && class_q == NC_RATE0 && !tree_done);

  // The class of the current node is registered when the walk moves to it. Both
  // candidates are read through the node register alone and combined as an and-or, so
  // that synthesis cannot share one class multiplexer between them and put node_class_i
  // behind the next-state logic.
  assign child_class = node_class_i[{node_q[NODE_W-2:0], 1'b0}];
  assign sibling_class = node_class_i[top|NODE_W'(1'b1)];
  assign class_d = node_class_e'(({CLASS_W{start_now}} & node_class_i[2])
      | ({CLASS_W{descend_now}} & child_class) | ({CLASS_W{ascend_now}} & sibling_class)
      | ({CLASS_W{!start_now && !descend_now && !ascend_now}} & class_q));

  assign node_stage_o = stage_q;
  assign node_target_o = stage_q + ones;
  assign node_store_o = !tree_done;

  // traversal
  always_comb begin
    state_d = state_q;
    node_d = node_q;
    chunk_last_d = chunk_last_q;
    g_d = g_q;
    done_d = 1'b0;
    rate0_upd_o = 1'b0;
    hold_d = (hold_q != '0) ? hold_q - HOLD_W'(1'b1) : '0;

    case (state_q)
      ST_IDLE: begin
        if (start_i) begin
          state_d = ST_STEP;
          node_d = NODE_W'(2);
          chunk_last_d = last_chunk(n_log2_i - STAGE_W'(1'b1));
          g_d = 1'b0;
        end
      end

      ST_STEP: begin
        if (node_end) begin
          case (class_q)
            NC_SPLIT: begin
              node_d = {node_q[NODE_W-2:0], 1'b0};
              chunk_last_d = last_chunk(stage_q - STAGE_W'(1'b1));
              g_d = 1'b0;
            end
            NC_RATE0: begin
              rate0_upd_o = 1'b1;
              if (tree_done) begin
                state_d = ST_FINISH;
              end else begin
                node_d = top | NODE_W'(1'b1);
                chunk_last_d = last_chunk(climb_stage);
                g_d = 1'b1;
              end
            end
            NC_REP, NC_RATE1, NC_SPC, NC_INFO_LEAF: begin
              state_d = ST_WAIT_SEL;
            end
            default: begin
              state_d = ST_IDLE;
            end
          endcase
        end
      end

      ST_WAIT_SEL: begin
        if (sel_done_i) begin
          if (tree_done) begin
            state_d = ST_FINISH;
          end else begin
            state_d = ST_STEP;
            node_d = top | NODE_W'(1'b1);
            chunk_last_d = last_chunk(climb_stage);
            g_d = 1'b1;
          end
        end
      end

      ST_FINISH: begin
        if (pipes_idle_i) begin
          state_d = ST_IDLE;
          done_d  = 1'b1;
        end
      end

      default: begin
        state_d = ST_IDLE;
      end
    endcase

    if (state_q == ST_STEP && hold_q == '0 && (class_q == NC_RATE0 || class_q == NC_REP)) begin
      hold_d = sum_cycles(stage_q, class_q == NC_REP) - HOLD_W'(1'b1);
    end

    if (abort_i) begin
      state_d = ST_IDLE;
      done_d = 1'b0;
      rate0_upd_o = 1'b0;
      hold_d = '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= ST_IDLE;
      node_q <= NODE_W'(2);
      stage_q <= '0;
      n_log2_q <= STAGE_W'(LOG_MAX_N);
      chunk_q <= '0;
      chunk_last_q <= '0;
      g_q <= 1'b0;
      class_q <= NC_SPLIT;
      done_q <= 1'b0;
      hold_q <= '0;
    end else begin
      state_q <= state_d;
      node_q <= node_d;
      stage_q <= stage_d;
      n_log2_q <= n_log2_d;
      chunk_q <= chunk_d;
      chunk_last_q <= chunk_last_d;
      g_q <= g_d;
      class_q <= class_d;
      done_q <= done_d;
      hold_q <= hold_d;
    end
  end

  assign busy_o = (state_q != ST_IDLE);
  assign done_o = done_q;
  assign step_valid_o = (state_q == ST_STEP) && hold_q == '0 && !abort_i;
  assign step_g_o = g_q;
  assign step_root_o = (stage_q + STAGE_W'(1'b1) == n_log2_q);
  assign step_stage_o = stage_q;
  assign step_chunk_o = chunk_q;
  assign step_first_o = (chunk_q == '0);
  assign step_last_o = (chunk_q == chunk_last_q);
  assign step_class_o = class_q;
  assign wait_sel_o = (state_q == ST_WAIT_SEL);

  // stage and chunk of the next step
  always_comb begin
    walk_stage = stage_q;
    walk_chunk = chunk_q;
    if (state_q == ST_STEP && hold_q == '0) begin
      if (chunk_q != chunk_last_q) begin
        walk_chunk = chunk_q + CHUNK_W'(1'b1);
      end else begin
        walk_chunk = '0;
        if (class_q == NC_SPLIT) begin
          walk_stage = stage_q - STAGE_W'(1'b1);
        end else if (class_q == NC_RATE0 && !tree_done) begin
          walk_stage = climb_stage;
        end
      end
    end
  end

  // The path slices register the next step as their own copies. A start or a landing
  // selection only picks among values formed from registers, which keeps the paths from
  // start_i and sel_done_i to these outputs short.
  always_comb begin
    stage_d  = walk_stage;
    chunk_d  = walk_chunk;
    n_log2_d = n_log2_q;
    if (start_now) begin
      stage_d  = n_log2_i - STAGE_W'(1'b1);
      chunk_d  = '0;
      n_log2_d = n_log2_i;
    end else if (climb_now) begin
      stage_d = climb_stage;
      chunk_d = '0;
    end
  end

  assign walk_root = (walk_stage == n_log2_q - STAGE_W'(1'b1));
  assign climb_root = (climb_stage == n_log2_q - STAGE_W'(1'b1));
  assign next_root_o = start_now || (climb_now && climb_root) || (!climb_now && walk_root);

  assign next_stage_o = stage_d;
  assign next_chunk_o = chunk_d;

  `UMT_ASSERT(start_when_idle, start_i |-> state_q == ST_IDLE)
  `UMT_ASSERT(root_is_split, start_i |-> node_class_i[1] == NC_SPLIT)
  `UMT_ASSERT(n_in_range,
              start_i |-> n_log2_i >= STAGE_W'(LOG_MAX_N - 2) && n_log2_i <= STAGE_W'(LOG_MAX_N))
  `UMT_ASSERT(class_matches_node, state_q != ST_IDLE |-> class_q == node_class_i[node_q])
  `UMT_ASSERT(sel_done_only_waiting, sel_done_i |-> state_q == ST_WAIT_SEL)
  `UMT_ASSERT(split_has_children,
              state_q == ST_STEP && step_last_o && class_q == NC_SPLIT |-> stage_q != '0)
  `UMT_ASSERT(
      class_known,
      state_q == ST_STEP |-> class_q inside {NC_SPLIT, NC_RATE0, NC_REP, NC_RATE1, NC_SPC, NC_INFO_LEAF})
  `UMT_ASSERT(leaf_at_stage0, state_q == ST_STEP && class_q == NC_INFO_LEAF |-> stage_q == '0)
  `UMT_ASSERT(
      fast_node_size,
      state_q == ST_STEP && class_q inside {NC_RATE1, NC_SPC} |-> stage_q != '0 && stage_q <= FAST_MAX_STAGE)
  `UMT_ASSERT(done_pulse, done_q |=> !done_q)

endmodule
