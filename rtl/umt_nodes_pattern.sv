module umt_nodes_pattern
  import umt_pkg::*;
(
    input  logic                                        clk_i,
    input  logic                                        rst_ni,
    input  logic                                        valid_i,
    input  logic     [            4:0]                  stage_valid_i,
    input  logic                                        spc_i,
    input  logic     [            2:0]                  size_log2_i,
    input  int_llr_t [NODE_MAX_R1-1:0]                  llr_i,
    output logic     [  LIST_SIZE-1:0]                  prop_valid_o,
    output pm_t      [  LIST_SIZE-1:0]                  penalty_o,
    output logic     [  LIST_SIZE-1:0][NODE_MAX_R1-1:0] beta_o
);
  `include "umt_assert.svh"

  localparam int unsigned MAG_W = INT_LLR_W - 1;
  localparam int unsigned POS_W = $clog2(NODE_MAX_R1);
  localparam int unsigned ORDER_W = POS_W + 1;
  localparam int unsigned FLIP_POSITIONS = 8;
  localparam int unsigned FLIP_W = $clog2(FLIP_POSITIONS);
  localparam int unsigned PATTERNS = NUM_FLIP_PATTERNS;
  localparam int unsigned PATTERN_ORDER_W = $clog2(PATTERNS + 1);
  localparam int unsigned PEN_W = MAG_W + 2;
  localparam int unsigned UNION_PATTERNS = 26;

  localparam logic [ORDER_W-1:0] ORDER_LIMIT = ORDER_W'(FLIP_POSITIONS);
  localparam logic [PATTERN_ORDER_W-1:0] PATTERN_LIMIT = PATTERN_ORDER_W'(LIST_SIZE);

  typedef logic [MAG_W-1:0] mag_t;
  typedef logic [POS_W-1:0] pos_t;
  typedef logic [PEN_W-1:0] pen_t;
  typedef logic [FLIP_POSITIONS-1:0] flip_t;

  typedef enum logic [1:0] {
    MODE_RATE1 = 2'd0,
    MODE_EVEN  = 2'd1,
    MODE_ODD   = 2'd2
  } mode_e;

  // flip patterns as position masks, bit k-1 for the k-th least reliable position
  localparam flip_t UNION_MASK[UNION_PATTERNS] = '{
      8'h00,
      8'h01,
      8'h02,
      8'h04,
      8'h08,
      8'h10,
      8'h20,
      8'h40,
      8'h80,
      8'h03,
      8'h05,
      8'h09,
      8'h11,
      8'h21,
      8'h41,
      8'h81,
      8'h06,
      8'h0A,
      8'h12,
      8'h0C,
      8'h07,
      8'h0B,
      8'h0D,
      8'h0E,
      8'h13,
      8'h0F
  };

  // tie order of each list, as indices into the union
  localparam int unsigned RATE1_LIST[PATTERNS] = '{0, 1, 2, 3, 4, 5, 6, 7, 9, 10, 11, 16, 20};
  localparam int unsigned EVEN_LIST[PATTERNS] = '{0, 9, 10, 11, 12, 13, 14, 15, 16, 17, 18, 19, 25};
  localparam int unsigned ODD_LIST[PATTERNS] = '{1, 2, 3, 4, 5, 6, 7, 8, 20, 21, 22, 23, 24};

  // highest position a pattern names, which the node size must reach
  function automatic logic [ORDER_W-1:0] reach(flip_t mask);
    logic [ORDER_W-1:0] highest;
    highest = '0;
    for (int unsigned rank = 0; rank < FLIP_POSITIONS; rank++) begin
      if (mask[rank]) highest = ORDER_W'(rank + 1);
    end
    return highest;
  endfunction

  // balanced adder tree, so the count costs five adder levels rather than a chain
  function automatic logic [ORDER_W-1:0] count_ones(logic [NODE_MAX_R1-1:0] bits);
    logic [NODE_MAX_R1-1:0][ORDER_W-1:0] partial;
    for (int unsigned index = 0; index < NODE_MAX_R1; index++) begin
      partial[index] = ORDER_W'(bits[index]);
    end
    for (int unsigned width = NODE_MAX_R1 / 2; width > 0; width = width >> 1) begin
      for (int unsigned index = 0; index < width; index++) begin
        partial[index] = partial[2*index] + partial[2*index+1];
      end
    end
    return partial[0];
  endfunction

  // magnitudes, hard decisions and parity
  //
  // -512 never occurs in a symmetric saturating LLR, and it is clamped to 511 here so that
  // a fault cannot wrap the magnitude to zero.
  logic [NODE_MAX_R1-1:0] in_node;
  mag_t [NODE_MAX_R1-1:0] mag_d, mag_q;
  logic [NODE_MAX_R1-1:0] hard_d, hard_q1;
  logic [ORDER_W-1:0] size;
  mode_e mode_d, mode_q1;
  logic [2:0] size_log2_q1;

  assign size = ORDER_W'(1'b1) << size_log2_i;

  always_comb begin
    in_node = '0;
    hard_d = '0;
    mag_d = '0;
    mode_d = MODE_RATE1;
    if (valid_i) begin
      for (int unsigned position = 0; position < NODE_MAX_R1; position++) begin
        in_node[position] = ORDER_W'(position) < size;
        hard_d[position]  = in_node[position] && llr_i[position][INT_LLR_W-1];
        mag_d[position]   = $unsigned(llr_i[position][MAG_W-1:0]);
        if (llr_i[position][INT_LLR_W-1]) begin
          mag_d[position] = (llr_i[position][MAG_W-1:0] == '0) ? '1 : mag_t'(-llr_i[position]);
        end
      end
      if (spc_i) mode_d = (^hard_d) ? MODE_ODD : MODE_EVEN;
    end
  end

  always_ff @(posedge clk_i) begin
    if (valid_i) begin
      mag_q <= mag_d;
      hard_q1 <= hard_d;
      mode_q1 <= mode_d;
      size_log2_q1 <= size_log2_i;
    end
  end

  // reliability order, ties by position
  logic [NODE_MAX_R1-1:0][NODE_MAX_R1-1:0] below;
  logic [NODE_MAX_R1-1:0] in_node_q1;
  logic [ORDER_W-1:0] size_q1;

  assign size_q1 = ORDER_W'(1'b1) << size_log2_q1;
  logic [NODE_MAX_R1-1:0][ORDER_W-1:0] order_count;
  logic [NODE_MAX_R1-1:0] order_low_d, order_low_q;
  logic [NODE_MAX_R1-1:0][FLIP_W-1:0] order_d, order_q;
  logic [NODE_MAX_R1-1:0] hard_q2;
  mag_t [NODE_MAX_R1-1:0] mag_q2;
  mode_e mode_q2;
  logic [2:0] size_log2_q2;

  always_comb begin
    in_node_q1 = '0;
    below = '0;
    order_count = '0;
    order_low_d = '0;
    order_d = '0;
    if (stage_valid_i[0]) begin
      for (int unsigned position = 0; position < NODE_MAX_R1; position++) begin
        in_node_q1[position] = ORDER_W'(position) < size_q1;
      end

      // one compare per pair, the earlier position wins a tie
      for (int unsigned position = 1; position < NODE_MAX_R1; position++) begin
        for (int unsigned other = 0; other < position; other++) begin
          below[position][other] = mag_q[other] <= mag_q[position];
          below[other][position] = !below[position][other];
        end
      end

      for (int unsigned position = 0; position < NODE_MAX_R1; position++) begin
        order_count[position] = count_ones(below[position] & in_node_q1);
        order_low_d[position] = in_node_q1[position] && (order_count[position] < ORDER_LIMIT);
        order_d[position] = order_count[position][FLIP_W-1:0];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (stage_valid_i[0]) begin
      order_low_q <= order_low_d;
      order_q <= order_d;
      mag_q2 <= mag_q;
      hard_q2 <= hard_q1;
      mode_q2 <= mode_q1;
      size_log2_q2 <= size_log2_q1;
    end
  end

  // k-th least reliable magnitude and position
  mag_t [FLIP_POSITIONS-1:0] least_mag_d, least_mag_q;
  pos_t [FLIP_POSITIONS-1:0] least_pos_d, least_pos_q3, least_pos_q4, least_pos_q5;
  logic [NODE_MAX_R1-1:0] hard_q3, hard_q4, hard_q5;
  mode_e mode_q3, mode_q4, mode_q5;
  logic [2:0] size_log2_q3;

  always_comb begin
    least_mag_d = '0;
    least_pos_d = '0;
    if (stage_valid_i[1]) begin
      for (int unsigned rank = 0; rank < FLIP_POSITIONS; rank++) begin
        for (int unsigned position = 0; position < NODE_MAX_R1; position++) begin
          if (order_low_q[position] && order_q[position] == FLIP_W'(rank)) begin
            least_mag_d[rank] |= mag_q2[position];
            least_pos_d[rank] |= POS_W'(position);
          end
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (stage_valid_i[1]) begin
      least_mag_q <= least_mag_d;
      least_pos_q3 <= least_pos_d;
      hard_q3 <= hard_q2;
      mode_q3 <= mode_q2;
      size_log2_q3 <= size_log2_q2;
    end
  end

  // pattern penalties
  pen_t [UNION_PATTERNS-1:0] union_penalty;
  pen_t [PATTERNS-1:0] pattern_penalty_d, pattern_penalty_q;
  logic [PATTERNS-1:0] pattern_fits_d, pattern_fits_q;
  logic [ORDER_W-1:0] size_q3;

  assign size_q3 = ORDER_W'(1'b1) << size_log2_q3;

  always_comb begin
    union_penalty = '0;
    pattern_penalty_d = '0;
    pattern_fits_d = '0;
    if (stage_valid_i[2]) begin
      for (int unsigned pattern = 0; pattern < UNION_PATTERNS; pattern++) begin
        union_penalty[pattern] = '0;
        for (int unsigned rank = 0; rank < FLIP_POSITIONS; rank++) begin
          if (UNION_MASK[pattern][rank]) begin
            union_penalty[pattern] += pen_t'(least_mag_q[rank]);
          end
        end
      end

      for (int unsigned pattern = 0; pattern < PATTERNS; pattern++) begin
        if (mode_q3 == MODE_EVEN) begin
          pattern_penalty_d[pattern] = union_penalty[EVEN_LIST[pattern]];
          pattern_fits_d[pattern] = reach(UNION_MASK[EVEN_LIST[pattern]]) <= size_q3;
        end else if (mode_q3 == MODE_ODD) begin
          pattern_penalty_d[pattern] = union_penalty[ODD_LIST[pattern]];
          pattern_fits_d[pattern] = reach(UNION_MASK[ODD_LIST[pattern]]) <= size_q3;
        end else begin
          pattern_penalty_d[pattern] = union_penalty[RATE1_LIST[pattern]];
          pattern_fits_d[pattern] = reach(UNION_MASK[RATE1_LIST[pattern]]) <= size_q3;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (stage_valid_i[2]) begin
      pattern_penalty_q <= pattern_penalty_d;
      pattern_fits_q <= pattern_fits_d;
      least_pos_q4 <= least_pos_q3;
      hard_q4 <= hard_q3;
      mode_q4 <= mode_q3;
    end
  end

  // pattern order by (penalty, list place)
  logic [PATTERNS-1:0][PATTERNS-1:0] cheaper;
  logic [PATTERNS-1:0][PATTERN_ORDER_W-1:0] pattern_count;
  logic [PATTERNS-1:0] pattern_kept_d, pattern_kept_q;
  logic [PATTERNS-1:0][FLIP_W-1:0] pattern_rank_d, pattern_rank_q;
  pen_t [PATTERNS-1:0] pattern_penalty_q5;

  always_comb begin
    cheaper = '0;
    pattern_count = '0;
    pattern_kept_d = '0;
    pattern_rank_d = '0;
    if (stage_valid_i[3]) begin
      // one compare per pair, the earlier list place wins a tie
      for (int unsigned pattern = 1; pattern < PATTERNS; pattern++) begin
        for (int unsigned other = 0; other < pattern; other++) begin
          cheaper[pattern][other] = pattern_penalty_q[other] <= pattern_penalty_q[pattern];
          cheaper[other][pattern] = !cheaper[pattern][other];
        end
      end

      for (int unsigned pattern = 0; pattern < PATTERNS; pattern++) begin
        pattern_count[pattern] =
            PATTERN_ORDER_W'(count_ones(NODE_MAX_R1'(cheaper[pattern] & pattern_fits_q)));
        pattern_kept_d[pattern] =
            pattern_fits_q[pattern] && (pattern_count[pattern] < PATTERN_LIMIT);
        pattern_rank_d[pattern] = pattern_count[pattern][FLIP_W-1:0];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (stage_valid_i[3]) begin
      pattern_kept_q <= pattern_kept_d;
      pattern_rank_q <= pattern_rank_d;
      pattern_penalty_q5 <= pattern_penalty_q;
      least_pos_q5 <= least_pos_q4;
      hard_q5 <= hard_q4;
      mode_q5 <= mode_q4;
    end
  end

  // proposals and their codewords
  logic [LIST_SIZE-1:0] prop_valid_d;
  pm_t [LIST_SIZE-1:0] penalty_d;
  flip_t [LIST_SIZE-1:0] prop_flip;
  flip_t [PATTERNS-1:0] pattern_flip;
  logic [FLIP_POSITIONS-1:0][NODE_MAX_R1-1:0] least_onehot;
  logic [LIST_SIZE-1:0][NODE_MAX_R1-1:0] beta_d;

  always_comb begin
    pattern_flip = '0;
    least_onehot = '0;
    prop_valid_d = '0;
    penalty_d = '0;
    prop_flip = '0;
    beta_d = '0;
    if (stage_valid_i[4]) begin
      for (int unsigned pattern = 0; pattern < PATTERNS; pattern++) begin
        if (mode_q5 == MODE_EVEN) begin
          pattern_flip[pattern] = UNION_MASK[EVEN_LIST[pattern]];
        end else if (mode_q5 == MODE_ODD) begin
          pattern_flip[pattern] = UNION_MASK[ODD_LIST[pattern]];
        end else begin
          pattern_flip[pattern] = UNION_MASK[RATE1_LIST[pattern]];
        end
      end

      for (int unsigned rank = 0; rank < FLIP_POSITIONS; rank++) begin
        least_onehot[rank] = NODE_MAX_R1'(1) << least_pos_q5[rank];
      end

      for (int unsigned proposal = 0; proposal < LIST_SIZE; proposal++) begin
        prop_valid_d[proposal] = 1'b0;
        penalty_d[proposal] = '0;
        prop_flip[proposal] = '0;
        for (int unsigned pattern = 0; pattern < PATTERNS; pattern++) begin
          if (pattern_kept_q[pattern] && pattern_rank_q[pattern] == FLIP_W'(proposal)) begin
            prop_valid_d[proposal] = 1'b1;
            penalty_d[proposal] |= pm_t'(pattern_penalty_q5[pattern]);
            prop_flip[proposal] |= pattern_flip[pattern];
          end
        end

        beta_d[proposal] = hard_q5;
        for (int unsigned rank = 0; rank < FLIP_POSITIONS; rank++) begin
          if (prop_flip[proposal][rank]) begin
            beta_d[proposal] ^= least_onehot[rank];
          end
        end
        if (!prop_valid_d[proposal]) beta_d[proposal] = '0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (stage_valid_i[4]) begin
      prop_valid_o <= prop_valid_d;
      penalty_o <= penalty_d;
      beta_o <= beta_d;
    end
  end

  // input range
  logic llr_overflow;

  always_comb begin
    llr_overflow = 1'b0;
    if (valid_i) begin
      for (int unsigned position = 0; position < NODE_MAX_R1; position++) begin
        if (in_node[position] && llr_i[position] == int_llr_t'(-(INT_LLR_MAX + 1))) begin
          llr_overflow = 1'b1;
        end
      end
    end
  end

  `UMT_ASSERT(llr_in_range, valid_i |-> !llr_overflow)

endmodule
