module umt_scl_pe
  import umt_pkg::*;
#(
    localparam int unsigned LOG_PE    = $clog2(NUM_PE),
    localparam int unsigned CHUNK_W   = (LOG_MAX_N - 1 > LOG_PE + 1) ? LOG_MAX_N - 1 - LOG_PE : 1,
    localparam int unsigned STAGE_W   = 4,
    localparam int unsigned CH_LANES  = MAX_N / NUM_SUBBLOCKS,
    localparam int unsigned NUM_STAGE = LOG_MAX_N
) (
    input  logic                                 clk_i,
    input  logic                                 rst_ni,
    input  logic     [  STAGE_W-1:0]             n_log2_i,
    input  logic     [LIST_SIZE-1:0]             active_i,
    input  logic                                 ch_we_i,
    input  logic     [  N_IDX_W-1:0]             ch_idx_i,
    input  llr_t     [ CH_LANES-1:0]             ch_llr_i,
    input  logic                                 flush_i,
    input  logic                                 step_valid_i,
    input  logic                                 step_g_i,
    input  logic                                 step_root_i,
    input  logic     [  STAGE_W-1:0]             step_stage_i,
    input  logic     [  CHUNK_W-1:0]             step_chunk_i,
    input  logic     [LIST_SIZE-1:0][NUM_PE-1:0] step_beta_i,
    input  logic                                 copy_valid_i,
    input  logic     [LIST_SIZE-1:0][PATH_W-1:0] copy_parent_i,
    output logic                                 calc_valid_o,
    output logic                                 out_valid_o,
    output int_llr_t [LIST_SIZE-1:0][NUM_PE-1:0] out_llr_o
);
  `include "umt_assert.svh"

  localparam int unsigned ABS_W = INT_LLR_W - 1;
  localparam int unsigned SUM_W = INT_LLR_W + 1;
  localparam int signed SAT_HI = INT_LLR_MAX;
  localparam int signed SAT_LO = -INT_LLR_MAX;

  typedef logic [LIST_SIZE-1:0][PATH_W-1:0] ptr_row_t;

  // channel bank
  llr_t [MAX_N-1:0] ch_q;

  // a sub-block holds N/32 positions, so the lane of a position depends on N
  always_ff @(posedge clk_i) begin
    if (ch_we_i) begin
      for (int unsigned n_log2 = LOG_MAX_N - 2; n_log2 <= LOG_MAX_N; n_log2++) begin
        if (n_log2_i == STAGE_W'(n_log2)) begin
          for (int unsigned pos = 0; pos < (32'd1 << n_log2); pos++) begin
            if (ch_idx_i == N_IDX_W'(pos - pos % ((32'd1 << n_log2) / NUM_SUBBLOCKS))) begin
              ch_q[pos] <= ch_llr_i[pos%((32'd1<<n_log2)/NUM_SUBBLOCKS)];
            end
          end
        end
      end
    end
  end

  // channel read, both halves of the root
  int_llr_t [NUM_PE-1:0] ch_a;
  int_llr_t [NUM_PE-1:0] ch_b;

  always_comb begin
    ch_a = '0;
    ch_b = '0;
    if (step_valid_i && step_root_i) begin
      for (int unsigned chunk = 0; chunk < (32'd1 << CHUNK_W); chunk++) begin
        if (step_chunk_i == CHUNK_W'(chunk)) begin
          for (int unsigned lane = 0; lane < NUM_PE; lane++) begin
            if (chunk * NUM_PE + lane < MAX_N / 2) begin
              ch_a[lane] = INT_LLR_W'(ch_q[chunk*NUM_PE+lane]);
            end
          end
          for (int unsigned n_log2 = LOG_MAX_N - 2; n_log2 <= LOG_MAX_N; n_log2++) begin
            if (n_log2_i == STAGE_W'(n_log2)) begin
              for (int unsigned lane = 0; lane < NUM_PE; lane++) begin
                if (chunk * NUM_PE + lane < (32'd1 << (n_log2 - 1))) begin
                  ch_b[lane] = INT_LLR_W'(ch_q[(32'd1<<(n_log2-1))+chunk*NUM_PE+lane]);
                end
              end
            end
          end
        end
      end
    end
  end

  // step pipeline: the read stage selects the operands, the calc stage applies f or g
  logic calc_valid_q;
  logic calc_g_q;
  logic [STAGE_W-1:0] calc_stage_q;
  logic [CHUNK_W-1:0] calc_chunk_q;
  int_llr_t [LIST_SIZE-1:0][NUM_PE-1:0] calc_a_q;
  int_llr_t [LIST_SIZE-1:0][NUM_PE-1:0] calc_b_q;

  // stage memories, one per physical path and stage
  int_llr_t [LIST_SIZE-1:0][NUM_PE-1:0] pe_out;
  int_llr_t [NUM_PE-1:0] stage_a[NUM_STAGE][LIST_SIZE];
  int_llr_t [NUM_PE-1:0] stage_b[NUM_STAGE][LIST_SIZE];
  logic [STAGE_W-1:0] read_stage;

  assign read_stage = step_stage_i + STAGE_W'(1'b1);
  for (genvar phys = 0; phys < LIST_SIZE; phys++) begin : g_stage0
    assign stage_a[0][phys] = '0;
    assign stage_b[0][phys] = '0;
  end

  for (genvar stage = 1; stage < NUM_STAGE; stage++) begin : g_stage
    localparam int unsigned SIZE = 1 << stage;
    localparam int unsigned HALF = SIZE / 2;
    localparam int unsigned READ_CHUNKS = (HALF > NUM_PE) ? HALF / NUM_PE : 1;

    for (genvar phys = 0; phys < LIST_SIZE; phys++) begin : g_phys
      int_llr_t [SIZE-1:0] mem_q;

      always_ff @(posedge clk_i) begin
        if (calc_valid_q && calc_stage_q == STAGE_W'(unsigned'(stage))) begin
          for (int unsigned pos = 0; pos < SIZE; pos++) begin
            if (calc_chunk_q == CHUNK_W'(pos / NUM_PE)) begin
              mem_q[pos] <= pe_out[phys][pos%NUM_PE];
            end
          end
        end
      end

      always_comb begin
        stage_a[stage][phys] = '0;
        stage_b[stage][phys] = '0;
        for (int unsigned chunk = 0; chunk < READ_CHUNKS; chunk++) begin
          if (step_chunk_i == CHUNK_W'(chunk)) begin
            for (int unsigned lane = 0; lane < NUM_PE; lane++) begin
              if (lane < HALF) begin
                stage_a[stage][phys][lane] = mem_q[chunk*NUM_PE+lane];
                stage_b[stage][phys][lane] = mem_q[HALF+chunk*NUM_PE+lane];
              end
            end
          end
        end
      end

    end
  end

  // path pointers
  ptr_row_t [NUM_STAGE-1:0] ptr_d, ptr_q;

  always_comb begin
    ptr_d = ptr_q;
    if (copy_valid_i) begin
      for (int unsigned stage = 1; stage < NUM_STAGE; stage++) begin
        for (int unsigned path = 0; path < LIST_SIZE; path++) begin
          ptr_d[stage][path] = ptr_q[stage][copy_parent_i[path]];
        end
      end
    end
    if (step_valid_i) begin
      for (int unsigned stage = 1; stage < NUM_STAGE; stage++) begin
        if (step_stage_i == STAGE_W'(unsigned'(stage))) begin
          for (int unsigned path = 0; path < LIST_SIZE; path++) begin
            ptr_d[stage][path] = PATH_W'(path);
          end
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned stage = 0; stage < NUM_STAGE; stage++) begin
        for (int unsigned path = 0; path < LIST_SIZE; path++) begin
          ptr_q[stage][path] <= PATH_W'(path);
        end
      end
    end else begin
      ptr_q <= ptr_d;
    end
  end

  // crossbar
  int_llr_t [LIST_SIZE-1:0][NUM_PE-1:0] in_a;
  int_llr_t [LIST_SIZE-1:0][NUM_PE-1:0] in_b;
  int_llr_t [LIST_SIZE-1:0][NUM_PE-1:0] phys_a;
  int_llr_t [LIST_SIZE-1:0][NUM_PE-1:0] phys_b;
  ptr_row_t read_ptr;

  always_comb begin
    phys_a   = '0;
    phys_b   = '0;
    read_ptr = ptr_q[0];
    for (int unsigned stage = 1; stage < NUM_STAGE; stage++) begin
      if (read_stage == STAGE_W'(unsigned'(stage))) begin
        for (int unsigned phys = 0; phys < LIST_SIZE; phys++) begin
          phys_a[phys] = stage_a[stage][phys];
          phys_b[phys] = stage_b[stage][phys];
        end
        read_ptr = ptr_q[stage];
      end
    end
  end

  // The child step follows the step that writes its stage, and that write is still in
  // the calc stage. Its output is forwarded for the chunks that are not yet in memory
  // (the whole stage up to NUM_PE positions, the upper half at 2 NUM_PE). Pointers of a
  // stage just written name their own path, so the forward needs no crossbar.
  logic forward;
  logic forward_a;
  logic forward_b;
  int_llr_t [LIST_SIZE-1:0][NUM_PE-1:0] fwd_a;
  int_llr_t [LIST_SIZE-1:0][NUM_PE-1:0] fwd_b;

  assign forward = calc_valid_q && !step_root_i && calc_stage_q == read_stage;
  assign forward_a = forward && read_stage <= STAGE_W'(LOG_PE);
  assign forward_b = forward && read_stage <= STAGE_W'(LOG_PE + 1);

  always_comb begin
    fwd_a = '0;
    fwd_b = '0;
    for (int unsigned stage = 1; stage <= LOG_PE + 1; stage++) begin
      if (calc_stage_q == STAGE_W'(stage)) begin
        for (int unsigned path = 0; path < LIST_SIZE; path++) begin
          for (int unsigned lane = 0; lane < NUM_PE; lane++) begin
            if (stage == LOG_PE + 1) begin
              fwd_b[path][lane] = pe_out[path][lane];
            end else if (lane < (32'd1 << (stage - 1))) begin
              fwd_a[path][lane] = pe_out[path][lane];
              fwd_b[path][lane] = pe_out[path][(32'd1<<(stage-1))+lane];
            end
          end
        end
      end
    end
  end

  always_comb begin
    in_a = '0;
    in_b = '0;
    for (int unsigned path = 0; path < LIST_SIZE; path++) begin
      if (step_root_i) begin
        in_a[path] = ch_a;
        in_b[path] = ch_b;
      end else begin
        in_a[path] = forward_a ? fwd_a[path] : phys_a[read_ptr[path]];
        in_b[path] = forward_b ? fwd_b[path] : phys_b[read_ptr[path]];
      end
    end
  end

  // operand registers
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      calc_valid_q <= 1'b0;
    end else begin
      calc_valid_q <= step_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (step_valid_i) begin
      calc_g_q <= step_g_i;
      calc_stage_q <= step_stage_i;
      calc_chunk_q <= step_chunk_i;
      calc_a_q <= in_a;
      calc_b_q <= in_b;
    end
  end

  // f and g
  always_comb begin
    logic [ABS_W-1:0] mag_a;
    logic [ABS_W-1:0] mag_b;
    logic [ABS_W-1:0] mag_min;
    logic signed [SUM_W-1:0] sum;

    pe_out = '0;
    mag_a = '0;
    mag_b = '0;
    mag_min = '0;
    sum = '0;
    for (int unsigned path = 0; path < LIST_SIZE; path++) begin
      for (int unsigned lane = 0; lane < NUM_PE; lane++) begin
        mag_a = ABS_W'($unsigned(
            (calc_a_q[path][lane] < 0) ? -calc_a_q[path][lane] : calc_a_q[path][lane]));
        mag_b = ABS_W'($unsigned(
            (calc_b_q[path][lane] < 0) ? -calc_b_q[path][lane] : calc_b_q[path][lane]));
        mag_min = (mag_b < mag_a) ? mag_b : mag_a;
        if (step_beta_i[path][lane]) begin
          sum = SUM_W'(calc_b_q[path][lane]) - SUM_W'(calc_a_q[path][lane]);
        end else begin
          sum = SUM_W'(calc_b_q[path][lane]) + SUM_W'(calc_a_q[path][lane]);
        end

        if (calc_g_q) begin
          if (sum > SUM_W'(SAT_HI)) begin
            pe_out[path][lane] = INT_LLR_W'(SAT_HI);
          end else if (sum < SUM_W'(SAT_LO)) begin
            pe_out[path][lane] = INT_LLR_W'(SAT_LO);
          end else begin
            pe_out[path][lane] = INT_LLR_W'(sum);
          end
        end else if (calc_a_q[path][lane][INT_LLR_W-1] ^ calc_b_q[path][lane][INT_LLR_W-1]) begin
          pe_out[path][lane] = -$signed({1'b0, mag_min});
        end else begin
          pe_out[path][lane] = $signed({1'b0, mag_min});
        end
      end
    end
  end

  // output register for the node units
  logic out_valid_q;
  int_llr_t [LIST_SIZE-1:0][NUM_PE-1:0] out_llr_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q <= 1'b0;
    end else begin
      out_valid_q <= calc_valid_q && !flush_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (calc_valid_q) begin
      out_llr_q <= pe_out;
    end
  end

  assign calc_valid_o = calc_valid_q;
  assign out_valid_o = out_valid_q;
  assign out_llr_o   = out_llr_q;

`ifndef UMT_ASSERT_OFF
  // every stage read by an active path must have been written in this decode
  logic [NUM_STAGE-1:1][LIST_SIZE-1:0] written_q;
  logic [NUM_STAGE-1:1] stage_read;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      written_q <= '0;
    end else if (step_valid_i) begin
      for (int unsigned stage = 1; stage < NUM_STAGE; stage++) begin
        if (step_stage_i == STAGE_W'(unsigned'(stage))) begin
          written_q[stage] <= '1;
        end else if (step_root_i) begin
          written_q[stage] <= '0;
        end
      end
    end
  end

  always_comb begin
    for (int unsigned stage = 1; stage < NUM_STAGE; stage++) begin
      stage_read[stage] = step_valid_i && !step_root_i && read_stage == STAGE_W'(unsigned'(stage));
    end
  end

  for (genvar stage = 1; stage < NUM_STAGE; stage++) begin : g_ptr_check
    for (genvar path = 0; path < LIST_SIZE; path++) begin : g_path
      `UMT_ASSERT(ptr_names_written,
                  stage_read[stage] && active_i[path] |-> written_q[stage][ptr_q[stage][path]])
      `UMT_ASSERT(ptr_own_after_write,
                  $past(
                      step_valid_i && step_stage_i == STAGE_W'(unsigned'(stage)) && !copy_valid_i
                  ) |-> ptr_q[stage][path] == PATH_W'(unsigned'(path)))
    end
  end

  `UMT_ASSERT(step_stage_range, step_valid_i |-> step_stage_i < STAGE_W'(NUM_STAGE))
  `UMT_ASSERT(copy_not_in_step, !(copy_valid_i && (step_valid_i || calc_valid_q)))
  `UMT_ASSERT(forward_after_last_chunk,
              forward && read_stage == STAGE_W'(LOG_PE + 1) |-> calc_chunk_q == CHUNK_W'(1))
  `UMT_ASSERT(forward_not_needed,
              forward && read_stage > STAGE_W'(LOG_PE + 1)
              |-> calc_chunk_q != step_chunk_i
                  && calc_chunk_q != CHUNK_W'((32'd1 << (32'(read_stage) - 1 - LOG_PE)) + 32'(step_chunk_i)))
  `UMT_ASSERT(root_stage, step_valid_i |-> step_root_i == (read_stage == n_log2_i))
  `UMT_ASSERT(n_known_on_write,
              ch_we_i |-> n_log2_i >= STAGE_W'(LOG_MAX_N - 2) && n_log2_i <= STAGE_W'(LOG_MAX_N))
  `UMT_ASSERT(ch_idx_in_code, ch_we_i |-> ch_idx_i <= N_IDX_W'((32'd1 << n_log2_i) - 32'd1))
`endif

endmodule
