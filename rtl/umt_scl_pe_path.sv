module umt_scl_pe_path
  import umt_pkg::*;
#(
    localparam int unsigned LOG_PE  = $clog2(NUM_PE),
    localparam int unsigned CHUNK_W = (LOG_MAX_N - 1 > LOG_PE + 1) ? LOG_MAX_N - 1 - LOG_PE : 1,
    localparam int unsigned STAGE_W = 4
) (
    input  logic                   clk_i,
    input  logic                   rst_ni,
    input  logic                   step_valid_i,
    input  logic                   step_g_i,
    input  logic     [STAGE_W-1:0] next_stage_i,
    input  logic     [CHUNK_W-1:0] next_chunk_i,
    input  logic                   next_root_i,
    output int_llr_t [ NUM_PE-1:0] read_a_o,
    output int_llr_t [ NUM_PE-1:0] read_b_o,
    input  int_llr_t [ NUM_PE-1:0] xbar_a_i,
    input  int_llr_t [ NUM_PE-1:0] xbar_b_i,
    input  int_llr_t [ NUM_PE-1:0] ch_a_i,
    input  int_llr_t [ NUM_PE-1:0] ch_b_i,
    input  logic                   calc_valid_i,
    input  logic     [STAGE_W-1:0] calc_stage_i,
    input  logic     [CHUNK_W-1:0] calc_chunk_i,
    input  logic     [ NUM_PE-1:0] beta_i,
    output int_llr_t [ NUM_PE-1:0] out_llr_o
);
  `include "umt_assert.svh"

  int_llr_t [NUM_PE-1:0] calc_llr;

  umt_scl_pe_lanes u_lanes (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .step_valid_i(step_valid_i),
      .step_g_i    (step_g_i),
      .next_stage_i(next_stage_i),
      .next_root_i (next_root_i),
      .xbar_a_i    (xbar_a_i),
      .xbar_b_i    (xbar_b_i),
      .ch_a_i      (ch_a_i),
      .ch_b_i      (ch_b_i),
      .calc_valid_i(calc_valid_i),
      .calc_stage_i(calc_stage_i),
      .beta_i      (beta_i),
      .calc_llr_o  (calc_llr),
      .out_llr_o   (out_llr_o)
  );

  umt_scl_pe_mem u_mem (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .wr_valid_i  (calc_valid_i),
      .wr_stage_i  (calc_stage_i),
      .wr_chunk_i  (calc_chunk_i),
      .wr_llr_i    (calc_llr),
      .next_stage_i(next_stage_i),
      .next_chunk_i(next_chunk_i),
      .read_a_o    (read_a_o),
      .read_b_o    (read_b_o)
  );

  `UMT_ASSERT_KNOWN(next_stage_known, next_stage_i)
  `UMT_ASSERT_KNOWN(next_chunk_known, next_chunk_i)

endmodule
