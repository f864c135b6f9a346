module umt_regs_tables
  import umt_pkg::*;
#(
    localparam int unsigned NUM_COPIES = 3,
    localparam int unsigned COPY_W = 2,
    localparam int unsigned WORD_W = 2
) (
    input  logic                                          clk_i,
    input  logic                                          rst_ni,
    input  logic        [       COPY_W-1:0]               write_copy_i,
    input  logic        [       COPY_W-1:0]               read_copy_i,
    input  logic        [       COPY_W-1:0]               active_copy_i,
    input  logic                                          desc_we_i,
    input  logic                                          cand_we_i,
    input  logic                                          rnti_we_i,
    input  logic                                          set_we_i,
    input  logic        [       CAND_W-1:0]               wr_index_i,
    input  logic        [       WORD_W-1:0]               wr_word_i,
    input  logic        [      CINIT_W-1:0]               wr_data_i,
    input  logic                                          desc_sel_i,
    input  logic                                          cand_sel_i,
    input  logic                                          rnti_sel_i,
    input  logic                                          set_sel_i,
    input  logic        [       CAND_W-1:0]               rd_index_i,
    input  logic        [       WORD_W-1:0]               rd_word_i,
    output logic        [  AXIL_DATA_W-1:0]               rd_data_o,
    input  logic        [       DESC_W-1:0]               desc_idx_i,
    output desc_t                                         desc_o,
    input  logic        [       CAND_W-1:0]               cand_idx_i,
    output cand_t                                         cand_o,
    output logic        [NUM_RNTI_SETS-1:0][NUM_RNTI-1:0] rnti_set_o,
    output rnti_entry_t [     NUM_RNTI-1:0]               rnti_pool_o
);
  `include "umt_assert.svh"

  localparam int unsigned DESC_IDX_W = $clog2(NUM_DESC);
  localparam int unsigned CAND_IDX_W = $clog2(NUM_CAND);
  localparam int unsigned CAND_BITS = $bits(cand_t);
  localparam int unsigned RNTI_BITS = $bits(rnti_entry_t);

  // descriptor words
  localparam logic [WORD_W-1:0] DESC_WORD_FLAGS = 2'd0;
  localparam logic [WORD_W-1:0] DESC_WORD_SIZES = 2'd1;
  localparam logic [WORD_W-1:0] DESC_WORD_CINIT = 2'd2;
  localparam logic [WORD_W-1:0] DESC_WORD_CANDS = 2'd3;

  // indices past a build's table size never reach the flops
  logic wr_desc_in_range;
  logic wr_cand_in_range;
  logic rd_desc_in_range;
  logic rd_cand_in_range;

  assign wr_desc_in_range = (32'(wr_index_i) < NUM_DESC);
  assign wr_cand_in_range = (32'(wr_index_i) < NUM_CAND);
  assign rd_desc_in_range = (32'(rd_index_i) < NUM_DESC);
  assign rd_cand_in_range = (32'(rd_index_i) < NUM_CAND);

  // one module per table and copy
  desc_t [NUM_COPIES-1:0] rd_desc_copy;
  cand_t [NUM_COPIES-1:0] rd_cand_copy;
  rnti_entry_t [NUM_COPIES-1:0] rd_pool_copy;
  logic [NUM_COPIES-1:0][NUM_RNTI-1:0] rd_set_copy;
  desc_t [NUM_COPIES-1:0] act_desc;
  cand_t [NUM_COPIES-1:0] act_cand;
  rnti_entry_t [NUM_COPIES-1:0][NUM_RNTI-1:0] pool_copy;
  logic [NUM_COPIES-1:0][NUM_RNTI_SETS-1:0][NUM_RNTI-1:0] set_copy;

  for (genvar k = 0; k < NUM_COPIES; k++) begin : g_copy
    logic write_here;

    assign write_here = (int'(write_copy_i) == k);

    umt_regs_desc u_desc (
        .clk_i(clk_i),
        .rst_ni(rst_ni),
        .we_i(write_here && desc_we_i && wr_desc_in_range),
        .wr_index_i(wr_index_i[DESC_IDX_W-1:0]),
        .wr_word_i(wr_word_i),
        .wr_data_i(wr_data_i),
        .rd_index_i(rd_index_i[DESC_IDX_W-1:0]),
        .rd_desc_o(rd_desc_copy[k]),
        .act_index_i(desc_idx_i[DESC_IDX_W-1:0]),
        .act_desc_o(act_desc[k])
    );

    umt_regs_cand u_cand (
        .clk_i(clk_i),
        .rst_ni(rst_ni),
        .we_i(write_here && cand_we_i && wr_cand_in_range),
        .wr_index_i(wr_index_i[CAND_IDX_W-1:0]),
        .wr_data_i(wr_data_i[CAND_BITS-1:0]),
        .rd_index_i(rd_index_i[CAND_IDX_W-1:0]),
        .rd_cand_o(rd_cand_copy[k]),
        .act_index_i(cand_idx_i[CAND_IDX_W-1:0]),
        .act_cand_o(act_cand[k])
    );

    umt_regs_rnti u_rnti (
        .clk_i(clk_i),
        .rst_ni(rst_ni),
        .pool_we_i(write_here && rnti_we_i),
        .set_we_i(write_here && set_we_i),
        .wr_index_i(wr_index_i[RNTI_IDX_W-1:0]),
        .wr_data_i(wr_data_i[RNTI_BITS-1:0]),
        .rd_index_i(rd_index_i[RNTI_IDX_W-1:0]),
        .rd_pool_o(rd_pool_copy[k]),
        .rd_set_o(rd_set_copy[k]),
        .pool_o(pool_copy[k]),
        .set_o(set_copy[k])
    );
  end

  // Every copy registers its read entry, so the read selects are registered beside it, and
  // rd_data_o follows rd_index_i by one cycle.
  logic [COPY_W-1:0] read_copy_q;
  logic desc_read_q;
  logic cand_read_q;
  logic rnti_read_q;
  logic set_read_q;
  logic [WORD_W-1:0] rd_word_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_copy_q <= '0;
      desc_read_q <= 1'b0;
      cand_read_q <= 1'b0;
      rnti_read_q <= 1'b0;
      set_read_q  <= 1'b0;
      rd_word_q   <= '0;
    end else begin
      read_copy_q <= read_copy_i;
      desc_read_q <= desc_sel_i && rd_desc_in_range;
      cand_read_q <= cand_sel_i && rd_cand_in_range;
      rnti_read_q <= rnti_sel_i;
      set_read_q  <= set_sel_i;
      rd_word_q   <= rd_word_i;
    end
  end

  // shadow read for the register port
  desc_t rd_desc;
  cand_t rd_cand;
  rnti_entry_t rd_pool;
  logic [NUM_RNTI-1:0] rd_set;

  assign rd_desc = rd_desc_copy[read_copy_q];
  assign rd_cand = rd_cand_copy[read_copy_q];
  assign rd_pool = rd_pool_copy[read_copy_q];
  assign rd_set  = rd_set_copy[read_copy_q];

  always_comb begin
    rd_data_o = '0;
    if (desc_read_q) begin
      case (rd_word_q)
        DESC_WORD_FLAGS: begin
          rd_data_o[0] = rd_desc.valid;
          rd_data_o[1] = rd_desc.two_sizes;
          rd_data_o[2] = rd_desc.pbch;
          rd_data_o[6:4] = rd_desc.cell_id;
          rd_data_o[11:8] = rd_desc.rnti_set;
        end
        DESC_WORD_SIZES: begin
          rd_data_o[7:0]   = rd_desc.dci_size0;
          rd_data_o[15:8]  = rd_desc.dci_size1;
          rd_data_o[23:16] = rd_desc.v_mask;
        end
        DESC_WORD_CINIT: rd_data_o[30:0] = rd_desc.cinit;
        DESC_WORD_CANDS: begin
          rd_data_o[7:0]  = rd_desc.cand_first;
          rd_data_o[16:8] = rd_desc.cand_count;
        end
        default: ;
      endcase
    end
    if (cand_read_q) begin
      rd_data_o[7:0]  = rd_cand.first_cce;
      rd_data_o[10:8] = rd_cand.al;
    end
    if (rnti_read_q) begin
      rd_data_o[15:0] = rd_pool.value;
      rd_data_o[16]   = rd_pool.valid;
    end
    if (set_read_q) begin
      rd_data_o[NUM_RNTI-1:0] = rd_set;
    end
  end

  // active copy to the scheduler and engines
  logic desc_idx_in_range;
  logic cand_idx_in_range;

  assign desc_idx_in_range = (32'(desc_idx_i) < NUM_DESC);
  assign cand_idx_in_range = (32'(cand_idx_i) < NUM_CAND);

  assign desc_o = desc_idx_in_range ? act_desc[active_copy_i] : '0;
  assign cand_o = cand_idx_in_range ? act_cand[active_copy_i] : '0;
  assign rnti_set_o = set_copy[active_copy_i];
  assign rnti_pool_o = pool_copy[active_copy_i];

  `UMT_ASSERT_INIT(desc_fits, NUM_DESC <= (1 << DESC_W))
  `UMT_ASSERT_INIT(cand_fits, NUM_CAND <= (1 << CAND_W))
  `UMT_ASSERT(
      copies_in_range,
      (write_copy_i < COPY_W'(NUM_COPIES)) && (read_copy_i < COPY_W'(NUM_COPIES)) && (active_copy_i < COPY_W'(NUM_COPIES)))
  `UMT_ASSERT(one_table_written, $onehot0({desc_we_i, cand_we_i, rnti_we_i, set_we_i}))
  `UMT_ASSERT(one_table_read, $onehot0({desc_sel_i, cand_sel_i, rnti_sel_i, set_sel_i}))

endmodule
