module umt_scl_pe_xbar
  import umt_pkg::*;
(
    input  logic                                 clk_i,
    input  logic                                 rst_ni,
    input  logic     [   PATH_W-1:0]             ptr_i,
    input  int_llr_t [LIST_SIZE-1:0][NUM_PE-1:0] phys_a_i,
    input  int_llr_t [LIST_SIZE-1:0][NUM_PE-1:0] phys_b_i,
    output int_llr_t [   NUM_PE-1:0]             a_o,
    output int_llr_t [   NUM_PE-1:0]             b_o
);
  `include "umt_assert.svh"

  assign a_o = phys_a_i[ptr_i];
  assign b_o = phys_b_i[ptr_i];

  `UMT_ASSERT_KNOWN(ptr_known, ptr_i)

endmodule
