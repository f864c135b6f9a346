module umt_scl_pe_lanes
  import umt_pkg::*;
#(
    localparam int unsigned LOG_PE  = $clog2(NUM_PE),
    localparam int unsigned STAGE_W = 4
) (
    input  logic                   clk_i,
    input  logic                   rst_ni,
    input  logic                   step_valid_i,
    input  logic                   step_g_i,
    input  logic     [STAGE_W-1:0] next_stage_i,
    input  logic                   next_root_i,
    input  int_llr_t [ NUM_PE-1:0] xbar_a_i,
    input  int_llr_t [ NUM_PE-1:0] xbar_b_i,
    input  int_llr_t [ NUM_PE-1:0] ch_a_i,
    input  int_llr_t [ NUM_PE-1:0] ch_b_i,
    input  logic                   calc_valid_i,
    input  logic     [STAGE_W-1:0] calc_stage_i,
    input  logic     [ NUM_PE-1:0] beta_i,
    output int_llr_t [ NUM_PE-1:0] calc_llr_o,
    output int_llr_t [ NUM_PE-1:0] out_llr_o
);
  `include "umt_assert.svh"

  localparam int unsigned ABS_W = INT_LLR_W - 1;
  localparam int unsigned SUM_W = INT_LLR_W + 1;
  localparam int signed SAT_HI = INT_LLR_MAX;
  localparam int signed SAT_LO = -INT_LLR_MAX;

  int_llr_t [NUM_PE-1:0] pe_out;

  // Own copies of the read stage and root flag, registered from the controller's next
  // state so that no single flop drives the operand multiplexers of every path.
  logic [STAGE_W-1:0] read_stage_q;
  logic root_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_stage_q <= STAGE_W'(1'b1);
      root_q <= 1'b0;
    end else begin
      read_stage_q <= next_stage_i + STAGE_W'(1'b1);
      root_q <= next_root_i;
    end
  end

  // The child step follows the step that writes its stage, and that write is still in
  // the calc stage. Its output is forwarded for the chunks that are not yet in memory
  // (the whole stage up to NUM_PE positions, the upper half at 2 NUM_PE). Pointers of a
  // stage just written name their own path, so the forward needs no crossbar.
  logic forward;
  logic forward_a;
  logic forward_b;

  assign forward = calc_valid_i && !root_q && calc_stage_i == read_stage_q;
  assign forward_a = forward && read_stage_q <= STAGE_W'(LOG_PE);
  assign forward_b = forward && read_stage_q <= STAGE_W'(LOG_PE + 1);

  // forwarded calc output, placed as the read of the stage being written
  int_llr_t [NUM_PE-1:0] fwd_a;
  int_llr_t [NUM_PE-1:0] fwd_b;

  always_comb begin
    fwd_a = '0;
    fwd_b = '0;
    for (int unsigned stage = 1; stage <= LOG_PE + 1; stage++) begin
      if (calc_stage_i == STAGE_W'(stage)) begin
        for (int unsigned lane = 0; lane < NUM_PE; lane++) begin
          if (stage == LOG_PE + 1) begin
            fwd_b[lane] = pe_out[lane];
          end else if (lane < (32'd1 << (stage - 1))) begin
            fwd_a[lane] = pe_out[lane];
            fwd_b[lane] = pe_out[(32'd1<<(stage-1))+lane];
          end
        end
      end
    end
  end

  // operand registers
  int_llr_t [NUM_PE-1:0] in_a;
  int_llr_t [NUM_PE-1:0] in_b;
  int_llr_t [NUM_PE-1:0] calc_a_q;
  int_llr_t [NUM_PE-1:0] calc_b_q;

  always_comb begin
    if (root_q) begin
      in_a = ch_a_i;
      in_b = ch_b_i;
    end else begin
      in_a = forward_a ? fwd_a : xbar_a_i;
      in_b = forward_b ? fwd_b : xbar_b_i;
    end
  end

  // Each path keeps its own copy of the g flag to avoid one flop driving every lane
  // of the array.
  logic calc_g_q;

  always_ff @(posedge clk_i) begin
    if (step_valid_i) begin
      calc_g_q <= step_g_i;
      calc_a_q <= in_a;
      calc_b_q <= in_b;
    end
  end

  function automatic int_llr_t saturate(logic signed [SUM_W-1:0] sum);
    if (sum > SUM_W'(SAT_HI)) begin
      return INT_LLR_W'(SAT_HI);
    end else if (sum < SUM_W'(SAT_LO)) begin
      return INT_LLR_W'(SAT_LO);
    end
    return INT_LLR_W'(sum);
  endfunction

  // Both g results are formed before the beta select, so the partial-sum bit, which
  // arrives from umt_psum at a port of this unit, passes through the last multiplexer only.
  always_comb begin
    logic [ABS_W-1:0] mag_a;
    logic [ABS_W-1:0] mag_b;
    logic [ABS_W-1:0] mag_min;
    int_llr_t f_out;
    int_llr_t g_plus;
    int_llr_t g_minus;

    pe_out  = '0;
    mag_a   = '0;
    mag_b   = '0;
    mag_min = '0;
    f_out   = '0;
    g_plus  = '0;
    g_minus = '0;
    for (int unsigned lane = 0; lane < NUM_PE; lane++) begin
      mag_a   = ABS_W'($unsigned((calc_a_q[lane] < 0) ? -calc_a_q[lane] : calc_a_q[lane]));
      mag_b   = ABS_W'($unsigned((calc_b_q[lane] < 0) ? -calc_b_q[lane] : calc_b_q[lane]));
      mag_min = (mag_b < mag_a) ? mag_b : mag_a;
      if (calc_a_q[lane][INT_LLR_W-1] ^ calc_b_q[lane][INT_LLR_W-1]) begin
        f_out = -$signed({1'b0, mag_min});
      end else begin
        f_out = $signed({1'b0, mag_min});
      end

      g_plus  = saturate(SUM_W'(calc_b_q[lane]) + SUM_W'(calc_a_q[lane]));
      g_minus = saturate(SUM_W'(calc_b_q[lane]) - SUM_W'(calc_a_q[lane]));

      if (!calc_g_q) begin
        pe_out[lane] = f_out;
      end else if (beta_i[lane]) begin
        pe_out[lane] = g_minus;
      end else begin
        pe_out[lane] = g_plus;
      end
    end
  end

  // output register for the node units
  int_llr_t [NUM_PE-1:0] out_llr_q;

  always_ff @(posedge clk_i) begin
    if (calc_valid_i) begin
      out_llr_q <= pe_out;
    end
  end

  assign calc_llr_o = pe_out;
  assign out_llr_o  = out_llr_q;

  `UMT_ASSERT(forward_a_within_b, forward_a |-> forward_b)
  `UMT_ASSERT(root_not_forwarded, root_q |-> !forward_b)

endmodule
