module umt_psum_xbar
  import umt_pkg::*;
#(
    localparam int unsigned PSUM_W = (32'd1 << LOG_MAX_N) - 1
) (
    input  logic                             clk_i,
    input  logic                             rst_ni,
    input  logic [   PATH_W-1:0]             ptr_i,
    input  logic [LIST_SIZE-1:0][PSUM_W-1:0] left_i,
    input  logic [LIST_SIZE-1:0][ MAX_K-1:0] info_i,
    output logic [   PSUM_W-1:0]             left_o,
    output logic [    MAX_K-1:0]             info_o
);
  `include "umt_assert.svh"

  assign left_o = left_i[ptr_i];
  assign info_o = info_i[ptr_i];

  `UMT_ASSERT_KNOWN(ptr_known, ptr_i)

endmodule
