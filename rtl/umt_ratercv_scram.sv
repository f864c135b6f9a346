module umt_ratercv_scram
  import umt_pkg::*;
  import umt_tables_pkg::*;
(
    input  logic                    clk_i,
    input  logic                    rst_ni,
    input  logic                    load_i,
    input  logic [     CINIT_W-1:0] cinit_i,
    input  logic [         V_W-1:0] v_i,
    input  logic                    advance_i,
    output logic [LLRS_PER_REG-1:0] bits_o
);
  `include "umt_assert.svh"

  localparam int unsigned STATE_W = 31;

  typedef logic [STATE_W-1:0] state_t;
  typedef logic [STATE_W-1:0][STATE_W-1:0] matrix_t;

  // state bit i holds x(n + i)
  function automatic state_t x1_step(state_t s);
    return {s[3] ^ s[0], s[STATE_W-1:1]};
  endfunction

  function automatic state_t x2_step(state_t s);
    return {s[3] ^ s[2] ^ s[1] ^ s[0], s[STATE_W-1:1]};
  endfunction

  // column j is the image of state bit j
  function automatic matrix_t x1_matrix(int unsigned steps);
    matrix_t m;
    for (int unsigned j = 0; j < STATE_W; j++) begin
      m[j] = state_t'(1) << j;
      for (int unsigned i = 0; i < steps; i++) begin
        m[j] = x1_step(m[j]);
      end
    end
    return m;
  endfunction

  function automatic matrix_t x2_matrix(int unsigned steps);
    matrix_t m;
    for (int unsigned j = 0; j < STATE_W; j++) begin
      m[j] = state_t'(1) << j;
      for (int unsigned i = 0; i < steps; i++) begin
        m[j] = x2_step(m[j]);
      end
    end
    return m;
  endfunction

  function automatic state_t apply(matrix_t m, state_t s);
    state_t v = '0;
    for (int unsigned j = 0; j < STATE_W; j++) begin
      v = v ^ (m[j] & {STATE_W{s[j]}});
    end
    return v;
  endfunction

  localparam matrix_t X1_REG = x1_matrix(LLRS_PER_REG);
  localparam matrix_t X2_REG = x2_matrix(LLRS_PER_REG);

  // The start state is formed in the cycle after the load from registered c_init and v, to
  // keep the per-v matrix select off the job port. No REG returns that early.
  logic start_q;
  state_t cinit_q;
  logic [V_W-1:0] v_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      start_q <= 1'b0;
    end else begin
      start_q <= load_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (load_i) begin
      cinit_q <= state_t'(cinit_i);
      v_q <= v_i;
    end
  end

  state_t x1_d, x1_q;
  state_t x2_d, x2_q;

  always_comb begin
    x1_d = x1_q;
    x2_d = x2_q;
    if (start_q) begin
      x1_d = gold_x1_start(v_q);
      x2_d = apply(matrix_t'(gold_x2_advance(v_q)), cinit_q);
    end else if (advance_i) begin
      x1_d = apply(X1_REG, x1_q);
      x2_d = apply(X2_REG, x2_q);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      x1_q <= '0;
      x2_q <= '0;
    end else begin
      x1_q <= x1_d;
      x2_q <= x2_d;
    end
  end

  assign bits_o = x1_q[LLRS_PER_REG-1:0] ^ x2_q[LLRS_PER_REG-1:0];

  `UMT_ASSERT_KNOWN(load_known, load_i)
  `UMT_ASSERT_KNOWN(advance_known, advance_i)
  `UMT_ASSERT(no_load_and_advance, !(load_i && advance_i))
  `UMT_ASSERT(no_advance_before_start, start_q |-> !advance_i)
  `UMT_ASSERT_INIT(reg_fits_state, LLRS_PER_REG <= STATE_W)

endmodule
