module umt_regs_desc
  import umt_pkg::*;
#(
    localparam int unsigned WORD_W  = 2,
    localparam int unsigned INDEX_W = $clog2(NUM_DESC)
) (
    input  logic                clk_i,
    input  logic                rst_ni,
    input  logic                we_i,
    input  logic  [INDEX_W-1:0] wr_index_i,
    input  logic  [ WORD_W-1:0] wr_word_i,
    input  logic  [CINIT_W-1:0] wr_data_i,
    input  logic  [INDEX_W-1:0] rd_index_i,
    output desc_t               rd_desc_o,
    input  logic  [INDEX_W-1:0] act_index_i,
    output desc_t               act_desc_o
);
  `include "umt_assert.svh"

  localparam int unsigned DESC_BITS = $bits(desc_t);

  // descriptor words
  localparam logic [WORD_W-1:0] DESC_WORD_FLAGS = 2'd0;
  localparam logic [WORD_W-1:0] DESC_WORD_SIZES = 2'd1;
  localparam logic [WORD_W-1:0] DESC_WORD_CINIT = 2'd2;
  localparam logic [WORD_W-1:0] DESC_WORD_CANDS = 2'd3;

  desc_t [NUM_DESC-1:0] desc_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      desc_q <= '0;
    end else if (we_i) begin
      case (wr_word_i)
        DESC_WORD_FLAGS: begin
          desc_q[wr_index_i].valid <= wr_data_i[0];
          desc_q[wr_index_i].two_sizes <= wr_data_i[1];
          desc_q[wr_index_i].pbch <= wr_data_i[2];
          desc_q[wr_index_i].cell_id <= wr_data_i[6:4];
          desc_q[wr_index_i].rnti_set <= wr_data_i[11:8];
        end
        DESC_WORD_SIZES: begin
          desc_q[wr_index_i].dci_size0 <= wr_data_i[7:0];
          desc_q[wr_index_i].dci_size1 <= wr_data_i[15:8];
          desc_q[wr_index_i].v_mask <= wr_data_i[23:16];
        end
        DESC_WORD_CINIT: begin
          desc_q[wr_index_i].cinit <= wr_data_i[30:0];
        end
        DESC_WORD_CANDS: begin
          desc_q[wr_index_i].cand_first <= wr_data_i[7:0];
          desc_q[wr_index_i].cand_count <= wr_data_i[16:8];
        end
        default: ;
      endcase
    end
  end

  // register port read
  desc_t rd_desc_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_desc_q <= '0;
    end else begin
      rd_desc_q <= desc_q[rd_index_i];
    end
  end

  assign rd_desc_o  = rd_desc_q;
  assign act_desc_o = desc_q[act_index_i];

  `UMT_ASSERT_INIT(desc_copy_flops, DESC_BITS * NUM_DESC <= 4096)

endmodule
