module umt_scl_pe_chan
  import umt_pkg::*;
#(
    localparam int unsigned LOG_PE = $clog2(NUM_PE),
    localparam int unsigned CHUNK_W = (LOG_MAX_N - 1 > LOG_PE + 1) ? LOG_MAX_N - 1 - LOG_PE : 1,
    localparam int unsigned STAGE_W = 4,
    localparam int unsigned CH_LANES = MAX_N / NUM_SUBBLOCKS,
    localparam int unsigned NUM_CHUNKS = 1 << CHUNK_W
) (
    input  logic                    clk_i,
    input  logic                    rst_ni,
    input  logic     [ STAGE_W-1:0] n_log2_i,
    input  logic                    we_i,
    input  logic     [ N_IDX_W-1:0] idx_i,
    input  llr_t     [CH_LANES-1:0] llr_i,
    input  logic                    next_read_i,
    input  logic     [ CHUNK_W-1:0] next_chunk_i,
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

  // both halves of the root, every chunk
  int_llr_t [NUM_CHUNKS-1:0][NUM_PE-1:0] first_half;
  int_llr_t [NUM_CHUNKS-1:0][NUM_PE-1:0] second_half;

  always_comb begin
    first_half  = '0;
    second_half = '0;
    for (int unsigned chunk = 0; chunk < NUM_CHUNKS; chunk++) begin
      for (int unsigned lane = 0; lane < NUM_PE; lane++) begin
        if (chunk * NUM_PE + lane < MAX_N / 2) begin
          first_half[chunk][lane] = INT_LLR_W'(ch_q[chunk*NUM_PE+lane]);
        end
      end
      for (int unsigned n_log2 = LOG_MAX_N - 2; n_log2 <= LOG_MAX_N; n_log2++) begin
        if (n_log2_i == STAGE_W'(n_log2)) begin
          for (int unsigned lane = 0; lane < NUM_PE; lane++) begin
            if (chunk * NUM_PE + lane < (32'd1 << (n_log2 - 1))) begin
              second_half[chunk][lane] = INT_LLR_W'(ch_q[(32'd1<<(n_log2-1))+chunk*NUM_PE+lane]);
            end
          end
        end
      end
    end
  end

  // The read is registered from the controller's next state, so that no path runs between
  // two ports of the bank. The chunk comes last, as one indexed select, because it changes
  // every step while N holds for the whole decode.
  int_llr_t [NUM_PE-1:0] read_a_q;
  int_llr_t [NUM_PE-1:0] read_b_q;

  always_ff @(posedge clk_i) begin
    read_a_q <= next_read_i ? first_half[next_chunk_i] : '0;
    read_b_q <= next_read_i ? second_half[next_chunk_i] : '0;
  end

  assign read_a_o = read_a_q;
  assign read_b_o = read_b_q;

  `UMT_ASSERT(n_known_on_write,
              we_i |-> n_log2_i >= STAGE_W'(LOG_MAX_N - 2) && n_log2_i <= STAGE_W'(LOG_MAX_N))
  `UMT_ASSERT(idx_in_code, we_i |-> idx_i <= N_IDX_W'((32'd1 << n_log2_i) - 32'd1))

endmodule
