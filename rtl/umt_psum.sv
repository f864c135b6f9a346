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
  localparam int unsigned LOG_GROUP = 3;
  localparam int unsigned NUM_GROUP = 1 << LOG_GROUP;
  localparam int unsigned LANES = NUM_PE / NUM_GROUP;
  localparam int unsigned BETA_SLOTS = NODE_MAX_R1 / NUM_GROUP;
  localparam int unsigned LOW_W = NUM_GROUP - 1;
  localparam int unsigned CHAIN_W = 2 * NUM_GROUP - 1;

  function automatic int unsigned stage_base(int unsigned stage);
    return (32'd1 << stage) - 1;
  endfunction

  // a survivor takes its parent's state at a selection and keeps its own otherwise
  logic [LIST_SIZE-1:0][PATH_W-1:0] copy_ptr;

  always_comb begin
    for (int unsigned path = 0; path < LIST_SIZE; path++) begin
      copy_ptr[path] = upd_copy_i ? upd_parent_i[path] : PATH_W'(path);
    end
  end

  // information bits
  umt_psum_info u_info (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .start_i       (start_i),
      .upd_valid_i   (upd_valid_i),
      .copy_ptr_i    (copy_ptr),
      .upd_info_i    (upd_info_i),
      .upd_info_len_i(upd_info_len_i),
      .info_o        (info_o),
      .info_count_o  (info_count_o)
  );

  // stages below LOG_GROUP, which every group reads
  logic [LIST_SIZE-1:0][LOW_W-1:0] low_q;
  logic [LIST_SIZE-1:0][LOW_W-1:0] low_d;
  logic [LIST_SIZE-1:0][LOW_W-1:0] low_source;

  always_comb begin
    for (int unsigned path = 0; path < LIST_SIZE; path++) begin
      low_source[path] = low_q[copy_ptr[path]];
    end
  end

  // The chain runs one stage past the low stages, where bit g is the carry into group g.
  // A node of stage LOG_GROUP takes its beta in the group, so that stage is never loaded
  // from the beta here.
  logic [LIST_SIZE-1:0][  CHAIN_W-1:0] chain;
  logic [LIST_SIZE-1:0][NUM_GROUP-1:0] carry;

  always_comb begin
    chain = '0;
    if (upd_valid_i && upd_store_i) begin
      for (int unsigned path = 0; path < LIST_SIZE; path++) begin
        for (int unsigned stage = 0; stage <= LOG_GROUP; stage++) begin
          if (stage < LOG_GROUP && upd_stage_i == STAGE_W'(stage)) begin
            for (int unsigned pos = 0; pos < (32'd1 << stage); pos++) begin
              if (upd_broadcast_i) begin
                chain[path][stage_base(stage)+pos] = upd_beta_i[path][0];
              end else begin
                chain[path][stage_base(stage)+pos] = upd_beta_i[path][pos];
              end
            end
          end else if (stage > 0) begin
            for (int unsigned pos = 0; pos < (32'd1 << (stage - 1)); pos++) begin
              chain[path][stage_base(stage)+pos] = low_source[path][stage_base(stage-1)+pos] ^
                  chain[path][stage_base(stage-1)+pos];
              chain[path][stage_base(stage)+(32'd1<<(stage-1))+pos] =
                  chain[path][stage_base(stage-1)+pos];
            end
          end
        end
      end
    end
  end

  always_comb begin
    for (int unsigned path = 0; path < LIST_SIZE; path++) begin
      carry[path] = chain[path][CHAIN_W-1:LOW_W];
    end
  end

  always_comb begin
    low_d = low_q;
    if (upd_valid_i) begin
      low_d = low_source;
      for (int unsigned path = 0; path < LIST_SIZE; path++) begin
        for (int unsigned stage = 0; stage < LOG_GROUP; stage++) begin
          if (upd_store_i && upd_target_i == STAGE_W'(stage)) begin
            for (int unsigned pos = 0; pos < (32'd1 << stage); pos++) begin
              low_d[path][stage_base(stage)+pos] = chain[path][stage_base(stage)+pos];
            end
          end
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    low_q <= low_d;
  end

  // beta read of the low stages, lane g going to group g
  logic [LIST_SIZE-1:0][NUM_GROUP-1:0] rd_low;

  always_comb begin
    rd_low = '0;
    for (int unsigned path = 0; path < LIST_SIZE; path++) begin
      for (int unsigned stage = 0; stage < LOG_GROUP; stage++) begin
        if (rd_stage_i == STAGE_W'(stage) && rd_chunk_i == '0) begin
          for (int unsigned lane = 0; lane < (32'd1 << stage); lane++) begin
            rd_low[path][lane] = low_q[path][stage_base(stage)+lane];
          end
        end
      end
    end
  end

  // Group g holds the partial-sum bits of index g modulo NUM_GROUP of every path and
  // stage from LOG_GROUP up, with their parent copy, and reads lanes g, g + NUM_GROUP and
  // so on. No partial sum crosses from one group to another, so the groups share only
  // the control and the carries.
  for (genvar group = 0; group < NUM_GROUP; group++) begin : g_group
    logic [LIST_SIZE-1:0][     LANES-1:0] rd_beta;
    logic [LIST_SIZE-1:0][BETA_SLOTS-1:0] beta;
    logic [LIST_SIZE-1:0]                 beta_first;
    logic [LIST_SIZE-1:0]                 group_carry;
    logic [LIST_SIZE-1:0]                 group_rd_low;

    for (genvar path = 0; path < LIST_SIZE; path++) begin : g_path
      for (genvar slot = 0; slot < BETA_SLOTS; slot++) begin : g_beta
        assign beta[path][slot] = upd_beta_i[path][slot*NUM_GROUP+group];
      end

      for (genvar slot = 0; slot < LANES; slot++) begin : g_lane
        assign rd_beta_o[path][slot*NUM_GROUP+group] = rd_beta[path][slot];
      end

      assign beta_first[path]   = upd_beta_i[path][0];
      assign group_carry[path]  = carry[path][group];
      assign group_rd_low[path] = rd_low[path][group];
    end

    umt_psum_group u_group (
        .clk_i           (clk_i),
        .rst_ni          (rst_ni),
        .rd_valid_i      (rd_valid_i),
        .rd_stage_i      (rd_stage_i),
        .rd_chunk_i      (rd_chunk_i),
        .rd_low_i        (group_rd_low),
        .rd_beta_o       (rd_beta),
        .upd_valid_i     (upd_valid_i),
        .upd_copy_i      (upd_copy_i),
        .upd_parent_i    (upd_parent_i),
        .upd_stage_i     (upd_stage_i),
        .upd_target_i    (upd_target_i),
        .upd_store_i     (upd_store_i),
        .upd_broadcast_i (upd_broadcast_i),
        .upd_beta_i      (beta),
        .upd_beta_first_i(beta_first),
        .carry_i         (group_carry)
    );
  end

  `UMT_ASSERT_INIT(lanes_divide, LANES * NUM_GROUP == NUM_PE)
  `UMT_ASSERT_INIT(low_stages_narrow, LOG_GROUP <= LOG_NODE_MAX && LOG_GROUP <= LOG_PE)
  `UMT_ASSERT(narrow_beta_fits,
              upd_valid_i && !upd_broadcast_i |-> upd_stage_i <= STAGE_W'(LOG_NODE_MAX))
  `UMT_ASSERT(target_above_stage, upd_valid_i && upd_store_i |-> upd_target_i >= upd_stage_i)
  `UMT_ASSERT(target_in_tree, upd_valid_i && upd_store_i |-> upd_target_i < STAGE_W'(NUM_STAGE))
  `UMT_ASSERT(no_update_at_start, !(start_i && upd_valid_i))

endmodule
