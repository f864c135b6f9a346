module umt_codecfg
  import umt_pkg::*;
  import umt_tables_pkg::*;
(
    input  logic                       clk_i,
    input  logic                       rst_ni,
    input  logic                       start_i,
    input  logic                       abort_i,
    input  al_e                        al_i,
    input  logic        [     A_W-1:0] dci_size_i,
    output logic                       busy_o,
    output logic                       done_o,
    output logic        [         3:0] n_log2_o,
    output rm_mode_e                   mode_o,
    output logic        [     K_W-1:0] k_o,
    output logic        [     E_W-1:0] e_o,
    output logic        [   MAX_N-1:0] frozen_o,
    output node_class_e [NODE_IDS-1:0] node_class_o
);
  `include "umt_assert.svh"

  localparam int unsigned LANES = REL_ROW;
  localparam int unsigned LANE_W = $clog2(LANES);
  localparam int unsigned MAX_ROWS = MAX_N / LANES;
  localparam int unsigned ROW_W = $clog2(MAX_ROWS);
  localparam int unsigned WALK_W = ROW_W + 1;
  localparam int unsigned USABLE_W = LANE_W + 1;
  localparam int unsigned LIMIT_W = N_IDX_W + 1;
  localparam int unsigned LOG_W = 4;
  localparam int unsigned SUB_W = 5;
  localparam int unsigned MIN_LOG_N = SUB_W;
  localparam int unsigned LOG_E_AL1 = $clog2(LLRS_PER_CCE);
  localparam int unsigned LOG_N_128 = 7;
  localparam int unsigned LOG_N_256 = 8;
  localparam int unsigned LOG_MAX_R1 = $clog2(NODE_MAX_R1);
  localparam int unsigned LOG_MIN_SPC = $clog2(NODE_MIN_SPC);
  localparam int unsigned LOG_MAX_SPC = $clog2(NODE_MAX_SPC);
  localparam int unsigned GROUP = 4;
  localparam int unsigned GROUPS = LANES / GROUP;
  localparam int unsigned PIPE_STAGES = 4;
  localparam int unsigned DRAIN_W = $clog2(PIPE_STAGES + 1);
  localparam int unsigned SETTLE_W = $clog2(LOG_MAX_N + 1);
  localparam int unsigned MIN_A_PAD = 12;
  localparam int unsigned LOG_BITS_PER_K = 3;

  typedef enum logic [2:0] {
    ST_IDLE,
    ST_SIZE,
    ST_CODE,
    ST_MODE,
    ST_WALK,
    ST_DRAIN,
    ST_CLASS
  } state_e;

  // pure frozen patterns of a subtree, before size limits
  typedef struct packed {
    logic rate0;
    logic rep;
    logic rate1;
    logic spc;
  } attr_t;

  state_e state_q, state_d;
  al_e al_q;
  logic [A_W-1:0] a_q;
  logic [K_W-1:0] k_q, k_d;
  logic [E_W-1:0] e_q, e_d;
  logic [LOG_W-1:0] n_log2_q, n_log2_d;
  rm_mode_e mode_q, mode_d;
  logic [LIMIT_W-1:0] limit_q, limit_d;
  logic [LIMIT_W-1:0] prefreeze_q, prefreeze_d;
  logic [WALK_W-1:0] walk_q, walk_d;
  logic [DRAIN_W-1:0] drain_q, drain_d;
  logic [SETTLE_W-1:0] settle_q, settle_d;
  logic done_q, done_d;

  logic [  ROW_W:0] rows;
  logic [LOG_W-1:0] sub_shift;

  assign rows = (ROW_W + 1)'(1'b1) << (n_log2_q - LOG_W'(LANE_W));
  assign sub_shift = n_log2_q - LOG_W'(SUB_W);

  function automatic logic [LOG_W-1:0] ceil_log2_k(logic [K_W-1:0] value);
    logic [  K_W-1:0] below;
    logic [LOG_W-1:0] result;
    below  = value - K_W'(1'b1);
    result = '0;
    for (int unsigned bit_index = 0; bit_index < K_W; bit_index++) begin
      if (below[bit_index]) result = LOG_W'(bit_index + 1'b1);
    end
    return result;
  endfunction

  // code size, mode and the excluded ranges
  logic [K_W-1:0] k_next;
  logic [LOG_W-1:0] n1, n2, n_pick;
  logic [LIMIT_W:0] code_n;
  logic [E_W+3:0] sixteen_k, seven_e;
  logic [E_W+1:0] four_e, three_n;

  // the lower n1 of the size rule never applies, because E / 2^ceil(log2 E) is 27/32 at every AL
  assign k_next = (a_q < A_W'(MIN_A_PAD)) ? K_W'(MIN_A_PAD + CRC_W) : a_q + K_W'(CRC_W);
  assign n1 = LOG_W'(LOG_E_AL1) + LOG_W'(al_q);
  assign n2 = ceil_log2_k(k_q) + LOG_W'(LOG_BITS_PER_K);
  always_comb begin
    n_pick = n1;
    if (n2 < n_pick) n_pick = n2;
    if (n_pick > LOG_W'(LOG_MAX_N)) n_pick = LOG_W'(LOG_MAX_N);
    if (n_pick < LOG_W'(MIN_LOG_N)) n_pick = LOG_W'(MIN_LOG_N);
  end

  assign code_n = (LIMIT_W + 1)'(1'b1) << n_log2_q;
  assign sixteen_k = (E_W + 4)'(k_q) << 4;
  assign seven_e = ((E_W + 4)'(e_q) << 3) - (E_W + 4)'(e_q);
  assign four_e = (E_W + 2)'(e_q) << 2;
  assign three_n = (E_W + 2)'(code_n) + ((E_W + 2)'(code_n) << 1);

  // reliability rom rows for the walk
  logic pass2;
  logic [ROW_W-1:0] read_row;
  logic [REL_ROW*N_IDX_W-1:0] seq_row, rank_row;

  assign pass2 = (walk_q >= rows);
  assign read_row = pass2 ? ROW_W'(walk_q - rows) : ROW_W'(rows - walk_q - 1'b1);

  always_comb begin
    case (n_log2_q)
      LOG_W'(LOG_N_128): begin
        seq_row  = rel_seq_128(read_row[2:0]);
        rank_row = rel_rank_128(read_row[2:0]);
      end
      LOG_W'(LOG_N_256): begin
        seq_row  = rel_seq_256(read_row[3:0]);
        rank_row = rel_rank_256(read_row[3:0]);
      end
      default: begin
        seq_row  = rel_seq_512(read_row);
        rank_row = rel_rank_512(read_row);
      end
    endcase
  end

  // stage r, positions and ranks of one row
  logic r_valid_q, r_pass2_q;
  logic [ROW_W-1:0] r_row_q;
  logic [LANES-1:0][N_IDX_W-1:0] r_pos_q, r_rank_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      r_valid_q <= 1'b0;
      r_pass2_q <= 1'b0;
      r_row_q   <= '0;
    end else begin
      r_valid_q <= (state_q == ST_WALK) && !abort_i;
      r_pass2_q <= pass2;
      r_row_q   <= read_row;
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      if (pass2) begin
        r_pos_q[lane]  <= {read_row, LANE_W'(lane)};
        r_rank_q[lane] <= rank_row[lane*N_IDX_W+:N_IDX_W];
      end else begin
        r_pos_q[lane]  <= seq_row[lane*N_IDX_W+:N_IDX_W];
        r_rank_q[lane] <= {read_row, LANE_W'(lane)};
      end
    end
  end

  // stage x, rate-matching exclusion
  function automatic logic excluded(logic [N_IDX_W-1:0] pos, logic [LOG_W-1:0] shift,
                                    rm_mode_e mode, logic [LIMIT_W-1:0] limit,
                                    logic [LIMIT_W-1:0] prefreeze);
    logic [N_IDX_W-1:0] offset_mask;
    logic [  SUB_W-1:0] sub_block;
    logic [N_IDX_W-1:0] buffer_index;
    offset_mask = ~(N_IDX_W'('1) << shift);
    sub_block = SUB_W'(pos >> shift);
    buffer_index = (N_IDX_W'(subblock_inverse(sub_block)) << shift) | (pos & offset_mask);
    case (mode)
      RM_PUNCTURING: return (LIMIT_W'(buffer_index) < limit) || (LIMIT_W'(pos) < prefreeze);
      RM_SHORTENING: return LIMIT_W'(buffer_index) >= limit;
      RM_REPETITION: return 1'b0;
      default: return 1'b0;
    endcase
  endfunction

  logic x_valid_q, x_pass2_q;
  logic [ROW_W-1:0] x_row_q;
  logic [LANES-1:0] x_usable_q;
  logic [LANES-1:0][N_IDX_W-1:0] x_rank_q;
  logic [LANES-1:0][USABLE_W-1:0] x_local_q;
  logic [GROUPS-1:0][USABLE_W-1:0] x_group_q;
  logic [LANES-1:0] usable;
  logic [LANES-1:0][USABLE_W-1:0] local_suffix;
  logic [GROUPS-1:0][USABLE_W-1:0] group_sum;

  always_comb begin
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      usable[lane] = !excluded(r_pos_q[lane], sub_shift, mode_q, limit_q, prefreeze_q);
    end
    for (int unsigned group = 0; group < GROUPS; group++) begin
      group_sum[group] = '0;
      for (int unsigned step = 0; step < GROUP; step++) begin
        group_sum[group] = group_sum[group] + {{(USABLE_W - 1) {1'b0}}, usable[group*GROUP+GROUP-1-step]};
        local_suffix[group*GROUP+GROUP-1-step] = group_sum[group];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      x_valid_q <= 1'b0;
      x_pass2_q <= 1'b0;
      x_row_q   <= '0;
    end else begin
      x_valid_q <= r_valid_q && !abort_i;
      x_pass2_q <= r_pass2_q;
      x_row_q   <= r_row_q;
    end
  end

  always_ff @(posedge clk_i) begin
    x_usable_q <= usable;
    x_rank_q   <= r_rank_q;
    x_local_q  <= local_suffix;
    x_group_q  <= group_sum;
  end

  // stage s, usable count from each lane up to the most reliable one
  logic s_valid_q, s_pass2_q;
  logic [ROW_W-1:0] s_row_q;
  logic [LANES-1:0] s_usable_q;
  logic [LANES-1:0][N_IDX_W-1:0] s_rank_q;
  logic [LANES-1:0][USABLE_W-1:0] s_suffix_q;
  logic [LANES-1:0][USABLE_W-1:0] suffix;
  logic [GROUPS-1:0][USABLE_W-1:0] group_above;

  always_comb begin
    group_above[GROUPS-1] = '0;
    for (int unsigned step = 1; step < GROUPS; step++) begin
      group_above[GROUPS-1-step] = group_above[GROUPS-step] + x_group_q[GROUPS-step];
    end
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      suffix[lane] = x_local_q[lane] + group_above[lane/GROUP];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s_valid_q <= 1'b0;
      s_pass2_q <= 1'b0;
      s_row_q   <= '0;
    end else begin
      s_valid_q <= x_valid_q && !abort_i;
      s_pass2_q <= x_pass2_q;
      s_row_q   <= x_row_q;
    end
  end

  always_ff @(posedge clk_i) begin
    s_usable_q <= x_usable_q;
    s_rank_q   <= x_rank_q;
    s_suffix_q <= suffix;
  end

  // stage c, rank threshold in pass 1 and frozen bits in pass 2
  logic [K_W-1:0] need_q, need_d;
  logic found_q, found_d;
  logic [N_IDX_W-1:0] threshold_q, threshold_d;
  logic [MAX_N-1:0] frozen_q, frozen_d;
  logic [USABLE_W-1:0] row_count;
  logic [LANE_W-1:0] hit_lane;
  logic [LANES-1:0] info;

  assign row_count = s_suffix_q[0];

  always_comb begin
    hit_lane = '0;
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      if (s_usable_q[lane] && (K_W'(s_suffix_q[lane]) == need_q)) hit_lane |= LANE_W'(lane);
    end
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      info[lane] = s_usable_q[lane] && (s_rank_q[lane] >= threshold_q);
    end
  end

  always_comb begin
    need_d = need_q;
    found_d = found_q;
    threshold_d = threshold_q;
    frozen_d = frozen_q;

    if (start_i && !abort_i) begin
      found_d = 1'b0;
      threshold_d = '0;
      frozen_d = '1;
    end else if (state_q == ST_MODE) begin
      need_d = k_q;
    end else if (s_valid_q && !s_pass2_q && !found_q) begin
      if (need_q <= K_W'(row_count)) begin
        found_d = 1'b1;
        threshold_d = {s_row_q, hit_lane};
      end else begin
        need_d = need_q - K_W'(row_count);
      end
    end else if (s_valid_q && s_pass2_q) begin
      frozen_d[s_row_q*LANES+:LANES] = ~info;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      need_q      <= '0;
      found_q     <= 1'b0;
      threshold_q <= '0;
      frozen_q    <= '1;
    end else begin
      need_q      <= need_d;
      found_q     <= found_d;
      threshold_q <= threshold_d;
      frozen_q    <= frozen_d;
    end
  end

  // node attributes, settled bottom-up one level per cycle
  function automatic attr_t leaf_attr(logic frozen);
    return '{rate0: frozen, rep: !frozen, rate1: !frozen, spc: frozen};
  endfunction

  function automatic node_class_e classify(attr_t attr, logic leaf, logic [LOG_W-1:0] size_log2);
    if (leaf) return attr.rate0 ? NC_RATE0 : NC_INFO_LEAF;
    if (attr.rate0) return NC_RATE0;
    if (attr.rep) return NC_REP;
    if (attr.rate1 && (size_log2 <= LOG_W'(LOG_MAX_R1))) return NC_RATE1;
    if (attr.spc && (size_log2 >= LOG_W'(LOG_MIN_SPC)) && (size_log2 <= LOG_W'(LOG_MAX_SPC))) begin
      return NC_SPC;
    end
    return NC_SPLIT;
  endfunction

  attr_t [MAX_N-1:1] attr_q;
  logic settle_en;

  assign settle_en = (state_q == ST_CLASS);

  // the tree is only evaluated while it settles, to keep simulation fast
  for (genvar depth = 0; depth < LOG_MAX_N; depth++) begin : g_attr_depth
    localparam logic [LOG_W-1:0] Depth = LOG_W'(unsigned'(depth));
    for (genvar pos = 0; pos < (1 << depth); pos++) begin : g_attr_node
      localparam int unsigned Node = (1 << depth) + pos;
      attr_t next;

      if (depth == LOG_MAX_N - 1) begin : g_leaf_children
        always_comb begin
          next = '0;
          if (settle_en && n_log2_q == Depth) begin
            next = leaf_attr(frozen_q[pos]);
          end else if (settle_en) begin
            next.rate0 = frozen_q[2*pos] && frozen_q[2*pos+1];
            next.rep   = frozen_q[2*pos] && !frozen_q[2*pos+1];
            next.rate1 = !frozen_q[2*pos] && !frozen_q[2*pos+1];
            next.spc   = frozen_q[2*pos] && !frozen_q[2*pos+1];
          end
        end
      end else begin : g_node_children
        always_comb begin
          next = '0;
          if (settle_en && n_log2_q == Depth) begin
            next = leaf_attr(frozen_q[pos]);
          end else if (settle_en) begin
            next.rate0 = attr_q[2*Node].rate0 && attr_q[2*Node+1].rate0;
            next.rep   = attr_q[2*Node].rate0 && attr_q[2*Node+1].rep;
            next.rate1 = attr_q[2*Node].rate1 && attr_q[2*Node+1].rate1;
            next.spc   = attr_q[2*Node].spc && attr_q[2*Node+1].rate1;
          end
        end
      end

      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          attr_q[Node] <= '0;
        end else if (settle_en) begin
          attr_q[Node] <= next;
        end
      end
    end
  end

  // node classes, heap-indexed for the job's N
  assign node_class_o[0] = NC_RATE0;

  for (genvar depth = 0; depth <= LOG_MAX_N; depth++) begin : g_class_depth
    localparam logic [LOG_W-1:0] Depth = LOG_W'(unsigned'(depth));
    logic present, leaf;
    logic [LOG_W-1:0] size_log2;

    if (depth == 0) begin : g_root
      assign present = 1'b1;
    end else begin : g_below_root
      assign present = (Depth <= n_log2_q);
    end
    assign leaf      = (Depth == n_log2_q);
    assign size_log2 = n_log2_q - Depth;

    for (genvar pos = 0; pos < (1 << depth); pos++) begin : g_class_node
      localparam int unsigned Node = (1 << depth) + pos;
      attr_t attr;

      if (depth == LOG_MAX_N) begin : g_leaf_row
        assign attr = leaf_attr(frozen_q[pos]);
      end else begin : g_inner_row
        assign attr = attr_q[Node];
      end

      assign node_class_o[Node] = present ? classify(attr, leaf, size_log2) : NC_RATE0;
    end
  end

  // sequencing
  always_comb begin
    state_d = state_q;
    k_d = k_q;
    e_d = e_q;
    n_log2_d = n_log2_q;
    mode_d = mode_q;
    limit_d = limit_q;
    prefreeze_d = prefreeze_q;
    walk_d = walk_q;
    drain_d = drain_q;
    settle_d = settle_q;
    done_d = 1'b0;

    case (state_q)
      ST_IDLE: ;
      ST_SIZE: begin
        k_d = k_next;
        e_d = al_e_bits(al_q);
        state_d = ST_CODE;
      end
      ST_CODE: begin
        n_log2_d = n_pick;
        state_d  = ST_MODE;
      end
      ST_MODE: begin
        state_d = ST_WALK;
        walk_d = '0;
        prefreeze_d = '0;
        if ((LIMIT_W + 1)'(e_q) >= code_n) begin
          mode_d  = RM_REPETITION;
          limit_d = '0;
        end else if (sixteen_k <= seven_e) begin
          mode_d  = RM_PUNCTURING;
          limit_d = LIMIT_W'(code_n - (LIMIT_W + 1)'(e_q));
          if (four_e >= three_n) begin
            prefreeze_d = LIMIT_W'((code_n >> 1) + (code_n >> 2) - (LIMIT_W + 1)'(e_q >> 1));
          end else begin
            prefreeze_d = LIMIT_W'((code_n >> 1) + (code_n >> 4) - (LIMIT_W + 1)'(e_q >> 2));
          end
        end else begin
          mode_d  = RM_SHORTENING;
          limit_d = LIMIT_W'(e_q);
        end
      end
      ST_WALK: begin
        walk_d = walk_q + 1'b1;
        if (walk_q == (rows << 1) - 1'b1) begin
          state_d = ST_DRAIN;
          drain_d = '0;
        end
      end
      ST_DRAIN: begin
        drain_d = drain_q + 1'b1;
        if (drain_q == DRAIN_W'(PIPE_STAGES - 1)) begin
          state_d  = ST_CLASS;
          settle_d = '0;
        end
      end
      ST_CLASS: begin
        settle_d = settle_q + 1'b1;
        if (settle_q == SETTLE_W'(LOG_MAX_N - 1)) begin
          state_d = ST_IDLE;
          done_d  = 1'b1;
        end
      end
      default: ;
    endcase

    if (abort_i) begin
      state_d = ST_IDLE;
      done_d  = 1'b0;
    end else if (start_i) begin
      state_d = ST_SIZE;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q     <= ST_IDLE;
      al_q        <= AL1;
      a_q         <= '0;
      k_q         <= '0;
      e_q         <= '0;
      n_log2_q    <= LOG_W'(LOG_MAX_N);
      mode_q      <= RM_REPETITION;
      limit_q     <= '0;
      prefreeze_q <= '0;
      walk_q      <= '0;
      drain_q     <= '0;
      settle_q    <= '0;
      done_q      <= 1'b0;
    end else begin
      state_q     <= state_d;
      k_q         <= k_d;
      e_q         <= e_d;
      n_log2_q    <= n_log2_d;
      mode_q      <= mode_d;
      limit_q     <= limit_d;
      prefreeze_q <= prefreeze_d;
      walk_q      <= walk_d;
      drain_q     <= drain_d;
      settle_q    <= settle_d;
      done_q      <= done_d;
      if (start_i && !abort_i) begin
        al_q <= al_i;
        a_q  <= dci_size_i;
      end
    end
  end

  assign busy_o = (state_q != ST_IDLE);
  assign done_o = done_q;
  assign n_log2_o = n_log2_q;
  assign mode_o = mode_q;
  assign k_o = k_q;
  assign e_o = e_q;
  assign frozen_o = frozen_q;

  function automatic bit subblock_inverse_ok();
    for (int unsigned index = 0; index < NUM_SUBBLOCKS; index++) begin
      if (subblock_inverse(subblock_pattern(SUB_W'(index))) != SUB_W'(index)) return 1'b0;
    end
    return 1'b1;
  endfunction

  `UMT_ASSERT_INIT(a_subblock_inverse, subblock_inverse_ok())
  `UMT_ASSERT(a_no_start_while_busy, start_i |-> !busy_o)
  `UMT_ASSERT(a_al_in_range, start_i |-> (al_i <= AL16))
  `UMT_ASSERT(a_size_in_range,
              start_i |-> (dci_size_i >= A_W'(MIN_A)) && (dci_size_i <= A_W'(MAX_A)))
  `UMT_ASSERT(a_code_size_in_rom, (state_q == ST_MODE) |-> (n_log2_q >= LOG_W'(LOG_N_128)))
  `UMT_ASSERT(a_k_fits, (state_q == ST_CLASS) |-> found_q)
  `UMT_ASSERT(a_done_pulse, done_o |=> !done_o)
  `UMT_ASSERT_KNOWN(a_done_known, done_o)
  `UMT_ASSERT_KNOWN(a_abort_known, abort_i)
  `UMT_ASSERT(a_idle_after_abort, abort_i |=> !busy_o && !done_o && !s_valid_q)
  `UMT_ASSERT_KNOWN(a_frozen_known, done_o ? frozen_o : '0)

endmodule
