module umt_nodes
  import umt_pkg::*;
#(
    parameter int unsigned SUM_LANES = 16
) (
    input  logic                                      clk_i,
    input  logic                                      rst_ni,
    input  logic                                      abort_i,
    input  logic                                      sum_valid_i,
    input  logic                                      sum_first_i,
    input  logic                                      sum_last_i,
    input  logic                                      sum_rep_i,
    input  logic     [   NUM_PE-1:0]                  sum_lane_i,
    input  int_llr_t [LIST_SIZE-1:0][     NUM_PE-1:0] sum_llr_i,
    output logic                                      sum_ready_o,
    output logic                                      sum_valid_o,
    output pm_t      [LIST_SIZE-1:0]                  sum_zero_o,
    output pm_t      [LIST_SIZE-1:0]                  sum_one_o,
    input  logic                                      pat_valid_i,
    input  logic                                      pat_spc_i,
    input  logic     [          2:0]                  pat_size_log2_i,
    input  int_llr_t [LIST_SIZE-1:0][NODE_MAX_R1-1:0] pat_llr_i,
    output logic                                      pat_ready_o,
    output logic                                      pat_valid_o,
    output logic     [   PATH_W-1:0]                  pat_path_o,
    output logic                                      pat_last_o,
    output logic     [LIST_SIZE-1:0]                  pat_prop_valid_o,
    output pm_t      [LIST_SIZE-1:0]                  pat_penalty_o,
    output logic     [LIST_SIZE-1:0][NODE_MAX_R1-1:0] pat_beta_o
);
  `include "umt_assert.svh"

  localparam logic [2:0] SIZE_LOG2_MIN = 3'd1;
  localparam logic [2:0] SIZE_LOG2_MAX = 3'($clog2(NODE_MAX_R1));
  localparam logic [2:0] SPC_LOG2_MIN = 3'($clog2(NODE_MIN_SPC));
  localparam logic [PATH_W-1:0] LAST_PATH = PATH_W'(LIST_SIZE - 1);
  localparam int unsigned PAT_LATENCY = 10;
  localparam int unsigned SUM_LATENCY = 3;

  // penalty sums
  umt_nodes_sum #(
      .LANES(SUM_LANES)
  ) u_sum (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .abort_i(abort_i),
      .valid_i(sum_valid_i),
      .first_i(sum_first_i),
      .last_i (sum_last_i),
      .rep_i  (sum_rep_i),
      .lane_i (sum_lane_i),
      .llr_i  (sum_llr_i),
      .ready_o(sum_ready_o),
      .valid_o(sum_valid_o),
      .zero_o (sum_zero_o),
      .one_o  (sum_one_o)
  );

  // path issue
  //
  // Path 0 enters the proposal pipeline in the request cycle and one more path follows
  // every cycle. The LLRs of the node must hold on the port until the last path has
  // entered.
  logic issue_busy_q;
  logic [PATH_W-1:0] issue_path_q;
  logic issue_spc_q;
  logic [2:0] issue_size_log2_q;
  logic issue_valid;
  logic [PATH_W-1:0] issue_path;
  logic issue_spc;
  logic [2:0] issue_size_log2;
  logic issue_last;

  assign issue_valid = pat_valid_i || issue_busy_q;
  assign issue_path = issue_busy_q ? issue_path_q : '0;
  assign issue_spc = issue_busy_q ? issue_spc_q : pat_spc_i;
  assign issue_size_log2 = issue_busy_q ? issue_size_log2_q : pat_size_log2_i;
  assign issue_last = issue_path == LAST_PATH;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      issue_busy_q <= 1'b0;
      issue_path_q <= '0;
      issue_spc_q <= 1'b0;
      issue_size_log2_q <= SIZE_LOG2_MIN;
    end else if (abort_i) begin
      issue_busy_q <= 1'b0;
      issue_path_q <= '0;
    end else if (issue_valid) begin
      issue_busy_q <= !issue_last;
      issue_path_q <= issue_path + PATH_W'(1'b1);
      issue_spc_q <= issue_spc;
      issue_size_log2_q <= issue_size_log2;
    end
  end

  assign pat_ready_o = !issue_busy_q;

  // proposals, one path per cycle
  umt_nodes_pattern u_pattern (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .abort_i     (abort_i),
      .valid_i     (issue_valid && !abort_i),
      .last_i      (issue_last),
      .path_i      (issue_path),
      .spc_i       (issue_spc),
      .size_log2_i (issue_size_log2),
      .llr_i       (pat_llr_i[issue_path]),
      .valid_o     (pat_valid_o),
      .last_o      (pat_last_o),
      .path_o      (pat_path_o),
      .prop_valid_o(pat_prop_valid_o),
      .penalty_o   (pat_penalty_o),
      .beta_o      (pat_beta_o)
  );

  // request checks
  `UMT_ASSERT(pat_when_ready, pat_valid_i |-> pat_ready_o)
  `UMT_ASSERT(pat_size_in_range,
              pat_valid_i |-> pat_size_log2_i >= SIZE_LOG2_MIN && pat_size_log2_i <= SIZE_LOG2_MAX)
  `UMT_ASSERT(pat_spc_size, pat_valid_i && pat_spc_i |-> pat_size_log2_i >= SPC_LOG2_MIN)
  `UMT_ASSERT(pat_request_known, pat_valid_i |-> !$isunknown({pat_spc_i, pat_size_log2_i}))
  `UMT_ASSERT(pat_llr_held, issue_busy_q && !abort_i |-> $stable(pat_llr_i))

`ifndef UMT_ASSERT_OFF
  // a chunk without the first flag continues an open sum
  logic sum_open_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sum_open_q <= 1'b0;
    end else if (abort_i) begin
      sum_open_q <= 1'b0;
    end else if (sum_valid_i) begin
      sum_open_q <= !sum_last_i;
    end
  end

  `UMT_ASSERT(sum_chunk_in_sum, sum_valid_i && !sum_first_i |-> sum_open_q)

  // paths leave in order
  logic [PATH_W-1:0] out_path_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_path_q <= '0;
    end else if (abort_i) begin
      out_path_q <= '0;
    end else if (pat_valid_o) begin
      out_path_q <= pat_path_o + PATH_W'(1'b1);
    end
  end

  `UMT_ASSERT(pat_path_order, pat_valid_o |-> pat_path_o == out_path_q)

  // latencies
  logic [PAT_LATENCY-1:0] issue_delay_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      issue_delay_q <= '0;
    end else if (abort_i) begin
      issue_delay_q <= '0;
    end else begin
      issue_delay_q <= {issue_delay_q[PAT_LATENCY-2:0], issue_valid};
    end
  end

  `UMT_ASSERT(pat_latency, !abort_i |-> pat_valid_o == issue_delay_q[PAT_LATENCY-1])
  `UMT_ASSERT(sum_latency, sum_valid_o |-> $past(sum_ready_o, SUM_LATENCY - 1))
  `UMT_ASSERT(pat_last_path, pat_valid_o |-> pat_last_o == (pat_path_o == LAST_PATH))
`endif

  // proposal lists
  `UMT_ASSERT(pat_first_proposal, pat_valid_o |-> pat_prop_valid_o[0])
  for (genvar proposal = 1; proposal < LIST_SIZE; proposal++) begin : gen_check
    `UMT_ASSERT(pat_contiguous,
                pat_valid_o && pat_prop_valid_o[proposal] |-> pat_prop_valid_o[proposal-1])
    `UMT_ASSERT(pat_sorted,
                pat_valid_o && pat_prop_valid_o[proposal]
                |-> pat_penalty_o[proposal-1] <= pat_penalty_o[proposal])
  end

endmodule
