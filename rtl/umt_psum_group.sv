module umt_psum_group
  import umt_pkg::*;
#(
    localparam int unsigned LOG_PE     = $clog2(NUM_PE),
    localparam int unsigned CHUNK_W    = (LOG_MAX_N - 1 > LOG_PE + 1) ? LOG_MAX_N - 1 - LOG_PE : 1,
    localparam int unsigned STAGE_W    = 4,
    localparam int unsigned NUM_STAGE  = LOG_MAX_N,
    localparam int unsigned LOG_GROUP  = 3,
    localparam int unsigned NUM_GROUP  = 1 << LOG_GROUP,
    localparam int unsigned LANES      = NUM_PE / NUM_GROUP,
    localparam int unsigned BETA_SLOTS = NODE_MAX_R1 / NUM_GROUP,
    localparam int unsigned GROUP_W    = (32'd1 << (NUM_STAGE - LOG_GROUP)) - 1
) (
    input  logic                                 clk_i,
    input  logic                                 rst_ni,
    input  logic                                 rd_valid_i,
    input  logic [  STAGE_W-1:0]                 rd_stage_i,
    input  logic [  CHUNK_W-1:0]                 rd_chunk_i,
    input  logic [LIST_SIZE-1:0]                 rd_low_i,
    output logic [LIST_SIZE-1:0][     LANES-1:0] rd_beta_o,
    input  logic                                 upd_valid_i,
    input  logic                                 upd_copy_i,
    input  logic [LIST_SIZE-1:0][    PATH_W-1:0] upd_parent_i,
    input  logic [  STAGE_W-1:0]                 upd_stage_i,
    input  logic [  STAGE_W-1:0]                 upd_target_i,
    input  logic                                 upd_store_i,
    input  logic                                 upd_broadcast_i,
    input  logic [LIST_SIZE-1:0][BETA_SLOTS-1:0] upd_beta_i,
    input  logic [LIST_SIZE-1:0]                 upd_beta_first_i,
    input  logic [LIST_SIZE-1:0]                 carry_i
);
  `include "umt_assert.svh"

  localparam int unsigned LOG_NODE_MAX = $clog2(NODE_MAX_R1);

  // Group g holds the bits of stage s whose index is g modulo NUM_GROUP, 2^(s - LOG_GROUP)
  // of them, packed from bit 0 like the stages of a whole path. The parent keeps the
  // stages below LOG_GROUP.
  function automatic int unsigned group_base(int unsigned stage);
    return (32'd1 << (stage - LOG_GROUP)) - 1;
  endfunction

  logic [LIST_SIZE-1:0][GROUP_W-1:0] left_q;
  logic [LIST_SIZE-1:0][GROUP_W-1:0] left_d;
  logic [LIST_SIZE-1:0][GROUP_W-1:0] source;

  // Every group forms its own copy pointers. A single set in umt_psum would drive the
  // copy multiplexers of all eight groups across their ports, where synthesis of the
  // parent leaves the net unbuffered.
  logic [LIST_SIZE-1:0][ PATH_W-1:0] copy_ptr;

  always_comb begin
    for (int unsigned path = 0; path < LIST_SIZE; path++) begin
      copy_ptr[path] = upd_copy_i ? upd_parent_i[path] : PATH_W'(path);
      source[path]   = left_q[copy_ptr[path]];
    end
  end

  // beta read for g, where slot 0 also takes the parent's read of the low stages
  logic [LIST_SIZE-1:0][LANES-1:0] rd_beta_d, rd_beta_q;

  always_comb begin
    rd_beta_d = '0;
    for (int unsigned path = 0; path < LIST_SIZE; path++) begin
      rd_beta_d[path][0] = rd_low_i[path];
      for (int unsigned stage = LOG_GROUP; stage < NUM_STAGE; stage++) begin
        if (rd_stage_i == STAGE_W'(stage)) begin
          for (int unsigned chunk = 0; chunk < (32'd1 << CHUNK_W); chunk++) begin
            if (rd_chunk_i == CHUNK_W'(chunk)) begin
              for (int unsigned slot = 0; slot < LANES; slot++) begin
                if (chunk * LANES + slot < (32'd1 << (stage - LOG_GROUP))) begin
                  rd_beta_d[path][slot] = left_q[path][group_base(stage)+chunk*LANES+slot];
                end
              end
            end
          end
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (rd_valid_i) begin
      rd_beta_q <= rd_beta_d;
    end
  end

  assign rd_beta_o = rd_beta_q;

  // combine up to the first left ancestor
  logic [LIST_SIZE-1:0][GROUP_W-1:0] chain;

  always_comb begin
    chain = '0;
    if (upd_valid_i && upd_store_i) begin
      for (int unsigned path = 0; path < LIST_SIZE; path++) begin
        for (int unsigned stage = LOG_GROUP; stage < NUM_STAGE; stage++) begin
          if (upd_stage_i == STAGE_W'(stage)) begin
            for (int unsigned pos = 0; pos < (32'd1 << (stage - LOG_GROUP)); pos++) begin
              if (upd_broadcast_i || stage > LOG_NODE_MAX) begin
                chain[path][group_base(stage)+pos] = upd_beta_first_i[path];
              end else begin
                chain[path][group_base(stage)+pos] = upd_beta_i[path][pos%BETA_SLOTS];
              end
            end
          end else if (stage == LOG_GROUP) begin
            chain[path][group_base(stage)] = carry_i[path];
          end else begin
            for (int unsigned pos = 0; pos < (32'd1 << (stage - LOG_GROUP - 1)); pos++) begin
              chain[path][group_base(stage)+pos] = source[path][group_base(stage-1)+pos] ^
                  chain[path][group_base(stage-1)+pos];
              chain[path][group_base(stage)+(32'd1<<(stage-LOG_GROUP-1))+pos] =
                  chain[path][group_base(stage-1)+pos];
            end
          end
        end
      end
    end
  end

  always_comb begin
    left_d = left_q;
    if (upd_valid_i) begin
      left_d = source;
      for (int unsigned path = 0; path < LIST_SIZE; path++) begin
        for (int unsigned stage = LOG_GROUP; stage < NUM_STAGE; stage++) begin
          if (upd_store_i && upd_target_i == STAGE_W'(stage)) begin
            for (int unsigned pos = 0; pos < (32'd1 << (stage - LOG_GROUP)); pos++) begin
              left_d[path][group_base(stage)+pos] = chain[path][group_base(stage)+pos];
            end
          end
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    left_q <= left_d;
  end

  `UMT_ASSERT_KNOWN(ptr_known, copy_ptr)

endmodule
