module umt_scl_pe_mem
  import umt_pkg::*;
#(
    localparam int unsigned LOG_PE    = $clog2(NUM_PE),
    localparam int unsigned CHUNK_W   = (LOG_MAX_N - 1 > LOG_PE + 1) ? LOG_MAX_N - 1 - LOG_PE : 1,
    localparam int unsigned STAGE_W   = 4,
    localparam int unsigned NUM_STAGE = LOG_MAX_N
) (
    input  logic                   clk_i,
    input  logic                   rst_ni,
    input  logic                   wr_valid_i,
    input  logic     [STAGE_W-1:0] wr_stage_i,
    input  logic     [CHUNK_W-1:0] wr_chunk_i,
    input  int_llr_t [ NUM_PE-1:0] wr_llr_i,
    input  logic     [STAGE_W-1:0] next_stage_i,
    input  logic     [CHUNK_W-1:0] next_chunk_i,
    output int_llr_t [ NUM_PE-1:0] read_a_o,
    output int_llr_t [ NUM_PE-1:0] read_b_o
);
  `include "umt_assert.svh"

  // The read stage and chunk are registered here from the controller's next state, so
  // that every slice drives its read multiplexers from its own flops. The copies must
  // follow the controller's stage and chunk registers exactly, including their reset.
  logic [STAGE_W-1:0] read_stage_q;
  logic [CHUNK_W-1:0] read_chunk_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_stage_q <= STAGE_W'(1'b1);
      read_chunk_q <= '0;
    end else begin
      read_stage_q <= next_stage_i + STAGE_W'(1'b1);
      read_chunk_q <= next_chunk_i;
    end
  end

  int_llr_t [NUM_PE-1:0] stage_a[NUM_STAGE];
  int_llr_t [NUM_PE-1:0] stage_b[NUM_STAGE];

  assign stage_a[0] = '0;
  assign stage_b[0] = '0;

  for (genvar stage = 1; stage < NUM_STAGE; stage++) begin : g_stage
    localparam int unsigned SIZE = 1 << stage;
    localparam int unsigned HALF = SIZE / 2;
    localparam int unsigned READ_CHUNKS = (HALF > NUM_PE) ? HALF / NUM_PE : 1;

    int_llr_t [SIZE-1:0] mem_q;

    always_ff @(posedge clk_i) begin
      if (wr_valid_i && wr_stage_i == STAGE_W'(unsigned'(stage))) begin
        for (int unsigned pos = 0; pos < SIZE; pos++) begin
          if (wr_chunk_i == CHUNK_W'(pos / NUM_PE)) begin
            mem_q[pos] <= wr_llr_i[pos%NUM_PE];
          end
        end
      end
    end

    always_comb begin
      stage_a[stage] = '0;
      stage_b[stage] = '0;
      for (int unsigned chunk = 0; chunk < READ_CHUNKS; chunk++) begin
        if (read_chunk_q == CHUNK_W'(chunk)) begin
          for (int unsigned lane = 0; lane < NUM_PE; lane++) begin
            if (lane < HALF) begin
              stage_a[stage][lane] = mem_q[chunk*NUM_PE+lane];
              stage_b[stage][lane] = mem_q[HALF+chunk*NUM_PE+lane];
            end
          end
        end
      end
    end
  end

  always_comb begin
    read_a_o = '0;
    read_b_o = '0;
    for (int unsigned stage = 1; stage < NUM_STAGE; stage++) begin
      if (read_stage_q == STAGE_W'(unsigned'(stage))) begin
        read_a_o = stage_a[stage];
        read_b_o = stage_b[stage];
      end
    end
  end

  `UMT_ASSERT(wr_stage_range, wr_valid_i |-> wr_stage_i < STAGE_W'(NUM_STAGE))
  `UMT_ASSERT(wr_chunk_in_stage,
              wr_valid_i && wr_stage_i > STAGE_W'(LOG_PE)
              |-> 32'(wr_chunk_i) < (32'd1 << (32'(wr_stage_i) - LOG_PE)))

endmodule
