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

  localparam int unsigned SET_IDX_W = $clog2(NUM_RNTI_SETS);
  localparam int unsigned POOL_IDX_W = $clog2(NUM_RNTI);
  localparam int unsigned DESC_IDX_W = $clog2(NUM_DESC);
  localparam int unsigned CAND_IDX_W = $clog2(NUM_CAND);
  localparam int unsigned DESC_BITS = $bits(desc_t);
  localparam int unsigned CAND_BITS = $bits(cand_t);

  // descriptor words
  localparam logic [WORD_W-1:0] DESC_WORD_FLAGS = 2'd0;
  localparam logic [WORD_W-1:0] DESC_WORD_SIZES = 2'd1;
  localparam logic [WORD_W-1:0] DESC_WORD_CINIT = 2'd2;
  localparam logic [WORD_W-1:0] DESC_WORD_CANDS = 2'd3;

  desc_t [NUM_COPIES-1:0][NUM_DESC-1:0] desc_q;
  cand_t [NUM_COPIES-1:0][NUM_CAND-1:0] cand_q;
  rnti_entry_t [NUM_COPIES-1:0][NUM_RNTI-1:0] pool_q;
  logic [NUM_COPIES-1:0][NUM_RNTI_SETS-1:0][NUM_RNTI-1:0] set_q;

  logic [DESC_IDX_W-1:0] wr_desc;
  logic [CAND_IDX_W-1:0] wr_cand;
  logic [POOL_IDX_W-1:0] wr_pool;
  logic [SET_IDX_W-1:0] wr_set;

  // indices past a build's table size never reach the flops
  logic wr_desc_in_range;
  logic wr_cand_in_range;
  logic rd_desc_in_range;
  logic rd_cand_in_range;

  assign wr_desc_in_range = (32'(wr_index_i) < NUM_DESC);
  assign wr_cand_in_range = (32'(wr_index_i) < NUM_CAND);
  assign rd_desc_in_range = (32'(rd_index_i) < NUM_DESC);
  assign rd_cand_in_range = (32'(rd_index_i) < NUM_CAND);

  assign wr_desc = wr_index_i[DESC_IDX_W-1:0];
  assign wr_cand = wr_index_i[CAND_IDX_W-1:0];
  assign wr_pool = wr_index_i[POOL_IDX_W-1:0];
  assign wr_set = wr_index_i[SET_IDX_W-1:0];

  // shadow writes
  for (genvar k = 0; k < NUM_COPIES; k++) begin : g_copy
    logic write_here;

    assign write_here = (int'(write_copy_i) == k);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        desc_q[k] <= '0;
        cand_q[k] <= '0;
        pool_q[k] <= '0;
        set_q[k]  <= '0;
      end else if (write_here) begin
        if (desc_we_i && wr_desc_in_range) begin
          case (wr_word_i)
            DESC_WORD_FLAGS: begin
              desc_q[k][wr_desc].valid <= wr_data_i[0];
              desc_q[k][wr_desc].two_sizes <= wr_data_i[1];
              desc_q[k][wr_desc].cell_id <= wr_data_i[6:4];
              desc_q[k][wr_desc].rnti_set <= wr_data_i[11:8];
            end
            DESC_WORD_SIZES: begin
              desc_q[k][wr_desc].dci_size0 <= wr_data_i[7:0];
              desc_q[k][wr_desc].dci_size1 <= wr_data_i[15:8];
            end
            DESC_WORD_CINIT: begin
              desc_q[k][wr_desc].cinit <= wr_data_i[30:0];
            end
            DESC_WORD_CANDS: begin
              desc_q[k][wr_desc].cand_first <= wr_data_i[7:0];
              desc_q[k][wr_desc].cand_count <= wr_data_i[16:8];
            end
            default: ;
          endcase
        end
        if (cand_we_i && wr_cand_in_range) begin
          cand_q[k][wr_cand].first_cce <= wr_data_i[7:0];
          cand_q[k][wr_cand].al <= al_e'(wr_data_i[10:8]);
        end
        if (rnti_we_i) begin
          pool_q[k][wr_pool].value <= wr_data_i[15:0];
          pool_q[k][wr_pool].valid <= wr_data_i[16];
        end
        if (set_we_i) begin
          set_q[k][wr_set] <= wr_data_i[NUM_RNTI-1:0];
        end
      end
    end
  end

  // shadow read for the register port
  desc_t rd_desc;
  cand_t rd_cand;
  rnti_entry_t rd_pool;
  logic [NUM_RNTI-1:0] rd_set;

  assign rd_desc = desc_q[read_copy_i][rd_index_i[DESC_IDX_W-1:0]];
  assign rd_cand = cand_q[read_copy_i][rd_index_i[CAND_IDX_W-1:0]];
  assign rd_pool = pool_q[read_copy_i][rd_index_i[POOL_IDX_W-1:0]];
  assign rd_set  = set_q[read_copy_i][rd_index_i[SET_IDX_W-1:0]];

  always_comb begin
    rd_data_o = '0;
    if (desc_sel_i && rd_desc_in_range) begin
      case (rd_word_i)
        DESC_WORD_FLAGS: begin
          rd_data_o[0] = rd_desc.valid;
          rd_data_o[1] = rd_desc.two_sizes;
          rd_data_o[6:4] = rd_desc.cell_id;
          rd_data_o[11:8] = rd_desc.rnti_set;
        end
        DESC_WORD_SIZES: begin
          rd_data_o[7:0]  = rd_desc.dci_size0;
          rd_data_o[15:8] = rd_desc.dci_size1;
        end
        DESC_WORD_CINIT: rd_data_o[30:0] = rd_desc.cinit;
        DESC_WORD_CANDS: begin
          rd_data_o[7:0]  = rd_desc.cand_first;
          rd_data_o[16:8] = rd_desc.cand_count;
        end
        default: ;
      endcase
    end
    if (cand_sel_i && rd_cand_in_range) begin
      rd_data_o[7:0]  = rd_cand.first_cce;
      rd_data_o[10:8] = rd_cand.al;
    end
    if (rnti_sel_i) begin
      rd_data_o[15:0] = rd_pool.value;
      rd_data_o[16]   = rd_pool.valid;
    end
    if (set_sel_i) begin
      rd_data_o[NUM_RNTI-1:0] = rd_set;
    end
  end

  // active copy to the scheduler and engines, indexed inside each copy first
  desc_t [NUM_COPIES-1:0] act_desc;
  cand_t [NUM_COPIES-1:0] act_cand;
  logic desc_idx_in_range;
  logic cand_idx_in_range;

  assign desc_idx_in_range = (32'(desc_idx_i) < NUM_DESC);
  assign cand_idx_in_range = (32'(cand_idx_i) < NUM_CAND);

  for (genvar k = 0; k < NUM_COPIES; k++) begin : g_active
    assign act_desc[k] = desc_q[k][desc_idx_i[DESC_IDX_W-1:0]];
    assign act_cand[k] = cand_q[k][cand_idx_i[CAND_IDX_W-1:0]];
  end

  assign desc_o = desc_idx_in_range ? act_desc[active_copy_i] : '0;
  assign cand_o = cand_idx_in_range ? act_cand[active_copy_i] : '0;
  assign rnti_set_o = set_q[active_copy_i];
  assign rnti_pool_o = pool_q[active_copy_i];

  `UMT_ASSERT_INIT(desc_fits, NUM_DESC <= (1 << DESC_W))
  `UMT_ASSERT_INIT(cand_fits, NUM_CAND <= (1 << CAND_W))
  `UMT_ASSERT_INIT(desc_copy_flops, DESC_BITS * NUM_DESC <= 4096)
  `UMT_ASSERT_INIT(cand_copy_flops, CAND_BITS * NUM_CAND <= 4096)
  `UMT_ASSERT(
      copies_in_range,
      (write_copy_i < COPY_W'(NUM_COPIES)) && (read_copy_i < COPY_W'(NUM_COPIES)) && (active_copy_i < COPY_W'(NUM_COPIES)))
  `UMT_ASSERT(one_table_written, $onehot0({desc_we_i, cand_we_i, rnti_we_i, set_we_i}))

endmodule
