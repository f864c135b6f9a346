module umt_nodes
  import umt_pkg::*;
(
    input  logic                                                       clk_i,
    input  logic                                                       rst_ni,
    input  logic                                                       sum_valid_i,
    input  logic                                                       sum_first_i,
    input  logic                                                       sum_last_i,
    input  logic     [   NUM_PE-1:0]                                   sum_lane_i,
    input  int_llr_t [LIST_SIZE-1:0][     NUM_PE-1:0]                  sum_llr_i,
    output logic                                                       sum_valid_o,
    output pm_t      [LIST_SIZE-1:0]                                   sum_zero_o,
    output pm_t      [LIST_SIZE-1:0]                                   sum_one_o,
    input  logic                                                       pat_valid_i,
    input  logic                                                       pat_spc_i,
    input  logic     [          2:0]                                   pat_size_log2_i,
    input  int_llr_t [LIST_SIZE-1:0][NODE_MAX_R1-1:0]                  pat_llr_i,
    output logic                                                       pat_valid_o,
    output logic     [LIST_SIZE-1:0][  LIST_SIZE-1:0]                  pat_prop_valid_o,
    output pm_t      [LIST_SIZE-1:0][  LIST_SIZE-1:0]                  pat_penalty_o,
    output logic     [LIST_SIZE-1:0][  LIST_SIZE-1:0][NODE_MAX_R1-1:0] pat_beta_o
);
  `include "umt_assert.svh"

  localparam int unsigned SUM_LATENCY = 4;
  localparam int unsigned PAT_LATENCY = 6;
  localparam logic [2:0] SIZE_LOG2_MIN = 3'd1;
  localparam logic [2:0] SIZE_LOG2_MAX = 3'($clog2(NODE_MAX_R1));
  localparam logic [2:0] SPC_LOG2_MIN = 3'($clog2(NODE_MIN_SPC));

  // penalty sums
  umt_nodes_sum u_sum (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(sum_valid_i),
      .first_i(sum_first_i),
      .last_i (sum_last_i),
      .lane_i (sum_lane_i),
      .llr_i  (sum_llr_i),
      .valid_o(sum_valid_o),
      .zero_o (sum_zero_o),
      .one_o  (sum_one_o)
  );

  // proposals per path
  logic [PAT_LATENCY-1:0] pat_valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pat_valid_q <= '0;
    end else begin
      pat_valid_q <= {pat_valid_q[PAT_LATENCY-2:0], pat_valid_i};
    end
  end

  assign pat_valid_o = pat_valid_q[PAT_LATENCY-1];

  for (genvar path = 0; path < LIST_SIZE; path++) begin : gen_path
    umt_nodes_pattern u_pattern (
        .clk_i(clk_i),
        .rst_ni(rst_ni),
        .valid_i(pat_valid_i),
        .stage_valid_i(pat_valid_q[PAT_LATENCY-2:0]),
        .spc_i(pat_spc_i),
        .size_log2_i(pat_size_log2_i),
        .llr_i(pat_llr_i[path]),
        .prop_valid_o(pat_prop_valid_o[path]),
        .penalty_o(pat_penalty_o[path]),
        .beta_o(pat_beta_o[path])
    );
  end

  // request checks
  `UMT_ASSERT(pat_size_in_range,
              pat_valid_i |-> pat_size_log2_i >= SIZE_LOG2_MIN && pat_size_log2_i <= SIZE_LOG2_MAX)
  `UMT_ASSERT(pat_spc_size, pat_valid_i && pat_spc_i |-> pat_size_log2_i >= SPC_LOG2_MIN)
  `UMT_ASSERT(pat_request_known, pat_valid_i |-> !$isunknown({pat_spc_i, pat_size_log2_i}))
  `UMT_ASSERT(sum_request_known, sum_valid_i |-> !$isunknown({sum_first_i, sum_last_i, sum_lane_i}))

`ifndef UMT_ASSERT_OFF
  // a chunk without the first flag continues an open sum
  logic sum_open_q;
  logic [SUM_LATENCY-1:0] sum_done_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sum_open_q <= 1'b0;
      sum_done_q <= '0;
    end else begin
      if (sum_valid_i) begin
        sum_open_q <= !sum_last_i;
      end
      sum_done_q <= {sum_done_q[SUM_LATENCY-2:0], sum_valid_i && sum_last_i};
    end
  end

  `UMT_ASSERT(sum_latency, sum_valid_o == sum_done_q[SUM_LATENCY-1])

  `UMT_ASSERT(sum_chunk_in_sum, sum_valid_i && !sum_first_i |-> sum_open_q)
`endif

  // proposal lists
  for (genvar path = 0; path < LIST_SIZE; path++) begin : gen_check
    `UMT_ASSERT(pat_first_proposal, pat_valid_o |-> pat_prop_valid_o[path][0])
    for (genvar proposal = 1; proposal < LIST_SIZE; proposal++) begin : gen_proposal
      `UMT_ASSERT(
          pat_contiguous,
          pat_valid_o && pat_prop_valid_o[path][proposal] |-> pat_prop_valid_o[path][proposal-1])
      `UMT_ASSERT(pat_sorted,
                  pat_valid_o && pat_prop_valid_o[path][proposal]
                  |-> pat_penalty_o[path][proposal-1] <= pat_penalty_o[path][proposal])
    end
  end

endmodule
