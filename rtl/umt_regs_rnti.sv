module umt_regs_rnti
  import umt_pkg::*;
#(
    localparam int unsigned DATA_W = $bits(rnti_entry_t)
) (
    input  logic                                          clk_i,
    input  logic                                          rst_ni,
    input  logic                                          pool_we_i,
    input  logic                                          set_we_i,
    input  logic        [   RNTI_IDX_W-1:0]               wr_index_i,
    input  logic        [       DATA_W-1:0]               wr_data_i,
    input  logic        [   RNTI_IDX_W-1:0]               rd_index_i,
    output rnti_entry_t                                   rd_pool_o,
    output logic        [     NUM_RNTI-1:0]               rd_set_o,
    output rnti_entry_t [     NUM_RNTI-1:0]               pool_o,
    output logic        [NUM_RNTI_SETS-1:0][NUM_RNTI-1:0] set_o
);
  `include "umt_assert.svh"

  // pool and set masks
  rnti_entry_t [NUM_RNTI-1:0] pool_q;
  logic [NUM_RNTI_SETS-1:0][NUM_RNTI-1:0] set_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pool_q <= '0;
      set_q  <= '0;
    end else begin
      if (pool_we_i) begin
        pool_q[wr_index_i].value <= wr_data_i[15:0];
        pool_q[wr_index_i].valid <= wr_data_i[16];
      end
      if (set_we_i) begin
        set_q[wr_index_i] <= wr_data_i[NUM_RNTI-1:0];
      end
    end
  end

  // register port read
  rnti_entry_t rd_pool_q;
  logic [NUM_RNTI-1:0] rd_set_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_pool_q <= '0;
      rd_set_q  <= '0;
    end else begin
      rd_pool_q <= pool_q[rd_index_i];
      rd_set_q  <= set_q[rd_index_i];
    end
  end

  assign rd_pool_o = rd_pool_q;
  assign rd_set_o  = rd_set_q;
  assign pool_o    = pool_q;
  assign set_o     = set_q;

  `UMT_ASSERT_INIT(index_fits, (NUM_RNTI == (1 << RNTI_IDX_W)) && (NUM_RNTI_SETS == NUM_RNTI))
  `UMT_ASSERT(one_table_written, !(pool_we_i && set_we_i))

endmodule
