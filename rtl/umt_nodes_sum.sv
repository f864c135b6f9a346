module umt_nodes_sum
  import umt_pkg::*;
#(
    parameter int unsigned LANES = 16
) (
    input  logic                                 clk_i,
    input  logic                                 rst_ni,
    input  logic                                 abort_i,
    input  logic                                 valid_i,
    input  logic                                 first_i,
    input  logic                                 last_i,
    input  logic                                 rep_i,
    input  logic     [   NUM_PE-1:0]             lane_i,
    input  int_llr_t [LIST_SIZE-1:0][NUM_PE-1:0] llr_i,
    output logic                                 ready_o,
    output logic                                 valid_o,
    output pm_t      [LIST_SIZE-1:0]             zero_o,
    output pm_t      [LIST_SIZE-1:0]             one_o
);
  `include "umt_assert.svh"

  localparam int unsigned BLOCKS = NUM_PE / LANES;
  localparam int unsigned BLOCK_W = (BLOCKS > 1) ? $clog2(BLOCKS) : 1;
  localparam int unsigned MAG_W = INT_LLR_W - 1;
  localparam int unsigned PAIRS = LANES / 2;
  localparam int unsigned QUADS = LANES / 8;
  localparam int unsigned PAIR_W = MAG_W + 1;
  localparam int unsigned QUAD_W = MAG_W + 3;
  localparam int unsigned BLOCK_SUM_W = MAG_W + $clog2(LANES);
  localparam int unsigned PASSES = 2;
  localparam pm_t PM_MAX = '1;

  typedef logic [MAG_W-1:0] mag_t;
  typedef logic [BLOCK_W-1:0] block_t;

  `UMT_ASSERT_INIT(lane_count_check,
                   LANES >= 8 && (LANES & (LANES - 1)) == 0 && NUM_PE % LANES == 0)

  // block sequencer
  //
  // A chunk is read from the held input one block of LANES lanes per cycle, up to the
  // last block with a lane in use, once for the zero sum and, for a repetition node,
  // once more for the one sum.
  logic busy_d, busy_q;
  block_t block_d, block_q;
  logic pass_d, pass_q;
  block_t last_block_q;
  logic first_q;
  logic last_q;
  logic rep_q;
  logic [NUM_PE-1:0] lane_q;

  block_t lane_last_block;
  block_t block;
  logic pass;
  block_t last_block;
  logic chunk_first;
  logic chunk_last;
  logic chunk_rep;
  logic [NUM_PE-1:0] lane;
  logic block_active;
  logic pass_end;
  logic chunk_end;

  always_comb begin
    lane_last_block = '0;
    for (int unsigned index = 0; index < BLOCKS; index++) begin
      if (lane_i[index*LANES+:LANES] != '0) lane_last_block = block_t'(index);
    end

    if (valid_i) begin
      block = '0;
      pass = 1'b0;
      last_block = lane_last_block;
      chunk_first = first_i;
      chunk_last = last_i;
      chunk_rep = rep_i;
      lane = lane_i;
    end else begin
      block = block_q;
      pass = pass_q;
      last_block = last_block_q;
      chunk_first = first_q;
      chunk_last = last_q;
      chunk_rep = rep_q;
      lane = lane_q;
    end
    block_active = valid_i || busy_q;
    pass_end = block == last_block;
    chunk_end = pass_end && (pass || !chunk_rep);

    busy_d  = block_active && !chunk_end && !abort_i;
    block_d = pass_end ? '0 : block + block_t'(1'b1);
    pass_d  = pass_end ? 1'b1 : pass;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q <= 1'b0;
      block_q <= '0;
      pass_q <= 1'b0;
      last_block_q <= '0;
      first_q <= 1'b0;
      last_q <= 1'b0;
      rep_q <= 1'b0;
      lane_q <= '0;
    end else begin
      busy_q <= busy_d;
      if (block_active) begin
        block_q <= block_d;
        pass_q <= pass_d;
        last_block_q <= last_block;
        first_q <= chunk_first;
        last_q <= chunk_last;
        rep_q <= chunk_rep;
        lane_q <= lane;
      end
    end
  end

  assign ready_o = !busy_q;

  // lane penalties and the first adder level
  //
  // -512 never occurs in a symmetric saturating LLR, and it is clamped to 511 here so that
  // a fault cannot wrap the magnitude to zero.
  int_llr_t [LIST_SIZE-1:0][LANES-1:0] block_llr;
  logic [LANES-1:0] block_lane;
  mag_t [LIST_SIZE-1:0][LANES-1:0] lane_penalty;
  logic [LIST_SIZE-1:0][PAIRS-1:0][PAIR_W-1:0] pair_d, pair_q;

  always_comb begin
    for (int unsigned index = 0; index < LANES; index++) begin
      block_lane[index] = lane[LANES*block+index];
    end
    for (int unsigned path = 0; path < LIST_SIZE; path++) begin
      for (int unsigned index = 0; index < LANES; index++) begin
        block_llr[path][index] = llr_i[path][LANES*block+index];
        lane_penalty[path][index] = '0;
        if (block_lane[index] && block_llr[path][index][INT_LLR_W-1] && !pass) begin
          lane_penalty[path][index] = (block_llr[path][index][MAG_W-1:0] == '0) ? '1
                                    : mag_t'(-block_llr[path][index]);
        end
        if (block_lane[index] && !block_llr[path][index][INT_LLR_W-1] && pass) begin
          lane_penalty[path][index] = $unsigned(block_llr[path][index][MAG_W-1:0]);
        end
      end
      for (int unsigned index = 0; index < PAIRS; index++) begin
        pair_d[path][index] = PAIR_W'(lane_penalty[path][2*index])
                            + PAIR_W'(lane_penalty[path][2*index+1]);
      end
    end
  end

  // second and third levels
  logic [LIST_SIZE-1:0][QUADS-1:0][QUAD_W-1:0] quad_d, quad_q;

  always_comb begin
    for (int unsigned path = 0; path < LIST_SIZE; path++) begin
      for (int unsigned index = 0; index < QUADS; index++) begin
        quad_d[path][index] =
            (QUAD_W'(pair_q[path][4*index]) + QUAD_W'(pair_q[path][4*index+1]))
            + (QUAD_W'(pair_q[path][4*index+2]) + QUAD_W'(pair_q[path][4*index+3]));
      end
    end
  end

  always_ff @(posedge clk_i) begin
    pair_q <= pair_d;
    quad_q <= quad_d;
  end

  // block tags
  logic [1:0] tag_valid_q;
  logic [1:0] tag_pass_q;
  logic [1:0] tag_restart_q;
  logic [1:0] tag_done_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tag_valid_q <= '0;
      tag_pass_q <= '0;
      tag_restart_q <= '0;
      tag_done_q <= '0;
    end else if (abort_i) begin
      tag_valid_q <= '0;
      tag_pass_q <= '0;
      tag_restart_q <= '0;
      tag_done_q <= '0;
    end else begin
      tag_valid_q <= {tag_valid_q[0], block_active};
      tag_pass_q <= {tag_pass_q[0], pass};
      tag_restart_q <= {tag_restart_q[0], block_active && chunk_first && block == '0};
      tag_done_q <= {tag_done_q[0], block_active && chunk_last && chunk_end};
    end
  end

  // last level and saturating accumulation over blocks
  //
  // A block adds less than PM_MAX, so clamping after every block gives the clamp of the
  // exact total.
  logic [LIST_SIZE-1:0][BLOCK_SUM_W-1:0] block_sum;
  logic [LIST_SIZE-1:0][PM_W:0] total;
  pm_t [PASSES-1:0][LIST_SIZE-1:0] acc_d, acc_q;
  logic done_q;

  always_comb begin
    acc_d = acc_q;
    for (int unsigned path = 0; path < LIST_SIZE; path++) begin
      block_sum[path] = '0;
      for (int unsigned index = 0; index < QUADS; index++) begin
        block_sum[path] += BLOCK_SUM_W'(quad_q[path][index]);
      end
      total[path] = (PM_W + 1)'(block_sum[path]);
      if (!tag_restart_q[1]) begin
        total[path] += (PM_W + 1)'(acc_q[tag_pass_q[1]][path]);
      end
      acc_d[tag_pass_q[1]][path] = total[path][PM_W] ? PM_MAX : total[path][PM_W-1:0];
    end
  end

  always_ff @(posedge clk_i) begin
    if (tag_valid_q[1]) begin
      acc_q <= acc_d;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      done_q <= 1'b0;
    end else begin
      done_q <= tag_valid_q[1] && tag_done_q[1] && !abort_i;
    end
  end

  assign valid_o = done_q;
  assign zero_o  = acc_q[0];
  assign one_o   = acc_q[1];

  `UMT_ASSERT(chunk_when_ready, valid_i |-> ready_o)
  `UMT_ASSERT(chunk_held, busy_q && !abort_i |-> $stable(llr_i))
  `UMT_ASSERT(chunk_known, valid_i |-> !$isunknown({first_i, last_i, rep_i, lane_i}))

endmodule
