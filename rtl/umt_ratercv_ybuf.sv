module umt_ratercv_ybuf
  import umt_pkg::*;
(
    input  logic                     clk_i,
    input  logic                     rst_ni,
    input  logic  [             3:0] n_log2_i,
    input  logic                     wr_valid_i,
    input  logic  [     N_IDX_W-1:0] wr_base_i,
    input  logic  [LLRS_PER_REG-1:0] wr_first_i,
    input  llr_t  [LLRS_PER_REG-1:0] wr_llr_i,
    input  logic                     rd_valid_i,
    input  logic  [             4:0] rd_block_i,
    output logic                     rd_valid_o,
    output logic  [             4:0] rd_block_o,
    output ysum_t [   BEAT_LLRS-1:0] rd_y_o
);
  `include "umt_assert.svh"

  // 32 banks by the low index bits, so the 18 consecutive positions of a REG never collide
  localparam int unsigned BANKS = 32;
  localparam int unsigned BANK_W = 5;
  localparam int unsigned ROWS = MAX_N / BANKS;
  localparam int unsigned ROW_W = 4;
  localparam int unsigned LANE_W = LLR_W + 2;

  typedef logic [LANE_W-1:0] lane_t;

  logic [ROW_W-1:0] row_mask;

  always_comb begin
    case (n_log2_i)
      4'd7: row_mask = 4'd3;
      4'd8: row_mask = 4'd7;
      default: row_mask = 4'd15;
    endcase
  end

  // rotate the REG onto its banks
  lane_t rotate[BANK_W+1][BANKS];
  logic [BANK_W-1:0] rotate_by;

  assign rotate_by = wr_base_i[BANK_W-1:0];

  always_comb begin
    for (int unsigned b = 0; b < BANKS; b++) begin
      if (b < LLRS_PER_REG) begin
        rotate[0][b] = {1'b1, wr_first_i[b], wr_llr_i[b]};
      end else begin
        rotate[0][b] = '0;
      end
    end
    for (int unsigned level = 0; level < BANK_W; level++) begin
      for (int unsigned b = 0; b < BANKS; b++) begin
        if (rotate_by[level]) begin
          rotate[level+1][b] = rotate[level][(b-(1<<level))&(BANKS-1)];
        end else begin
          rotate[level+1][b] = rotate[level][b];
        end
      end
    end
  end

  logic [BANKS-1:0] wr_en_q;
  logic [BANKS-1:0] wr_first_q;
  llr_t wr_llr_q[BANKS];
  logic [ROW_W-1:0] wr_row_q[BANKS];
  logic [ROW_W-1:0] base_row;

  assign base_row = wr_base_i[BANK_W+:ROW_W];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_en_q <= '0;
    end else begin
      for (int unsigned b = 0; b < BANKS; b++) begin
        wr_en_q[b] <= wr_valid_i && rotate[BANK_W][b][LANE_W-1];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned b = 0; b < BANKS; b++) begin
      wr_first_q[b] <= rotate[BANK_W][b][LLR_W];
      wr_llr_q[b]   <= llr_t'(rotate[BANK_W][b][LLR_W-1:0]);
      if (BANK_W'(b) < rotate_by) begin
        wr_row_q[b] <= (base_row + 1'b1) & row_mask;
      end else begin
        wr_row_q[b] <= base_row;
      end
    end
  end

  // storage and read-modify-write
  // packed, so synthesis keeps it in flops instead of inferring a memory
  ysum_t [BANKS-1:0][ROWS-1:0] y_q;
  ysum_t bank_read[BANKS];
  logic [ROW_W-1:0] read_row[BANKS];
  logic [ROW_W-1:0] block_row;

  always_comb begin
    case (n_log2_i)
      4'd7: block_row = ROW_W'(rd_block_i[4:3]);
      4'd8: block_row = ROW_W'(rd_block_i[4:2]);
      default: block_row = ROW_W'(rd_block_i[4:1]);
    endcase
  end

  always_comb begin
    for (int unsigned b = 0; b < BANKS; b++) begin
      read_row[b]  = rd_valid_i ? block_row : wr_row_q[b];
      bank_read[b] = y_q[b][read_row[b]];
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned b = 0; b < BANKS; b++) begin
      if (wr_en_q[b]) begin
        if (wr_first_q[b]) begin
          y_q[b][wr_row_q[b]] <= ysum_t'(wr_llr_q[b]);
        end else begin
          y_q[b][wr_row_q[b]] <= bank_read[b] + ysum_t'(wr_llr_q[b]);
        end
      end
    end
  end

  // sub-block read, one row of every bank then the lanes of the block
  ysum_t read_q[BANKS];
  logic read_valid_q;
  logic [4:0] read_block_q;
  logic [BANK_W-1:0] lane_base;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_valid_q <= 1'b0;
      rd_valid_o   <= 1'b0;
    end else begin
      read_valid_q <= rd_valid_i;
      rd_valid_o   <= read_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (rd_valid_i) begin
      read_q <= bank_read;
      read_block_q <= rd_block_i;
    end
  end

  always_comb begin
    case (n_log2_i)
      4'd7: lane_base = {read_block_q[2:0], 2'b00};
      4'd8: lane_base = {read_block_q[1:0], 3'b000};
      default: lane_base = {read_block_q[0], 4'b0000};
    endcase
  end

  always_ff @(posedge clk_i) begin
    if (read_valid_q) begin
      rd_block_o <= read_block_q;
      for (int unsigned l = 0; l < BEAT_LLRS; l++) begin
        rd_y_o[l] <= read_q[lane_base+BANK_W'(l)];
      end
    end
  end

  `UMT_ASSERT_KNOWN(wr_valid_known, wr_valid_i)
  `UMT_ASSERT_KNOWN(rd_valid_known, rd_valid_i)
  `UMT_ASSERT(no_read_during_write, rd_valid_i |-> wr_en_q == '0)
  `UMT_ASSERT(base_in_code, wr_valid_i |-> (32'(wr_base_i) >> n_log2_i) == 0)
  `UMT_ASSERT_INIT(reg_fits_banks, LLRS_PER_REG <= BANKS)

endmodule
