module umt_nodes_pattern
  import umt_pkg::*;
(
    input  logic                                        clk_i,
    input  logic                                        rst_ni,
    input  logic                                        abort_i,
    input  logic                                        valid_i,
    input  logic                                        last_i,
    input  logic     [     PATH_W-1:0]                  path_i,
    input  logic                                        spc_i,
    input  logic     [            2:0]                  size_log2_i,
    input  int_llr_t [NODE_MAX_R1-1:0]                  llr_i,
    output logic                                        valid_o,
    output logic                                        last_o,
    output logic     [     PATH_W-1:0]                  path_o,
    output logic     [  LIST_SIZE-1:0]                  prop_valid_o,
    output pm_t      [  LIST_SIZE-1:0]                  penalty_o,
    output logic     [  LIST_SIZE-1:0][NODE_MAX_R1-1:0] beta_o
);
  `include "umt_assert.svh"

  localparam int unsigned MAG_W = INT_LLR_W - 1;
  localparam int unsigned POS_W = $clog2(NODE_MAX_R1);
  localparam int unsigned KEY_W = MAG_W + POS_W;
  localparam int unsigned ORDER_W = POS_W + 1;
  localparam int unsigned FLIP_POSITIONS = 8;
  localparam int unsigned FLIP_W = $clog2(FLIP_POSITIONS);
  localparam int unsigned PATTERNS = NUM_FLIP_PATTERNS;
  localparam int unsigned PATTERN_ORDER_W = $clog2(PATTERNS + 1);
  localparam int unsigned PEN_W = MAG_W + 2;
  localparam int unsigned UNION_PATTERNS = 26;

  localparam logic [PATTERN_ORDER_W-1:0] PATTERN_LIMIT = PATTERN_ORDER_W'(LIST_SIZE);

  typedef logic [MAG_W-1:0] mag_t;
  typedef logic [POS_W-1:0] pos_t;
  typedef logic [KEY_W-1:0] key_t;
  typedef logic [PEN_W-1:0] pen_t;
  typedef logic [FLIP_POSITIONS-1:0] flip_t;

  typedef enum logic [1:0] {
    MODE_RATE1 = 2'd0,
    MODE_EVEN  = 2'd1,
    MODE_ODD   = 2'd2
  } mode_e;

  typedef struct packed {
    logic [NODE_MAX_R1-1:0] hard;
    mode_e mode;
    logic [2:0] size_log2;
    logic [PATH_W-1:0] path;
    logic last;
  } side_t;

  typedef struct packed {
    logic [NODE_MAX_R1-1:0] hard;
    mode_e mode;
    logic [PATH_W-1:0] path;
    logic last;
  } tail_t;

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

  function automatic flip_t pattern_mask(mode_e mode, logic [PATTERN_ORDER_W-1:0] pattern);
    if (mode == MODE_EVEN) return UNION_MASK[EVEN_LIST[pattern]];
    if (mode == MODE_ODD) return UNION_MASK[ODD_LIST[pattern]];
    return UNION_MASK[RATE1_LIST[pattern]];
  endfunction

  // keys and hard decisions of one path
  //
  // Positions beyond the node take the largest magnitude, so they sort after every
  // position of the node and only patterns that do not fit can name them. -512 never
  // occurs in a symmetric saturating LLR, and it is clamped to 511 so that a fault cannot
  // wrap the magnitude to zero.
  logic [ORDER_W-1:0] size;
  logic [NODE_MAX_R1-1:0] in_node;
  mag_t [NODE_MAX_R1-1:0] magnitude;
  key_t [NODE_MAX_R1-1:0] key;
  side_t side_in;

  assign size = ORDER_W'(1'b1) << size_log2_i;

  always_comb begin
    side_in = '0;
    for (int unsigned position = 0; position < NODE_MAX_R1; position++) begin
      in_node[position] = ORDER_W'(position) < size;
      side_in.hard[position] = in_node[position] && llr_i[position][INT_LLR_W-1];
      magnitude[position] = $unsigned(llr_i[position][MAG_W-1:0]);
      if (llr_i[position][INT_LLR_W-1]) begin
        magnitude[position] = (llr_i[position][MAG_W-1:0] == '0) ? '1
                            : mag_t'(-llr_i[position]);
      end
      if (!in_node[position]) magnitude[position] = '1;
      key[position] = {magnitude[position], pos_t'(position)};
    end
    side_in.mode = MODE_RATE1;
    if (spc_i) side_in.mode = (^side_in.hard) ? MODE_ODD : MODE_EVEN;
    side_in.size_log2 = size_log2_i;
    side_in.path = path_i;
    side_in.last = last_i;
  end

  // eight least reliable positions
  logic least_valid;
  key_t [FLIP_POSITIONS-1:0] least;
  side_t least_side;

  umt_nodes_least #(
      .KEY_W (KEY_W),
      .SIDE_W($bits(side_t))
  ) u_least (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .abort_i(abort_i),
      .valid_i(valid_i),
      .key_i  (key),
      .side_i (side_in),
      .valid_o(least_valid),
      .least_o(least),
      .side_o (least_side)
  );

  // pattern penalties
  pen_t [UNION_PATTERNS-1:0] union_penalty;
  pen_t [PATTERNS-1:0] pattern_penalty_d, pattern_penalty_q;
  logic [PATTERNS-1:0] pattern_fits_d, pattern_fits_q;
  pos_t [FLIP_POSITIONS-1:0] least_pos_d, least_pos_q, least_pos_q2;
  logic [ORDER_W-1:0] least_size;
  tail_t pen_tail_q, rank_tail_q;
  logic pen_valid_q, rank_valid_q;

  assign least_size = ORDER_W'(1'b1) << least_side.size_log2;

  always_comb begin
    for (int unsigned rank = 0; rank < FLIP_POSITIONS; rank++) begin
      least_pos_d[rank] = least[rank][POS_W-1:0];
    end

    for (int unsigned pattern = 0; pattern < UNION_PATTERNS; pattern++) begin
      union_penalty[pattern] = '0;
      for (int unsigned rank = 0; rank < FLIP_POSITIONS; rank++) begin
        if (UNION_MASK[pattern][rank]) begin
          union_penalty[pattern] += pen_t'(least[rank][KEY_W-1:POS_W]);
        end
      end
    end

    for (int unsigned pattern = 0; pattern < PATTERNS; pattern++) begin
      if (least_side.mode == MODE_EVEN) begin
        pattern_penalty_d[pattern] = union_penalty[EVEN_LIST[pattern]];
      end else if (least_side.mode == MODE_ODD) begin
        pattern_penalty_d[pattern] = union_penalty[ODD_LIST[pattern]];
      end else begin
        pattern_penalty_d[pattern] = union_penalty[RATE1_LIST[pattern]];
      end
      pattern_fits_d[pattern] = reach(pattern_mask(least_side.mode, PATTERN_ORDER_W'(pattern))) <= least_size;
    end
  end

  always_ff @(posedge clk_i) begin
    pattern_penalty_q <= pattern_penalty_d;
    pattern_fits_q <= pattern_fits_d;
    least_pos_q <= least_pos_d;
    pen_tail_q.hard <= least_side.hard;
    pen_tail_q.mode <= least_side.mode;
    pen_tail_q.path <= least_side.path;
    pen_tail_q.last <= least_side.last;
  end

  // pattern order by (penalty, list place)
  logic [PATTERNS-1:0][PATTERNS-1:0] cheaper;
  logic [PATTERNS-1:0][PATTERN_ORDER_W-1:0] pattern_count;
  logic [PATTERNS-1:0] pattern_kept_d, pattern_kept_q;
  logic [PATTERNS-1:0][FLIP_W-1:0] pattern_rank_d, pattern_rank_q;
  pen_t [PATTERNS-1:0] pattern_penalty_q2;

  always_comb begin
    cheaper = '0;

    // one compare per pair, the earlier list place wins a tie
    for (int unsigned pattern = 1; pattern < PATTERNS; pattern++) begin
      for (int unsigned other = 0; other < pattern; other++) begin
        cheaper[pattern][other] = pattern_penalty_q[other] <= pattern_penalty_q[pattern];
        cheaper[other][pattern] = !cheaper[pattern][other];
      end
    end

    for (int unsigned pattern = 0; pattern < PATTERNS; pattern++) begin
      pattern_count[pattern] = '0;
      for (int unsigned other = 0; other < PATTERNS; other++) begin
        pattern_count[pattern] += PATTERN_ORDER_W'(cheaper[pattern][other] && pattern_fits_q[other]);
      end
      pattern_kept_d[pattern] = pattern_fits_q[pattern] && (pattern_count[pattern] < PATTERN_LIMIT);
      pattern_rank_d[pattern] = pattern_count[pattern][FLIP_W-1:0];
    end
  end

  always_ff @(posedge clk_i) begin
    pattern_kept_q <= pattern_kept_d;
    pattern_rank_q <= pattern_rank_d;
    pattern_penalty_q2 <= pattern_penalty_q;
    least_pos_q2 <= least_pos_q;
    rank_tail_q <= pen_tail_q;
  end

  // proposals and their codewords
  logic [LIST_SIZE-1:0] prop_valid_d;
  pm_t [LIST_SIZE-1:0] penalty_d;
  flip_t [LIST_SIZE-1:0] prop_flip;
  logic [FLIP_POSITIONS-1:0][NODE_MAX_R1-1:0] least_onehot;
  logic [LIST_SIZE-1:0][NODE_MAX_R1-1:0] beta_d;
  logic out_last_q;
  logic [PATH_W-1:0] out_path_q;

  always_comb begin
    for (int unsigned rank = 0; rank < FLIP_POSITIONS; rank++) begin
      least_onehot[rank] = NODE_MAX_R1'(1) << least_pos_q2[rank];
    end

    for (int unsigned proposal = 0; proposal < LIST_SIZE; proposal++) begin
      prop_valid_d[proposal] = 1'b0;
      penalty_d[proposal] = '0;
      prop_flip[proposal] = '0;
      for (int unsigned pattern = 0; pattern < PATTERNS; pattern++) begin
        if (pattern_kept_q[pattern] && pattern_rank_q[pattern] == FLIP_W'(proposal)) begin
          prop_valid_d[proposal] = 1'b1;
          penalty_d[proposal] |= pm_t'(pattern_penalty_q2[pattern]);
          prop_flip[proposal] |= pattern_mask(rank_tail_q.mode, PATTERN_ORDER_W'(pattern));
        end
      end

      beta_d[proposal] = rank_tail_q.hard;
      for (int unsigned rank = 0; rank < FLIP_POSITIONS; rank++) begin
        if (prop_flip[proposal][rank]) begin
          beta_d[proposal] ^= least_onehot[rank];
        end
      end
      if (!prop_valid_d[proposal]) beta_d[proposal] = '0;
    end
  end

  always_ff @(posedge clk_i) begin
    prop_valid_o <= prop_valid_d;
    penalty_o <= penalty_d;
    beta_o <= beta_d;
    out_last_q <= rank_tail_q.last;
    out_path_q <= rank_tail_q.path;
  end

  assign last_o = out_last_q;
  assign path_o = out_path_q;

  // valid pipeline
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pen_valid_q <= 1'b0;
      rank_valid_q <= 1'b0;
      valid_o <= 1'b0;
    end else if (abort_i) begin
      pen_valid_q <= 1'b0;
      rank_valid_q <= 1'b0;
      valid_o <= 1'b0;
    end else begin
      pen_valid_q <= least_valid;
      rank_valid_q <= pen_valid_q;
      valid_o <= rank_valid_q;
    end
  end

  // input range
  logic llr_overflow;

  always_comb begin
    llr_overflow = 1'b0;
    for (int unsigned position = 0; position < NODE_MAX_R1; position++) begin
      if (in_node[position] && llr_i[position] == int_llr_t'(-(INT_LLR_MAX + 1))) begin
        llr_overflow = 1'b1;
      end
    end
  end

  `UMT_ASSERT(llr_in_range, valid_i |-> !llr_overflow)
  `UMT_ASSERT(side_known, valid_i |-> !$isunknown({spc_i, size_log2_i, path_i, last_i}))

endmodule
