module umt_scl_pe
  import umt_pkg::*;
#(
    parameter  int unsigned NUM_PATHS = LIST_SIZE,
    localparam int unsigned INDEX_W   = NUM_PATHS > 1 ? $clog2(NUM_PATHS) : 1,
    localparam int unsigned LOG_PE    = $clog2(NUM_PE),
    localparam int unsigned CHUNK_W   = (LOG_MAX_N - 1 > LOG_PE + 1) ? LOG_MAX_N - 1 - LOG_PE : 1,
    localparam int unsigned STAGE_W   = 4,
    localparam int unsigned CH_LANES  = MAX_N / NUM_SUBBLOCKS,
    localparam int unsigned NUM_STAGE = LOG_MAX_N
) (
    input  logic                                 clk_i,
    input  logic                                 rst_ni,
    input  logic     [  STAGE_W-1:0]             n_log2_i,
    input  logic     [NUM_PATHS-1:0]             active_i,
    input  logic                                 ch_we_i,
    input  logic     [  N_IDX_W-1:0]             ch_idx_i,
    input  llr_t     [ CH_LANES-1:0]             ch_llr_i,
    input  logic                                 flush_i,
    input  logic                                 step_valid_i,
    input  logic                                 step_g_i,
    input  logic                                 step_root_i,
    input  logic     [  STAGE_W-1:0]             step_stage_i,
    input  logic     [  CHUNK_W-1:0]             step_chunk_i,
    input  logic     [  STAGE_W-1:0]             next_stage_i,
    input  logic     [  CHUNK_W-1:0]             next_chunk_i,
    input  logic                                 next_root_i,
    input  logic     [NUM_PATHS-1:0][NUM_PE-1:0] step_beta_i,
    input  logic                                 copy_valid_i,
    input  logic     [NUM_PATHS-1:0][PATH_W-1:0] copy_parent_i,
    output logic                                 calc_valid_o,
    output logic                                 out_valid_o,
    output int_llr_t [NUM_PATHS-1:0][NUM_PE-1:0] out_llr_o
);
  `include "umt_assert.svh"

  typedef logic [NUM_PATHS-1:0][PATH_W-1:0] ptr_row_t;

  // channel bank
  int_llr_t [NUM_PE-1:0] ch_a;
  int_llr_t [NUM_PE-1:0] ch_b;

  umt_scl_pe_chan u_chan (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .n_log2_i    (n_log2_i),
      .we_i        (ch_we_i),
      .idx_i       (ch_idx_i),
      .llr_i       (ch_llr_i),
      .next_read_i (next_root_i),
      .next_chunk_i(next_chunk_i),
      .read_a_o    (ch_a),
      .read_b_o    (ch_b)
  );

  // step pipeline: the read stage selects the operands, the calc stage applies f or g
  logic calc_valid_q;
  logic [STAGE_W-1:0] calc_stage_q;
  logic [CHUNK_W-1:0] calc_chunk_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      calc_valid_q <= 1'b0;
    end else begin
      calc_valid_q <= step_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (step_valid_i) begin
      calc_stage_q <= step_stage_i;
      calc_chunk_q <= step_chunk_i;
    end
  end

  // path pointers
  ptr_row_t [NUM_STAGE-1:0] ptr_d, ptr_q;

  always_comb begin
    ptr_d = ptr_q;
    if (copy_valid_i) begin
      for (int unsigned stage = 1; stage < NUM_STAGE; stage++) begin
        for (int unsigned path = 0; path < NUM_PATHS; path++) begin
          ptr_d[stage][path] = ptr_q[stage][copy_parent_i[path][INDEX_W-1:0]];
        end
      end
    end
    if (step_valid_i) begin
      for (int unsigned stage = 1; stage < NUM_STAGE; stage++) begin
        if (step_stage_i == STAGE_W'(unsigned'(stage))) begin
          for (int unsigned path = 0; path < NUM_PATHS; path++) begin
            ptr_d[stage][path] = PATH_W'(path);
          end
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned stage = 0; stage < NUM_STAGE; stage++) begin
        for (int unsigned path = 0; path < NUM_PATHS; path++) begin
          ptr_q[stage][path] <= PATH_W'(path);
        end
      end
    end else begin
      ptr_q <= ptr_d;
    end
  end

  // The pointers of the read stage are registered from the next stage and the pointers'
  // next state, like the slices' own copies of the read stage, so the crossbar select
  // comes from a register and not from step_stage_i.
  logic [STAGE_W-1:0] next_read_stage;
  ptr_row_t read_ptr_d;
  ptr_row_t read_ptr_q;

  assign next_read_stage = next_stage_i + STAGE_W'(1'b1);

  always_comb begin
    read_ptr_d = ptr_d[0];
    for (int unsigned stage = 1; stage < NUM_STAGE; stage++) begin
      if (next_read_stage == STAGE_W'(unsigned'(stage))) begin
        read_ptr_d = ptr_d[stage];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned path = 0; path < NUM_PATHS; path++) begin
        read_ptr_q[path] <= PATH_W'(path);
      end
    end else begin
      read_ptr_q <= read_ptr_d;
    end
  end

  // path slices and crossbar
  int_llr_t [NUM_PATHS-1:0][NUM_PE-1:0] phys_a;
  int_llr_t [NUM_PATHS-1:0][NUM_PE-1:0] phys_b;
  int_llr_t [NUM_PATHS-1:0][NUM_PE-1:0] xbar_a;
  int_llr_t [NUM_PATHS-1:0][NUM_PE-1:0] xbar_b;

  for (genvar path = 0; path < NUM_PATHS; path++) begin : g_slice
    umt_scl_pe_xbar #(
        .NUM_PATHS(NUM_PATHS)
    ) u_xbar (
        .clk_i   (clk_i),
        .rst_ni  (rst_ni),
        .ptr_i   (read_ptr_q[path]),
        .phys_a_i(phys_a),
        .phys_b_i(phys_b),
        .a_o     (xbar_a[path]),
        .b_o     (xbar_b[path])
    );

    umt_scl_pe_path u_path (
        .clk_i       (clk_i),
        .rst_ni      (rst_ni),
        .step_valid_i(step_valid_i),
        .step_g_i    (step_g_i),
        .next_stage_i(next_stage_i),
        .next_chunk_i(next_chunk_i),
        .next_root_i (next_root_i),
        .read_a_o    (phys_a[path]),
        .read_b_o    (phys_b[path]),
        .xbar_a_i    (xbar_a[path]),
        .xbar_b_i    (xbar_b[path]),
        .ch_a_i      (ch_a),
        .ch_b_i      (ch_b),
        .calc_valid_i(calc_valid_q),
        .calc_stage_i(calc_stage_q),
        .calc_chunk_i(calc_chunk_q),
        .beta_i      (step_beta_i[path]),
        .out_llr_o   (out_llr_o[path])
    );
  end

  // output valid for the node units
  logic out_valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q <= 1'b0;
    end else begin
      out_valid_q <= calc_valid_q && !flush_i;
    end
  end

  assign calc_valid_o = calc_valid_q;
  assign out_valid_o  = out_valid_q;

`ifndef UMT_ASSERT_OFF
  logic [STAGE_W-1:0] read_stage;
  ptr_row_t read_ptr;

  assign read_stage = step_stage_i + STAGE_W'(1'b1);

  always_comb begin
    read_ptr = ptr_q[0];
    for (int unsigned stage = 1; stage < NUM_STAGE; stage++) begin
      if (read_stage == STAGE_W'(unsigned'(stage))) begin
        read_ptr = ptr_q[stage];
      end
    end
  end

  `UMT_ASSERT(read_ptr_copy, read_ptr_q == read_ptr)
  `UMT_ASSERT(channel_written_before_read, ch_we_i |=> !(step_valid_i && step_root_i))
  `UMT_ASSERT(code_size_held_for_read, step_valid_i && step_root_i |-> $stable(n_log2_i))

  // forward decision of the path slices
  logic forward;

  assign forward = calc_valid_q && !step_root_i && calc_stage_q == read_stage;

  // register copies in the path slices
  for (genvar path = 0; path < NUM_PATHS; path++) begin : g_copy_check
    `UMT_ASSERT(mem_stage_copy, g_slice[path].u_path.u_mem.read_stage_q == read_stage)
    `UMT_ASSERT(mem_chunk_copy, g_slice[path].u_path.u_mem.read_chunk_q == step_chunk_i)
    `UMT_ASSERT(lanes_stage_copy, g_slice[path].u_path.u_lanes.read_stage_q == read_stage)
    `UMT_ASSERT(lanes_root_copy, g_slice[path].u_path.u_lanes.root_q == step_root_i)
  end

  // every stage read by an active path must have been written in this decode
  logic [NUM_STAGE-1:1][NUM_PATHS-1:0] written_q;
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

  // pointers name paths of this array
  for (genvar path = 0; path < NUM_PATHS; path++) begin : g_parent_check
    `UMT_ASSERT(copy_parent_range, copy_valid_i |-> 32'(copy_parent_i[path]) < NUM_PATHS)
  end

  for (genvar stage = 1; stage < NUM_STAGE; stage++) begin : g_ptr_check
    for (genvar path = 0; path < NUM_PATHS; path++) begin : g_path
      `UMT_ASSERT(ptr_range, 32'(ptr_q[stage][path]) < NUM_PATHS)
      `UMT_ASSERT(
          ptr_names_written,
          stage_read[stage] && active_i[path] |-> written_q[stage][ptr_q[stage][path][INDEX_W-1:0]])
      `UMT_ASSERT(ptr_own_after_write,
                  $past(
                      step_valid_i && step_stage_i == STAGE_W'(unsigned'(stage)) && !copy_valid_i
                  ) |-> ptr_q[stage][path] == PATH_W'(unsigned'(path)))
    end
  end

  `UMT_ASSERT_INIT(paths_fit_pointer, NUM_PATHS >= 1 && NUM_PATHS <= 2 ** PATH_W)
  `UMT_ASSERT(step_stage_range, step_valid_i |-> step_stage_i < STAGE_W'(NUM_STAGE))
  `UMT_ASSERT(copy_not_in_step, !(copy_valid_i && (step_valid_i || calc_valid_q)))
  `UMT_ASSERT(forward_after_last_chunk,
              forward && read_stage == STAGE_W'(LOG_PE + 1) |-> calc_chunk_q == CHUNK_W'(1))
  `UMT_ASSERT(forward_not_needed,
              forward && read_stage > STAGE_W'(LOG_PE + 1)
              |-> calc_chunk_q != step_chunk_i
                  && calc_chunk_q != CHUNK_W'((32'd1 << (32'(read_stage) - 1 - LOG_PE)) + 32'(step_chunk_i)))
  `UMT_ASSERT(root_stage, step_valid_i |-> step_root_i == (read_stage == n_log2_i))
`endif

endmodule
