module umt_psum
  import umt_pkg::*;
#(
    localparam int unsigned LOG_PE    = $clog2(NUM_PE),
    localparam int unsigned CHUNK_W   = (LOG_MAX_N - 1 > LOG_PE + 1) ? LOG_MAX_N - 1 - LOG_PE : 1,
    localparam int unsigned STAGE_W   = 4,
    localparam int unsigned LEN_W     = $clog2(NODE_MAX_R1 + 1),
    localparam int unsigned NUM_STAGE = LOG_MAX_N
) (
    input  logic                                  clk_i,
    input  logic                                  rst_ni,
    input  logic                                  start_i,
    input  logic                                  rd_valid_i,
    input  logic [  STAGE_W-1:0]                  rd_stage_i,
    input  logic [  CHUNK_W-1:0]                  rd_chunk_i,
    output logic [LIST_SIZE-1:0][     NUM_PE-1:0] rd_beta_o,
    input  logic                                  upd_valid_i,
    input  logic                                  upd_copy_i,
    input  logic [LIST_SIZE-1:0][     PATH_W-1:0] upd_parent_i,
    input  logic [  STAGE_W-1:0]                  upd_stage_i,
    input  logic [  STAGE_W-1:0]                  upd_target_i,
    input  logic                                  upd_store_i,
    input  logic                                  upd_broadcast_i,
    input  logic [LIST_SIZE-1:0][NODE_MAX_R1-1:0] upd_beta_i,
    input  logic [LIST_SIZE-1:0][NODE_MAX_R1-1:0] upd_info_i,
    input  logic [    LEN_W-1:0]                  upd_info_len_i,
    output logic [LIST_SIZE-1:0][      MAX_K-1:0] info_o,
    output logic [      K_W-1:0]                  info_count_o
);
  `include "umt_assert.svh"

  localparam int unsigned LOG_NODE_MAX = $clog2(NODE_MAX_R1);
  localparam int unsigned SHIFT_W = MAX_K + NODE_MAX_R1;
  localparam int unsigned PSUM_W = (32'd1 << NUM_STAGE) - 1;

  logic [  K_W-1:0] info_count_q;
  logic [MAX_K-1:0] info_mask;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      info_count_q <= '0;
    end else if (start_i) begin
      info_count_q <= '0;
    end else if (upd_valid_i) begin
      info_count_q <= info_count_q + K_W'(upd_info_len_i);
    end
  end

  assign info_mask = MAX_K'(((SHIFT_W'(1'b1) << upd_info_len_i) - SHIFT_W'(1'b1)) << info_count_q);

  // a survivor takes its parent's state at a selection and keeps its own otherwise
  logic [LIST_SIZE-1:0][PATH_W-1:0] copy_ptr;

  always_comb begin
    for (int unsigned path = 0; path < LIST_SIZE; path++) begin
      copy_ptr[path] = upd_copy_i ? upd_parent_i[path] : PATH_W'(path);
    end
  end

  logic [LIST_SIZE-1:0][PSUM_W-1:0] left;
  logic [LIST_SIZE-1:0][PSUM_W-1:0] source;
  logic [LIST_SIZE-1:0][ MAX_K-1:0] info_source;

  for (genvar path = 0; path < LIST_SIZE; path++) begin : g_slice
    umt_psum_xbar u_xbar (
        .clk_i (clk_i),
        .rst_ni(rst_ni),
        .ptr_i (copy_ptr[path]),
        .left_i(left),
        .info_i(info_o),
        .left_o(source[path]),
        .info_o(info_source[path])
    );

    umt_psum_path u_path (
        .clk_i          (clk_i),
        .rst_ni         (rst_ni),
        .start_i        (start_i),
        .rd_valid_i     (rd_valid_i),
        .rd_stage_i     (rd_stage_i),
        .rd_chunk_i     (rd_chunk_i),
        .rd_beta_o      (rd_beta_o[path]),
        .upd_valid_i    (upd_valid_i),
        .upd_stage_i    (upd_stage_i),
        .upd_target_i   (upd_target_i),
        .upd_store_i    (upd_store_i),
        .upd_broadcast_i(upd_broadcast_i),
        .upd_beta_i     (upd_beta_i[path]),
        .upd_info_i     (upd_info_i[path]),
        .info_mask_i    (info_mask),
        .info_count_i   (info_count_q),
        .source_i       (source[path]),
        .info_source_i  (info_source[path]),
        .left_o         (left[path]),
        .info_o         (info_o[path])
    );
  end

  assign info_count_o = info_count_q;

  `UMT_ASSERT(info_in_range, upd_valid_i |-> 32'(info_count_q) + 32'(upd_info_len_i) <= MAX_K)
  `UMT_ASSERT(narrow_beta_fits,
              upd_valid_i && !upd_broadcast_i |-> upd_stage_i <= STAGE_W'(LOG_NODE_MAX))

endmodule
