module umt_psum_info
  import umt_pkg::*;
#(
    localparam int unsigned LEN_W = $clog2(NODE_MAX_R1 + 1)
) (
    input  logic                                  clk_i,
    input  logic                                  rst_ni,
    input  logic                                  start_i,
    input  logic                                  upd_valid_i,
    input  logic [LIST_SIZE-1:0][     PATH_W-1:0] copy_ptr_i,
    input  logic [LIST_SIZE-1:0][NODE_MAX_R1-1:0] upd_info_i,
    input  logic [    LEN_W-1:0]                  upd_info_len_i,
    output logic [LIST_SIZE-1:0][      MAX_K-1:0] info_o,
    output logic [      K_W-1:0]                  info_count_o
);
  `include "umt_assert.svh"

  localparam int unsigned SHIFT_W = MAX_K + NODE_MAX_R1;

  logic [  K_W-1:0] info_count_q;
  logic [MAX_K-1:0] info_mask;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      info_count_q <= '0;
    end else if (start_i) begin
      info_count_q <= '0;
    end else if (upd_valid_i) begin
      info_count_q <= info_count_q + K_W'(upd_info_len_i);
    end
  end

  assign info_mask = MAX_K'(((SHIFT_W'(1'b1) << upd_info_len_i) - SHIFT_W'(1'b1)) << info_count_q);

  // parent copy and append
  logic [LIST_SIZE-1:0][MAX_K-1:0] info_q;
  logic [LIST_SIZE-1:0][MAX_K-1:0] info_d;

  always_comb begin
    info_d = info_q;
    if (upd_valid_i) begin
      for (int unsigned path = 0; path < LIST_SIZE; path++) begin
        info_d[path] = (info_q[copy_ptr_i[path]] & ~info_mask) |
            (MAX_K'(SHIFT_W'(upd_info_i[path]) << info_count_q) & info_mask);
      end
    end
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

  assign info_o = info_q;
  assign info_count_o = info_count_q;

  `UMT_ASSERT(info_in_range, upd_valid_i |-> 32'(info_count_q) + 32'(upd_info_len_i) <= MAX_K)

endmodule
