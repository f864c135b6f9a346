module umt_llr_in
  import umt_pkg::*;
(
    input  logic                                        clk_i,
    input  logic                                        rst_ni,
    input  logic                                        slot_tick_i,
    input  logic                                        enable_i,
    input  coreset_t  [  NUM_CELLS-1:0]                 coreset_i,
    input  coreset_t  [  NUM_CELLS-1:0]                 coreset_next_i,
    input  logic                                        s_axis_tvalid_i,
    output logic                                        s_axis_tready_o,
    input  logic      [     BEAT_W-1:0]                 s_axis_tdata_i,
    input  logic      [            3:0]                 s_axis_tuser_i,
    input  logic                                        s_axis_tlast_i,
    output logic      [    NUM_ERR-1:0]                 err_set_o,
    output coreset_t  [  NUM_CELLS-1:0]                 dec_coreset_o,
    output logic      [  BANK_CCES-1:0]                 cce_valid_o,
    output logic      [  BANK_CCES-1:0]                 cce_zero_o,
    output logic      [  BANK_CCES-1:0]                 cce_sat_o,
    input  logic      [NUM_ENGINES-1:0]                 rd_req_i,
    input  logic      [NUM_ENGINES-1:0][REG_ADDR_W-1:0] rd_addr_i,
    output logic      [NUM_ENGINES-1:0]                 rd_gnt_o,
    output logic      [NUM_ENGINES-1:0]                 rd_valid_o,
    output reg_word_t                                   rd_data_o
);
  `include "umt_assert.svh"

  localparam int unsigned NUM_BANKS = 2;
  localparam int unsigned JOIN_LANES = 2 * BEAT_LLRS;
  localparam int unsigned JOIN_W = JOIN_LANES * LLR_W;
  localparam int unsigned CARRY_CNT_W = $clog2(BEAT_LLRS + 1);
  localparam int unsigned REG_IDX_W = $clog2(REGS_PER_CCE);
  localparam int unsigned CELL_IDX_W = 3;
  localparam int unsigned GCCE_W = CCE_CNT_W;
  localparam logic [REG_IDX_W-1:0] LAST_REG = REG_IDX_W'(REGS_PER_CCE - 1);
  localparam logic [LLR_W-1:0] LLR_POS_SAT = LLR_W'(unsigned'(LLR_MAX));
  localparam logic [LLR_W-1:0] LLR_NEG_SAT = ~LLR_POS_SAT + 1'b1;
  localparam logic [LLR_W-1:0] LLR_NEG_LIMIT = ~LLR_POS_SAT;

  typedef enum logic [1:0] {
    FRAME_HUNT,
    FRAME_IDLE,
    FRAME_OPEN,
    FRAME_DROP
  } frame_e;

  // stream port
  logic accept;

  assign s_axis_tready_o = enable_i;
  assign accept = s_axis_tvalid_i && s_axis_tready_o;

  // beat capture, clamp and per-lane flags
  logic beat_valid_q;
  logic [BEAT_W-1:0] beat_data_q;
  logic [BEAT_LLRS-1:0] beat_zero_q;
  logic [BEAT_LLRS-1:0] beat_sat_q;
  logic beat_sob_q;
  logic [CELL_IDX_W-1:0] beat_cell_q;
  logic beat_last_q;
  logic enable_q;
  logic [BEAT_W-1:0] clamped;
  logic [BEAT_LLRS-1:0][LLR_W-1:0] lane_llr;
  logic [BEAT_LLRS-1:0] lane_zero;
  logic [BEAT_LLRS-1:0] lane_sat;

  always_comb begin
    for (int unsigned lane = 0; lane < BEAT_LLRS; lane++) begin
      lane_llr[lane] = s_axis_tdata_i[lane*LLR_W+:LLR_W];
      lane_zero[lane] = (lane_llr[lane] == '0);
      lane_sat[lane] = (lane_llr[lane] == LLR_POS_SAT) || (lane_llr[lane] == LLR_NEG_SAT)
          || (lane_llr[lane] == LLR_NEG_LIMIT);
      clamped[lane*LLR_W+:LLR_W] = (lane_llr[lane] == LLR_NEG_LIMIT) ? LLR_NEG_SAT : lane_llr[lane];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      beat_valid_q <= 1'b0;
      enable_q <= 1'b0;
    end else begin
      beat_valid_q <= accept;
      enable_q <= enable_i;
    end
  end

  // the beat is captured in every cycle, so tvalid drives no enables
  always_ff @(posedge clk_i) begin
    beat_data_q <= clamped;
    beat_zero_q <= lane_zero;
    beat_sat_q  <= lane_sat;
    beat_sob_q  <= s_axis_tuser_i[0];
    beat_cell_q <= s_axis_tuser_i[3:1];
    beat_last_q <= s_axis_tlast_i;
  end

  // framing
  frame_e frame_d, frame_q;
  frame_e frame_now;
  logic   start_block;
  logic   write_beat;
  logic   cell_configured;
  logic   cell_kept;
  logic   beat_past;
  logic   err_range;
  logic   err_open_at_tick;
  logic   err_framing;
  logic [CCE_CNT_W-1:0] block_num_cce_d, block_num_cce_q;
  logic [CCE_CNT_W-1:0] cce_d, cce_q;
  logic [GCCE_W-1:0] gcce_d, gcce_q;
  logic [REG_IDX_W-1:0] reg_idx_d, reg_idx_q;
  logic [REG_ADDR_W-1:0] reg_addr_d, reg_addr_q;
  logic [3:0] start_base16;
  logic [CCE_CNT_W-1:0] start_num_cce;

  // a block that starts in the tick's cycle already uses the settings applied at that tick
  assign start_base16 = coreset_next_i[beat_cell_q].base16;
  assign start_num_cce = coreset_next_i[beat_cell_q].num_cce;
  assign cell_configured = (32'(beat_cell_q) < NUM_CELLS) && (start_num_cce != '0);
  assign cell_kept = cell_configured && !coreset_next_i[beat_cell_q].overlap;
  assign beat_past = (cce_q >= block_num_cce_q) || (gcce_q >= GCCE_W'(BANK_CCES));

  always_comb begin
    frame_now = frame_q;
    err_open_at_tick = 1'b0;
    if (slot_tick_i && ((frame_q == FRAME_OPEN) || (frame_q == FRAME_DROP))) begin
      frame_now = FRAME_DROP;
      err_open_at_tick = 1'b1;
    end

    frame_d = frame_now;
    start_block = 1'b0;
    write_beat = 1'b0;
    err_range = 1'b0;
    err_framing = 1'b0;

    if (beat_valid_q) begin
      case (frame_now)
        FRAME_HUNT: begin
          start_block = beat_sob_q;
        end
        FRAME_IDLE: begin
          start_block = beat_sob_q;
          if (!beat_sob_q) begin
            err_framing = 1'b1;
            frame_d = FRAME_HUNT;
          end
        end
        FRAME_OPEN: begin
          if (beat_sob_q) begin
            err_framing = 1'b1;
            start_block = 1'b1;
          end else begin
            write_beat = !beat_past;
            err_range  = beat_past;
            if (beat_last_q) begin
              frame_d = FRAME_IDLE;
            end
          end
        end
        FRAME_DROP: begin
          if (beat_sob_q) begin
            err_framing = 1'b1;
            start_block = 1'b1;
          end else if (beat_last_q) begin
            frame_d = FRAME_IDLE;
          end
        end
        default: ;
      endcase

      // a cell dropped for overlap is discarded without a range error
      if (start_block) begin
        write_beat = cell_kept;
        err_range  = !cell_configured;
        if (beat_last_q) begin
          frame_d = FRAME_IDLE;
        end else begin
          frame_d = cell_kept ? FRAME_OPEN : FRAME_DROP;
        end
      end
    end

    if (!enable_q) begin
      frame_d = FRAME_HUNT;
    end
  end

  // regroup beats into REG words, 9 beats make 8 REGs
  logic [CARRY_CNT_W-1:0] carry_cnt_d, carry_cnt_q;
  logic [BEAT_W-1:0] carry_d, carry_q;
  logic [BEAT_LLRS-1:0] carry_zero_d, carry_zero_q;
  logic [BEAT_LLRS-1:0] carry_sat_d, carry_sat_q;
  logic [CARRY_CNT_W-1:0] fill_cnt;
  logic [JOIN_W-1:0] joined;
  logic [JOIN_LANES-1:0] joined_zero;
  logic [JOIN_LANES-1:0] joined_sat;
  logic reg_done;
  logic reg_zero;
  logic reg_sat;
  reg_word_t reg_word;

  // a new block starts with an empty carry
  assign fill_cnt = start_block ? '0 : carry_cnt_q;
  assign joined = (JOIN_W'(beat_data_q) << (fill_cnt * LLR_W))
      | (start_block ? '0 : JOIN_W'(carry_q));
  assign joined_zero = (JOIN_LANES'(beat_zero_q) << fill_cnt)
      | (start_block ? '0 : JOIN_LANES'(carry_zero_q));
  assign joined_sat = (JOIN_LANES'(beat_sat_q) << fill_cnt)
      | (start_block ? '0 : JOIN_LANES'(carry_sat_q));
  assign reg_done = write_beat && (fill_cnt != '0);
  assign reg_word = joined[REG_WORD_W-1:0];
  assign reg_zero = &joined_zero[LLRS_PER_REG-1:0];
  assign reg_sat = &joined_sat[LLRS_PER_REG-1:0];

  always_comb begin
    carry_cnt_d = carry_cnt_q;
    carry_d = carry_q;
    carry_zero_d = carry_zero_q;
    carry_sat_d = carry_sat_q;
    if (write_beat) begin
      if (reg_done) begin
        carry_cnt_d = fill_cnt - CARRY_CNT_W'(LLRS_PER_REG - BEAT_LLRS);
        carry_d = BEAT_W'(joined >> REG_WORD_W);
        carry_zero_d = BEAT_LLRS'(joined_zero >> LLRS_PER_REG);
        carry_sat_d = BEAT_LLRS'(joined_sat >> LLRS_PER_REG);
      end else begin
        carry_cnt_d = CARRY_CNT_W'(BEAT_LLRS);
        carry_d = beat_data_q;
        carry_zero_d = beat_zero_q;
        carry_sat_d = beat_sat_q;
      end
    end
  end

  // position of the REG being filled
  logic zero_acc_d, zero_acc_q;
  logic sat_acc_d, sat_acc_q;
  logic cce_first_reg;
  logic cce_done;

  assign cce_first_reg = reg_done && (reg_idx_q == '0);
  assign cce_done = reg_done && (reg_idx_q == LAST_REG);

  always_comb begin
    block_num_cce_d = block_num_cce_q;
    cce_d = cce_q;
    gcce_d = gcce_q;
    reg_idx_d = reg_idx_q;
    reg_addr_d = reg_addr_q;
    zero_acc_d = zero_acc_q;
    sat_acc_d = sat_acc_q;

    if (start_block) begin
      block_num_cce_d = start_num_cce;
      cce_d = '0;
      gcce_d = GCCE_W'({start_base16, 4'b0000});
      reg_idx_d = '0;
      reg_addr_d = REG_ADDR_W'({start_base16, 6'b00_0000}) + REG_ADDR_W'({start_base16, 5'b0_0000});
    end else if (reg_done) begin
      reg_addr_d = reg_addr_q + 1'b1;
      zero_acc_d = cce_first_reg ? reg_zero : (zero_acc_q && reg_zero);
      sat_acc_d  = cce_first_reg ? reg_sat : (sat_acc_q && reg_sat);
      if (cce_done) begin
        reg_idx_d = '0;
        cce_d = cce_q + 1'b1;
        gcce_d = gcce_q + 1'b1;
      end else begin
        reg_idx_d = reg_idx_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      frame_q <= FRAME_HUNT;
      carry_cnt_q <= '0;
      block_num_cce_q <= '0;
      cce_q <= '0;
      gcce_q <= '0;
      reg_idx_q <= '0;
      reg_addr_q <= '0;
      zero_acc_q <= 1'b0;
      sat_acc_q <= 1'b0;
    end else begin
      frame_q <= frame_d;
      carry_cnt_q <= carry_cnt_d;
      block_num_cce_q <= block_num_cce_d;
      cce_q <= cce_d;
      gcce_q <= gcce_d;
      reg_idx_q <= reg_idx_d;
      reg_addr_q <= reg_addr_d;
      zero_acc_q <= zero_acc_d;
      sat_acc_q <= sat_acc_d;
    end
  end

  always_ff @(posedge clk_i) begin
    carry_q <= carry_d;
    carry_zero_q <= carry_zero_d;
    carry_sat_q <= carry_sat_d;
  end

  // bank roles and the decode bank's coreset copy
  logic dec_bank_q;
  coreset_t [NUM_CELLS-1:0] dec_coreset_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dec_bank_q <= 1'b0;
      dec_coreset_q <= '0;
    end else if (slot_tick_i) begin
      dec_bank_q <= !dec_bank_q;
      dec_coreset_q <= coreset_i;
    end
  end

  // CCE flags, the new fill bank is cleared at the tick
  logic [NUM_BANKS-1:0][BANK_CCES-1:0] cce_valid_q;
  logic [NUM_BANKS-1:0][BANK_CCES-1:0] cce_zero_q;
  logic [NUM_BANKS-1:0][BANK_CCES-1:0] cce_sat_q;
  logic fill_bank;
  logic [CCE_W-1:0] flag_cce;

  assign fill_bank = !dec_bank_q;
  assign flag_cce  = gcce_q[CCE_W-1:0];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cce_valid_q <= '0;
      cce_zero_q  <= '0;
      cce_sat_q   <= '0;
    end else begin
      if (cce_first_reg) begin
        cce_valid_q[fill_bank][flag_cce] <= 1'b0;
        cce_zero_q[fill_bank][flag_cce]  <= 1'b0;
        cce_sat_q[fill_bank][flag_cce]   <= 1'b0;
      end
      if (cce_done) begin
        cce_valid_q[fill_bank][flag_cce] <= 1'b1;
        cce_zero_q[fill_bank][flag_cce]  <= zero_acc_q && reg_zero;
        cce_sat_q[fill_bank][flag_cce]   <= sat_acc_q && reg_sat;
      end
      if (slot_tick_i) begin
        cce_valid_q[dec_bank_q] <= '0;
        cce_zero_q[dec_bank_q]  <= '0;
        cce_sat_q[dec_bank_q]   <= '0;
      end
    end
  end

  // read port arbitration
  logic [NUM_ENGINES-1:0] gnt;
  logic rd_en;
  logic [REG_ADDR_W-1:0] rd_addr;

  umt_arb_rr #(
      .N(NUM_ENGINES)
  ) u_arb (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .req_i(rd_req_i),
      .gnt_o(gnt),
      .advance_i(rd_en)
  );

  assign rd_en = |rd_req_i;

  always_comb begin
    rd_addr = '0;
    for (int unsigned engine = 0; engine < NUM_ENGINES; engine++) begin
      rd_addr |= gnt[engine] ? rd_addr_i[engine] : '0;
    end
  end

  // banks
  logic [NUM_BANKS-1:0] bank_req;
  logic [NUM_BANKS-1:0] bank_we;
  logic [NUM_BANKS-1:0][REG_ADDR_W-1:0] bank_addr;
  reg_word_t [NUM_BANKS-1:0] bank_rdata;

  for (genvar bank = 0; bank < NUM_BANKS; bank++) begin : g_bank
    logic decoding;

    assign decoding = (int'(dec_bank_q) == bank);
    assign bank_req[bank] = decoding ? rd_en : reg_done;
    assign bank_we[bank] = !decoding;
    assign bank_addr[bank] = decoding ? rd_addr : reg_addr_q;

    umt_ram_1p #(
        .WIDTH(REG_WORD_W),
        .DEPTH(BANK_REGS)
    ) u_ram (
        .clk_i(clk_i),
        .req_i(bank_req[bank]),
        .we_i(bank_we[bank]),
        .addr_i(bank_addr[bank]),
        .wdata_i(reg_word),
        .rdata_o(bank_rdata[bank])
    );
  end

  // read data, registered once after the RAM
  logic [NUM_ENGINES-1:0] gnt_q;
  logic [NUM_ENGINES-1:0] rd_valid_q;
  logic rd_bank_q;
  logic rd_pending_q;
  reg_word_t rd_data_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      gnt_q <= '0;
      rd_valid_q <= '0;
      rd_pending_q <= 1'b0;
      rd_bank_q <= 1'b0;
    end else begin
      gnt_q <= gnt;
      rd_valid_q <= gnt_q;
      rd_pending_q <= rd_en;
      if (rd_en) begin
        rd_bank_q <= dec_bank_q;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (rd_pending_q) begin
      rd_data_q <= bank_rdata[rd_bank_q];
    end
  end

  // errors
  logic [NUM_ERR-1:0] err_d, err_q;

  always_comb begin
    err_d = '0;
    err_d[ERR_STREAM_RANGE] = err_range;
    err_d[ERR_STREAM_OPEN_AT_TICK] = err_open_at_tick;
    err_d[ERR_STREAM_FRAMING] = err_framing;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      err_q <= '0;
    end else begin
      err_q <= err_d;
    end
  end

  // outputs
  assign err_set_o = err_q;
  assign dec_coreset_o = dec_coreset_q;
  assign cce_valid_o = cce_valid_q[dec_bank_q];
  assign cce_zero_o = cce_zero_q[dec_bank_q];
  assign cce_sat_o = cce_sat_q[dec_bank_q];
  assign rd_gnt_o = gnt;
  assign rd_valid_o = rd_valid_q;
  assign rd_data_o = rd_data_q;

  `UMT_ASSERT_INIT(read_latency, REG_RD_LAT == 2)
  `UMT_ASSERT_INIT(regs_per_beat, (LLRS_PER_REG > BEAT_LLRS) && (LLRS_PER_REG < 2 * BEAT_LLRS))
  `UMT_ASSERT_INIT(bank_addressable, BANK_REGS <= (1 << REG_ADDR_W))
  `UMT_ASSERT_INIT(cell_index_fits, NUM_CELLS <= (1 << CELL_IDX_W))

  `UMT_ASSERT(ready_follows_enable, s_axis_tready_o == enable_i)
  `UMT_ASSERT(beat_only_when_enabled, beat_valid_q |-> enable_q)
  `UMT_ASSERT(carry_even, !carry_cnt_q[0] && (carry_cnt_q <= CARRY_CNT_W'(BEAT_LLRS)))
  `UMT_ASSERT(write_in_range, reg_done |-> (32'(reg_addr_q) < BANK_REGS) && !gcce_q[CCE_W])
  `UMT_ASSERT(reg_index_range, reg_idx_q <= LAST_REG)
  `UMT_ASSERT(no_write_to_decode_bank, !(bank_req[dec_bank_q] && bank_we[dec_bank_q]))
  `UMT_ASSERT(no_read_of_fill_bank, !(bank_req[fill_bank] && !bank_we[fill_bank]))
  `UMT_ASSERT(grant_onehot, $onehot0(gnt))
  `UMT_ASSERT(grant_requested, (gnt & ~rd_req_i) == '0)
  `UMT_ASSERT(one_read_per_cycle, rd_en |-> $onehot(gnt))
  // $past reaches back across a reset, so the check starts two cycles after it
  `UMT_ASSERT(valid_after_grant, $past(rst_ni) && $past(rst_ni, 2) |-> rd_valid_o == $past(gnt, 2))
  `UMT_ASSERT(
      flags_need_valid,
      ((cce_zero_q[0] | cce_sat_q[0]) & ~cce_valid_q[0]) == '0 && ((cce_zero_q[1] | cce_sat_q[1]) & ~cce_valid_q[1]) == '0)
  `UMT_ASSERT(fill_bank_clear_after_tick, slot_tick_i |=> (cce_valid_q[fill_bank] == '0))
  `UMT_ASSERT_KNOWN(ready_known, s_axis_tready_o)
  `UMT_ASSERT_KNOWN(valid_known, rd_valid_o)

  `UMT_COVER(open_at_tick, err_open_at_tick)
  `UMT_COVER(overlap_block_dropped, start_block && cell_configured && !cell_kept)
  `UMT_COVER(sob_inside_block, err_framing && start_block)
  `UMT_COVER(beat_in_tick_cycle, beat_valid_q && slot_tick_i)
  `UMT_COVER(read_contention, rd_req_i != '0 && !$onehot(rd_req_i))

endmodule
