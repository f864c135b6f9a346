module umt_scl_pe_chan
  import umt_pkg::*;
#(
    localparam int unsigned LOG_PE   = $clog2(NUM_PE),
    localparam int unsigned CHUNK_W  = (LOG_MAX_N - 1 > LOG_PE + 1) ? LOG_MAX_N - 1 - LOG_PE : 1,
    localparam int unsigned STAGE_W  = 4,
    localparam int unsigned CH_LANES = MAX_N / NUM_SUBBLOCKS
) (
    input  logic                    clk_i,
    input  logic                    rst_ni,
    input  logic     [ STAGE_W-1:0] n_log2_i,
    input  logic                    we_i,
    input  logic     [ N_IDX_W-1:0] idx_i,
    input  llr_t     [CH_LANES-1:0] llr_i,
    input  logic                    read_i,
    input  logic     [ CHUNK_W-1:0] read_chunk_i,
    output int_llr_t [  NUM_PE-1:0] read_a_o,
    output int_llr_t [  NUM_PE-1:0] read_b_o
);
  `include "umt_assert.svh"

  llr_t [MAX_N-1:0] ch_q;

  // a sub-block holds N/32 positions, so the lane of a position depends on N
  always_ff @(posedge clk_i) begin
    if (we_i) begin
      for (int unsigned n_log2 = LOG_MAX_N - 2; n_log2 <= LOG_MAX_N; n_log2++) begin
        if (n_log2_i == STAGE_W'(n_log2)) begin
          for (int unsigned pos = 0; pos < (32'd1 << n_log2); pos++) begin
            if (idx_i == N_IDX_W'(pos - pos % ((32'd1 << n_log2) / NUM_SUBBLOCKS))) begin
              ch_q[pos] <= llr_i[pos%((32'd1<<n_log2)/NUM_SUBBLOCKS)];
            end
          end
        end
      end
    end
  end

  // both halves of the root
  always_comb begin
    read_a_o = '0;
    read_b_o = '0;
    if (read_i) begin
      for (int unsigned chunk = 0; chunk < (32'd1 << CHUNK_W); chunk++) begin
        if (read_chunk_i == CHUNK_W'(chunk)) begin
          for (int unsigned lane = 0; lane < NUM_PE; lane++) begin
            if (chunk * NUM_PE + lane < MAX_N / 2) begin
              read_a_o[lane] = INT_LLR_W'(ch_q[chunk*NUM_PE+lane]);
            end
          end
          for (int unsigned n_log2 = LOG_MAX_N - 2; n_log2 <= LOG_MAX_N; n_log2++) begin
            if (n_log2_i == STAGE_W'(n_log2)) begin
              for (int unsigned lane = 0; lane < NUM_PE; lane++) begin
                if (chunk * NUM_PE + lane < (32'd1 << (n_log2 - 1))) begin
                  read_b_o[lane] = INT_LLR_W'(ch_q[(32'd1<<(n_log2-1))+chunk*NUM_PE+lane]);
                end
              end
            end
          end
        end
      end
    end
  end

  `UMT_ASSERT(n_known_on_write,
              we_i |-> n_log2_i >= STAGE_W'(LOG_MAX_N - 2) && n_log2_i <= STAGE_W'(LOG_MAX_N))
  `UMT_ASSERT(idx_in_code, we_i |-> idx_i <= N_IDX_W'((32'd1 << n_log2_i) - 32'd1))

endmodule
