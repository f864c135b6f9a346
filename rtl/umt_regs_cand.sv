module umt_regs_cand
  import umt_pkg::*;
#(
    localparam int unsigned INDEX_W = $clog2(NUM_CAND),
    localparam int unsigned DATA_W  = $bits(cand_t)
) (
    input  logic                clk_i,
    input  logic                rst_ni,
    input  logic                we_i,
    input  logic  [INDEX_W-1:0] wr_index_i,
    input  logic  [ DATA_W-1:0] wr_data_i,
    input  logic  [INDEX_W-1:0] rd_index_i,
    output cand_t               rd_cand_o,
    input  logic  [INDEX_W-1:0] act_index_i,
    output cand_t               act_cand_o
);
  `include "umt_assert.svh"

  // one copy of the table
  cand_t [NUM_CAND-1:0] cand_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cand_q <= '0;
    end else if (we_i) begin
      cand_q[wr_index_i].first_cce <= wr_data_i[7:0];
      cand_q[wr_index_i].al <= al_e'(wr_data_i[10:8]);
    end
  end

  // register port read
  cand_t rd_cand_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_cand_q <= '0;
    end else begin
      rd_cand_q <= cand_q[rd_index_i];
    end
  end

  assign rd_cand_o  = rd_cand_q;
  assign act_cand_o = cand_q[act_index_i];

  `UMT_ASSERT_INIT(cand_copy_flops, DATA_W * NUM_CAND <= 4096)

endmodule
