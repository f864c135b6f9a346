module umt_nodes_sum
  import umt_pkg::*;
(
    input  logic                                 clk_i,
    input  logic                                 rst_ni,
    input  logic                                 valid_i,
    input  logic                                 first_i,
    input  logic                                 last_i,
    input  logic     [   NUM_PE-1:0]             lane_i,
    input  int_llr_t [LIST_SIZE-1:0][NUM_PE-1:0] llr_i,
    output logic                                 valid_o,
    output pm_t      [LIST_SIZE-1:0]             zero_o,
    output pm_t      [LIST_SIZE-1:0]             one_o
);
  `include "umt_assert.svh"

  localparam int unsigned LATENCY = 4;
  localparam int unsigned MAG_W = INT_LLR_W - 1;
  localparam int unsigned LANE_LOG2 = $clog2(NUM_PE);
  localparam int unsigned TREE_W = MAG_W + LANE_LOG2;
  localparam int unsigned WIDTH_1 = NUM_PE / 2;
  localparam int unsigned WIDTH_2 = NUM_PE / 8;
  localparam int unsigned WIDTH_3 = NUM_PE / 32;
  localparam pm_t PM_MAX = '1;

  typedef logic [TREE_W-1:0] tree_t;
  typedef logic [MAG_W-1:0] mag_t;

  `UMT_ASSERT_INIT(lane_count_check, NUM_PE >= 32 && (NUM_PE & (NUM_PE - 1)) == 0)

  // control pipeline
  logic [LATENCY-2:0] valid_q;
  logic [LATENCY-2:0] first_q;
  logic [LATENCY-1:0] last_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
      first_q <= '0;
      last_q  <= '0;
    end else begin
      valid_q <= {valid_q[LATENCY-3:0], valid_i};
      first_q <= {first_q[LATENCY-3:0], valid_i && first_i};
      last_q  <= {last_q[LATENCY-2:0], valid_i && last_i};
    end
  end

  // penalties per lane and the first adder level
  //
  // -512 never occurs in a symmetric saturating LLR, and it is clamped to 511 here so that
  // a fault cannot wrap the magnitude to zero.
  mag_t [LIST_SIZE-1:0][NUM_PE-1:0] lane_zero, lane_one;
  tree_t [LIST_SIZE-1:0][WIDTH_1-1:0] zero_1_d, zero_1_q, one_1_d, one_1_q;

  // every level is idle without a chunk, to keep simulation fast
  always_comb begin
    lane_zero = '0;
    lane_one = '0;
    zero_1_d = '0;
    one_1_d = '0;
    if (valid_i) begin
      for (int unsigned path = 0; path < LIST_SIZE; path++) begin
        for (int unsigned lane = 0; lane < NUM_PE; lane++) begin
          if (lane_i[lane]) begin
            if (llr_i[path][lane][INT_LLR_W-1]) begin
              lane_zero[path][lane] = (llr_i[path][lane][MAG_W-1:0] == '0) ? '1
                                    : mag_t'(-llr_i[path][lane]);
            end else begin
              lane_one[path][lane] = $unsigned(llr_i[path][lane][MAG_W-1:0]);
            end
          end
        end
        for (int unsigned index = 0; index < WIDTH_1; index++) begin
          zero_1_d[path][index] = tree_t'(lane_zero[path][2*index])
                                + tree_t'(lane_zero[path][2*index+1]);
          one_1_d[path][index] = tree_t'(lane_one[path][2*index])
                               + tree_t'(lane_one[path][2*index+1]);
        end
      end
    end
  end

  // second and third levels
  tree_t [LIST_SIZE-1:0][WIDTH_2-1:0] zero_2_d, zero_2_q, one_2_d, one_2_q;

  always_comb begin
    zero_2_d = '0;
    one_2_d = '0;
    if (valid_q[0]) begin
      for (int unsigned path = 0; path < LIST_SIZE; path++) begin
        for (int unsigned index = 0; index < WIDTH_2; index++) begin
          zero_2_d[path][index] = (zero_1_q[path][4*index] + zero_1_q[path][4*index+1])
                                + (zero_1_q[path][4*index+2] + zero_1_q[path][4*index+3]);
          one_2_d[path][index] = (one_1_q[path][4*index] + one_1_q[path][4*index+1])
                               + (one_1_q[path][4*index+2] + one_1_q[path][4*index+3]);
        end
      end
    end
  end

  // fourth and fifth levels
  tree_t [LIST_SIZE-1:0][WIDTH_3-1:0] zero_3_d, zero_3_q, one_3_d, one_3_q;

  always_comb begin
    zero_3_d = '0;
    one_3_d = '0;
    if (valid_q[1]) begin
      for (int unsigned path = 0; path < LIST_SIZE; path++) begin
        for (int unsigned index = 0; index < WIDTH_3; index++) begin
          zero_3_d[path][index] = (zero_2_q[path][4*index] + zero_2_q[path][4*index+1])
                                + (zero_2_q[path][4*index+2] + zero_2_q[path][4*index+3]);
          one_3_d[path][index] = (one_2_q[path][4*index] + one_2_q[path][4*index+1])
                               + (one_2_q[path][4*index+2] + one_2_q[path][4*index+3]);
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (valid_i) begin
      zero_1_q <= zero_1_d;
      one_1_q  <= one_1_d;
    end
    if (valid_q[0]) begin
      zero_2_q <= zero_2_d;
      one_2_q  <= one_2_d;
    end
    if (valid_q[1]) begin
      zero_3_q <= zero_3_d;
      one_3_q  <= one_3_d;
    end
  end

  // last level and saturating accumulation over chunks
  //
  // A chunk adds less than PM_MAX, so clamping after every chunk gives the clamp of the
  // exact total.
  pm_t [LIST_SIZE-1:0] zero_acc_d, zero_acc_q, one_acc_d, one_acc_q;
  logic [LIST_SIZE-1:0][PM_W:0] zero_total, one_total;
  tree_t [LIST_SIZE-1:0] zero_chunk, one_chunk;

  always_comb begin
    zero_chunk = '0;
    one_chunk = '0;
    zero_total = '0;
    one_total = '0;
    zero_acc_d = '0;
    one_acc_d = '0;
    if (valid_q[LATENCY-2]) begin
      for (int unsigned path = 0; path < LIST_SIZE; path++) begin
        zero_chunk[path] = '0;
        one_chunk[path]  = '0;
        for (int unsigned index = 0; index < WIDTH_3; index++) begin
          zero_chunk[path] += zero_3_q[path][index];
          one_chunk[path] += one_3_q[path][index];
        end
        zero_total[path] = (PM_W + 1)'(zero_chunk[path]);
        one_total[path]  = (PM_W + 1)'(one_chunk[path]);
        if (!first_q[LATENCY-2]) begin
          zero_total[path] += (PM_W + 1)'(zero_acc_q[path]);
          one_total[path] += (PM_W + 1)'(one_acc_q[path]);
        end
        zero_acc_d[path] = zero_total[path][PM_W] ? PM_MAX : zero_total[path][PM_W-1:0];
        one_acc_d[path]  = one_total[path][PM_W] ? PM_MAX : one_total[path][PM_W-1:0];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (valid_q[LATENCY-2]) begin
      zero_acc_q <= zero_acc_d;
      one_acc_q  <= one_acc_d;
    end
  end

  assign valid_o = last_q[LATENCY-1];
  assign zero_o  = zero_acc_q;
  assign one_o   = one_acc_q;

endmodule
