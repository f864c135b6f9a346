module umt_psum_path
  import umt_pkg::*;
#(
    localparam int unsigned LOG_PE    = $clog2(NUM_PE),
    localparam int unsigned CHUNK_W   = (LOG_MAX_N - 1 > LOG_PE + 1) ? LOG_MAX_N - 1 - LOG_PE : 1,
    localparam int unsigned STAGE_W   = 4,
    localparam int unsigned NUM_STAGE = LOG_MAX_N,
    localparam int unsigned PSUM_W    = (32'd1 << NUM_STAGE) - 1
) (
    input  logic                   clk_i,
    input  logic                   rst_ni,
    input  logic                   start_i,
    input  logic                   rd_valid_i,
    input  logic [    STAGE_W-1:0] rd_stage_i,
    input  logic [    CHUNK_W-1:0] rd_chunk_i,
    output logic [     NUM_PE-1:0] rd_beta_o,
    input  logic                   upd_valid_i,
    input  logic [    STAGE_W-1:0] upd_stage_i,
    input  logic [    STAGE_W-1:0] upd_target_i,
    input  logic                   upd_store_i,
    input  logic                   upd_broadcast_i,
    input  logic [NODE_MAX_R1-1:0] upd_beta_i,
    input  logic [NODE_MAX_R1-1:0] upd_info_i,
    input  logic [      MAX_K-1:0] info_mask_i,
    input  logic [        K_W-1:0] info_count_i,
    input  logic [     PSUM_W-1:0] source_i,
    input  logic [      MAX_K-1:0] info_source_i,
    output logic [     PSUM_W-1:0] left_o,
    output logic [      MAX_K-1:0] info_o
);
  `include "umt_assert.svh"

  localparam int unsigned LOG_NODE_MAX = $clog2(NODE_MAX_R1);
  localparam int unsigned SHIFT_W = MAX_K + NODE_MAX_R1;

  // left-child partial sums of stage s hold 2^s bits, packed from bit 0
  function automatic int unsigned stage_base(int unsigned stage);
    return (32'd1 << stage) - 1;
  endfunction

  logic [PSUM_W-1:0] left_q;
  logic [PSUM_W-1:0] left_d;
  logic [ MAX_K-1:0] info_q;
  logic [ MAX_K-1:0] info_d;

  // read port for g, registered so the beta meets its step in the calc stage
  logic [NUM_PE-1:0] rd_beta_d, rd_beta_q;

  always_comb begin
    rd_beta_d = '0;
    for (int unsigned stage = 0; stage < NUM_STAGE; stage++) begin
      if (rd_stage_i == STAGE_W'(stage)) begin
        for (int unsigned chunk = 0; chunk < (32'd1 << CHUNK_W); chunk++) begin
          if (rd_chunk_i == CHUNK_W'(chunk)) begin
            for (int unsigned lane = 0; lane < NUM_PE; lane++) begin
              if (chunk * NUM_PE + lane < (32'd1 << stage)) begin
                rd_beta_d[lane] = left_q[stage_base(stage)+chunk*NUM_PE+lane];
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
  logic [PSUM_W-1:0] chain;

  // the chain feeds only a store, so it is left at zero otherwise to keep simulation fast
  always_comb begin
    chain = '0;
    if (upd_valid_i && upd_store_i) begin
      for (int unsigned stage = 0; stage < NUM_STAGE; stage++) begin
        if (upd_stage_i == STAGE_W'(stage)) begin
          for (int unsigned bit_idx = 0; bit_idx < (32'd1 << stage); bit_idx++) begin
            if (upd_broadcast_i || stage > LOG_NODE_MAX) begin
              chain[stage_base(stage)+bit_idx] = upd_beta_i[0];
            end else begin
              chain[stage_base(stage)+bit_idx] = upd_beta_i[bit_idx%NODE_MAX_R1];
            end
          end
        end else if (stage > 0) begin
          for (int unsigned bit_idx = 0; bit_idx < (32'd1 << (stage - 1)); bit_idx++) begin
            chain[stage_base(stage)+bit_idx] = source_i[stage_base(stage-1)+bit_idx] ^
                chain[stage_base(stage-1)+bit_idx];
            chain[stage_base(stage)+(32'd1<<(stage-1))+bit_idx] =
                chain[stage_base(stage-1)+bit_idx];
          end
        end
      end
    end
  end

  logic [MAX_K-1:0] info_shifted;

  assign info_shifted = MAX_K'(SHIFT_W'(upd_info_i) << info_count_i);

  always_comb begin
    left_d = left_q;
    info_d = info_q;
    if (upd_valid_i) begin
      left_d = source_i;
      for (int unsigned stage = 0; stage < NUM_STAGE; stage++) begin
        if (upd_store_i && upd_target_i == STAGE_W'(stage)) begin
          for (int unsigned bit_idx = 0; bit_idx < (32'd1 << stage); bit_idx++) begin
            left_d[stage_base(stage)+bit_idx] = chain[stage_base(stage)+bit_idx];
          end
        end
      end

      info_d = (info_source_i & ~info_mask_i) | (info_shifted & info_mask_i);
    end
  end

  always_ff @(posedge clk_i) begin
    left_q <= left_d;
  end

  // info bits are control-visible at done, so they clear at start
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      info_q <= '0;
    end else if (start_i) begin
      info_q <= '0;
    end else begin
      info_q <= info_d;
    end
  end

  assign left_o = left_q;
  assign info_o = info_q;

  `UMT_ASSERT(target_above_stage, upd_valid_i && upd_store_i |-> upd_target_i >= upd_stage_i)
  `UMT_ASSERT(target_in_tree, upd_valid_i && upd_store_i |-> upd_target_i < STAGE_W'(NUM_STAGE))
  `UMT_ASSERT(no_update_at_start, !(start_i && upd_valid_i))

endmodule
