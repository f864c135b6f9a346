module umt_regs
  import umt_pkg::*;
(
    input  logic                                          clk_i,
    input  logic                                          rst_ni,
    input  logic                                          slot_tick_i,
    input  logic                                          s_axil_awvalid_i,
    output logic                                          s_axil_awready_o,
    input  logic        [  AXIL_ADDR_W-1:0]               s_axil_awaddr_i,
    input  logic        [              2:0]               s_axil_awprot_i,
    input  logic                                          s_axil_wvalid_i,
    output logic                                          s_axil_wready_o,
    input  logic        [  AXIL_DATA_W-1:0]               s_axil_wdata_i,
    input  logic        [AXIL_DATA_W/8-1:0]               s_axil_wstrb_i,
    output logic                                          s_axil_bvalid_o,
    input  logic                                          s_axil_bready_i,
    output logic        [              1:0]               s_axil_bresp_o,
    input  logic                                          s_axil_arvalid_i,
    output logic                                          s_axil_arready_o,
    input  logic        [  AXIL_ADDR_W-1:0]               s_axil_araddr_i,
    input  logic        [              2:0]               s_axil_arprot_i,
    output logic                                          s_axil_rvalid_o,
    input  logic                                          s_axil_rready_i,
    output logic        [  AXIL_DATA_W-1:0]               s_axil_rdata_o,
    output logic        [              1:0]               s_axil_rresp_o,
    output logic                                          enable_o,
    input  logic                                          busy_i,
    output screen_cfg_t                                   screen_o,
    output slot_t                                         slot_o,
    output coreset_t    [    NUM_CELLS-1:0]               coreset_o,
    output coreset_t    [    NUM_CELLS-1:0]               coreset_next_o,
    output logic                                          act_valid_o,
    output slot_t                                         act_slot_o,
    output logic                                          late_valid_o,
    output slot_t                                         late_slot_o,
    input  logic        [       DESC_W-1:0]               desc_idx_i,
    output desc_t                                         desc_o,
    input  logic        [       CAND_W-1:0]               cand_idx_i,
    output cand_t                                         cand_o,
    output logic        [NUM_RNTI_SETS-1:0][NUM_RNTI-1:0] rnti_set_o,
    output rnti_entry_t [     NUM_RNTI-1:0]               rnti_pool_o,
    output logic        [   AXI_ADDR_W-1:0]               ring_base_o,
    output logic        [              4:0]               ring_log2_o,
    output ring_idx_t                                     ring_rd_idx_o,
    output logic                                          ring_reset_o,
    input  logic        [      NUM_ERR-1:0]               err_set_i,
    input  logic                                          abort_rec_i,
    input  logic                                          overrun_i,
    input  logic                                          slot_end_i,
    input  ring_idx_t                                     ring_wr_idx_i,
    input  ring_idx_t                                     ring_issue_idx_i,
    input  logic                                          wr_err_i,
    input  ring_idx_t                                     wr_err_idx_i,
    output logic                                          irq_o
);
  `include "umt_assert.svh"

  localparam int unsigned COPY_W = 2;
  localparam int unsigned WORD_W = 2;
  localparam int unsigned WORD_ADDR_W = AXIL_ADDR_W - 2;
  localparam int unsigned CELL_IDX_W = (NUM_CELLS > 1) ? $clog2(NUM_CELLS) : 1;

  localparam logic [AXIL_DATA_W-1:0] BUILD_VALUE = {
    8'(NUM_CAND / 4), 8'(NUM_DESC), 8'(NUM_PE), 4'(NUM_CELLS / 2), 1'b0, 3'(NUM_ENGINES)
  };

  // reset values
  localparam logic [THRESH_W-1:0] THRESH_RESET = 12'd48;
  localparam logic [7:0] MIN_MEAN_RESET = 8'd8;
  localparam logic [7:0] ZERO_MAX_RESET = 8'd64;
  localparam logic [7:0] BAL_BAND_RESET = 8'd128;

  // initial role of each table copy
  localparam logic [COPY_W-1:0] SHADOW_COPY_RESET = 2'd0;
  localparam logic [COPY_W-1:0] PENDING_COPY_RESET = 2'd1;
  localparam logic [COPY_W-1:0] ACTIVE_COPY_RESET = 2'd2;

  localparam logic [AXIL_ADDR_W-1:0] CORESET_END = CORESET_BASE + AXIL_ADDR_W'(16 * NUM_CELLS);
  localparam logic [AXIL_ADDR_W-1:0] DESC_END = DESC_BASE + AXIL_ADDR_W'(16 * NUM_DESC);
  localparam logic [AXIL_ADDR_W-1:0] CAND_END = CAND_BASE + AXIL_ADDR_W'(4 * NUM_CAND);
  localparam logic [AXIL_ADDR_W-1:0] RNTI_POOL_END = RNTI_POOL_BASE + AXIL_ADDR_W'(4 * NUM_RNTI);
  localparam logic [AXIL_ADDR_W-1:0] RNTI_SET_END = RNTI_SET_BASE + AXIL_ADDR_W'(4 * NUM_RNTI_SETS);

  typedef struct packed {
    logic coreset;
    logic desc;
    logic cand;
    logic rnti;
    logic rnti_set;
    logic [CAND_W-1:0] index;
    logic [WORD_W-1:0] word;
  } window_t;

  function automatic window_t decode_window(logic [AXIL_ADDR_W-1:0] addr);
    window_t win;
    logic [WORD_ADDR_W-1:0] word_addr;
    logic [WORD_ADDR_W-1:0] offset;
    win = '0;
    word_addr = addr[AXIL_ADDR_W-1:2];
    if (addr[1:0] == 2'b00) begin
      if ((addr >= CORESET_BASE) && (addr < CORESET_END) && !addr[3]) begin
        offset = word_addr - CORESET_BASE[AXIL_ADDR_W-1:2];
        win.coreset = 1'b1;
        win.index = CAND_W'(offset[WORD_ADDR_W-1:WORD_W]);
        win.word = offset[WORD_W-1:0];
      end
      if ((addr >= DESC_BASE) && (addr < DESC_END)) begin
        offset = word_addr - DESC_BASE[AXIL_ADDR_W-1:2];
        win.desc = 1'b1;
        win.index = CAND_W'(offset[WORD_ADDR_W-1:WORD_W]);
        win.word = offset[WORD_W-1:0];
      end
      if ((addr >= CAND_BASE) && (addr < CAND_END)) begin
        offset = word_addr - CAND_BASE[AXIL_ADDR_W-1:2];
        win.cand = 1'b1;
        win.index = CAND_W'(offset);
      end
      if ((addr >= RNTI_POOL_BASE) && (addr < RNTI_POOL_END)) begin
        offset = word_addr - RNTI_POOL_BASE[AXIL_ADDR_W-1:2];
        win.rnti = 1'b1;
        win.index = CAND_W'(offset);
      end
      if ((addr >= RNTI_SET_BASE) && (addr < RNTI_SET_END)) begin
        offset = word_addr - RNTI_SET_BASE[AXIL_ADDR_W-1:2];
        win.rnti_set = 1'b1;
        win.index = CAND_W'(offset);
      end
    end
    return win;
  endfunction

  // front end
  logic wr_fire;
  logic [AXIL_ADDR_W-1:0] wr_addr;
  logic [AXIL_DATA_W-1:0] wr_data;
  logic wr_strb_full;
  logic wr_error;
  logic [AXIL_ADDR_W-1:0] rd_addr;
  logic [AXIL_DATA_W-1:0] rd_word;
  logic rd_error_q;

  umt_regs_axil u_axil (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .s_axil_awvalid_i(s_axil_awvalid_i),
      .s_axil_awready_o(s_axil_awready_o),
      .s_axil_awaddr_i(s_axil_awaddr_i),
      .s_axil_wvalid_i(s_axil_wvalid_i),
      .s_axil_wready_o(s_axil_wready_o),
      .s_axil_wdata_i(s_axil_wdata_i),
      .s_axil_wstrb_i(s_axil_wstrb_i),
      .s_axil_bvalid_o(s_axil_bvalid_o),
      .s_axil_bready_i(s_axil_bready_i),
      .s_axil_bresp_o(s_axil_bresp_o),
      .s_axil_arvalid_i(s_axil_arvalid_i),
      .s_axil_arready_o(s_axil_arready_o),
      .s_axil_araddr_i(s_axil_araddr_i),
      .s_axil_rvalid_o(s_axil_rvalid_o),
      .s_axil_rready_i(s_axil_rready_i),
      .s_axil_rdata_o(s_axil_rdata_o),
      .s_axil_rresp_o(s_axil_rresp_o),
      .wr_fire_o(wr_fire),
      .wr_addr_o(wr_addr),
      .wr_data_o(wr_data),
      .wr_strb_full_o(wr_strb_full),
      .wr_error_i(wr_error),
      .rd_addr_o(rd_addr),
      .rd_data_i(rd_word),
      .rd_error_i(rd_error_q)
  );

  // registers
  logic enable_d, enable_q;
  logic dtx_enable_d, dtx_enable_q;
  slot_t slot_d, slot_q;
  logic commit_armed_d, commit_armed_q;
  logic commit_late_d, commit_late_q;
  slot_t commit_target_d, commit_target_q;
  logic pend_valid_d, pend_valid_q;
  slot_t pend_slot_d, pend_slot_q;
  logic act_valid_d, act_valid_q;
  slot_t act_slot_d, act_slot_q;
  logic [COPY_W-1:0] shadow_copy_d, shadow_copy_q;
  logic [COPY_W-1:0] pend_copy_d, pend_copy_q;
  logic [COPY_W-1:0] act_copy_d, act_copy_q;
  logic late_valid_d, late_valid_q;
  slot_t late_slot_d, late_slot_q;
  coreset_t [NUM_CELLS-1:0] cs_shadow_d, cs_shadow_q;
  coreset_t [NUM_CELLS-1:0] cs_work_d, cs_work_q;
  logic cs_armed_d, cs_armed_q;
  logic cs_due_d, cs_due_q;
  slot_t cs_target_d, cs_target_q;
  logic [THRESH_W-1:0] thresh_d, thresh_q;
  logic [7:0] min_mean_d, min_mean_q;
  logic [7:0] zero_max_d, zero_max_q;
  logic [7:0] bal_band_d, bal_band_q;

  // state after the tick, before this cycle's write
  slot_t slot_post;
  logic armed_post;
  logic pend_valid_post;
  slot_t pend_slot_post;
  logic act_valid_post;
  slot_t act_slot_post;
  logic [COPY_W-1:0] shadow_copy_post;
  logic [COPY_W-1:0] pend_copy_post;
  logic [COPY_W-1:0] act_copy_post;
  logic cs_apply;
  logic cs_armed_post;

  // table role rotation at the tick
  always_comb begin
    slot_post = slot_q;
    armed_post = commit_armed_q;
    pend_valid_post = pend_valid_q;
    pend_slot_post = pend_slot_q;
    act_valid_post = act_valid_q;
    act_slot_post = act_slot_q;
    shadow_copy_post = shadow_copy_q;
    pend_copy_post = pend_copy_q;
    act_copy_post = act_copy_q;

    if (slot_tick_i) begin
      slot_post = slot_q + 1'b1;
      armed_post = 1'b0;
      act_slot_post = slot_q;
      act_valid_post = 1'b0;
      if (commit_armed_q && commit_late_q) begin
        act_copy_post = shadow_copy_q;
        shadow_copy_post = act_copy_q;
        act_valid_post = 1'b1;
      end else begin
        pend_valid_post = 1'b0;
        if (pend_valid_q) begin
          act_copy_post  = pend_copy_q;
          pend_copy_post = act_copy_q;
          act_valid_post = 1'b1;
        end
        if (commit_armed_q) begin
          pend_copy_post   = shadow_copy_q;
          shadow_copy_post = pend_valid_q ? act_copy_q : pend_copy_q;
          pend_valid_post  = 1'b1;
          pend_slot_post   = commit_target_q;
        end
      end
    end
  end

  // coreset working set at the tick
  // The armed CORESET commit is compared with the next counter value a cycle ahead
  // (cs_due_q), so the tick reaches the working set and coreset_next_o through one gate
  // and the multiplexer only.
  assign cs_apply = slot_tick_i && cs_due_q;
  assign cs_armed_post = cs_armed_q && !cs_apply;

  // the shadow's overlap flags lag its ranges by a cycle, which is safe because the shadow
  // cannot change while a CORESET commit is armed
  logic [NUM_CELLS-1:0] cs_overlap;
  logic tick_q;
  logic [NUM_CELLS-1:0] work_overlap;
  logic err_overlap;

  assign cs_overlap = overlapped_cells(cs_shadow_q);

  // raised in the cycle after the tick, so ERR_FIRST records the slot that fills the bank
  always_comb begin
    for (int unsigned cell_index = 0; cell_index < NUM_CELLS; cell_index++) begin
      work_overlap[cell_index] = cs_work_q[cell_index].overlap;
    end
  end

  assign err_overlap = tick_q && (work_overlap != '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tick_q <= 1'b0;
    end else begin
      tick_q <= slot_tick_i;
    end
  end

  // write decode
  window_t wr_win;
  logic wr_ok;
  logic wr_table;
  logic table_we;
  logic cs_cfg_we;
  logic [CELL_IDX_W-1:0] cs_cell;
  logic wr_ctrl;
  logic wr_commit;
  logic wr_cs_commit;
  logic wr_thresh;
  logic wr_quality;
  logic wr_read_only;
  logic [NUM_ERR-1:0] err_local;
  slot_t wr_slot;
  slot_t wr_lead;
  slot_t wr_lead_next;
  logic commit_early_ok;
  logic commit_late_ok;
  logic cs_commit_ok;

  assign wr_win = decode_window(wr_addr);
  assign wr_ok = wr_fire && wr_strb_full;
  assign wr_slot = wr_data[SLOT_W-1:0];
  assign wr_table = wr_win.desc || wr_win.cand || wr_win.rnti || wr_win.rnti_set;
  assign cs_cell = wr_win.index[CELL_IDX_W-1:0];

  // A commit target is judged against the counter after the tick. The target's lead over
  // the counter is compared both with and without the tick, and the tick only picks the
  // result, so it stays off the compares on its way to the error registers.
  assign wr_lead = wr_slot - slot_q;
  assign wr_lead_next = wr_slot - slot_q - 1'b1;

  assign commit_early_ok = !armed_post &&
      (slot_tick_i ? (wr_lead_next == SLOT_W'(1)) : (wr_lead == SLOT_W'(1)));
  assign commit_late_ok = !armed_post && !pend_valid_post &&
      (slot_tick_i ? (wr_lead_next == '0) : (wr_lead == '0));
  assign cs_commit_ok = !cs_armed_post && (slot_tick_i ?
      ((wr_lead_next != '0) && !wr_lead_next[SLOT_W-1]) : ((wr_lead != '0) && !wr_lead[SLOT_W-1]));

  always_comb begin
    wr_ctrl = 1'b0;
    wr_commit = 1'b0;
    wr_cs_commit = 1'b0;
    wr_thresh = 1'b0;
    wr_quality = 1'b0;
    wr_read_only = 1'b0;
    case (wr_addr)
      REG_ID, REG_BUILD, REG_SLOT, REG_TABLE_STATUS: wr_read_only = 1'b1;
      REG_CTRL: wr_ctrl = 1'b1;
      REG_COMMIT: wr_commit = 1'b1;
      REG_CORESET_COMMIT: wr_cs_commit = 1'b1;
      REG_SCREEN_THRESH: wr_thresh = 1'b1;
      REG_SCREEN_QUALITY: wr_quality = 1'b1;
      default: ;
    endcase
  end

  // status, interrupt and ring registers
  logic status_wr_hit;
  logic status_wr_error;
  logic status_rd_hit;
  logic [AXIL_DATA_W-1:0] status_rd_data;
  logic [NUM_ERR-1:0] err_new;

  always_comb begin
    err_new = err_set_i | err_local;
    err_new[ERR_CELL_OVERLAP] = err_new[ERR_CELL_OVERLAP] || err_overlap;
  end

  umt_regs_status u_status (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .slot_i(slot_q),
      .enable_i(enable_q),
      .busy_i(busy_i),
      .wr_fire_i(wr_ok),
      .wr_addr_i(wr_addr),
      .wr_data_i(wr_data),
      .wr_hit_o(status_wr_hit),
      .wr_error_o(status_wr_error),
      .rd_addr_i(rd_addr),
      .rd_hit_o(status_rd_hit),
      .rd_data_o(status_rd_data),
      .err_set_i(err_new),
      .abort_rec_i(abort_rec_i),
      .overrun_i(overrun_i),
      .slot_end_i(slot_end_i),
      .ring_wr_idx_i(ring_wr_idx_i),
      .ring_issue_idx_i(ring_issue_idx_i),
      .wr_err_i(wr_err_i),
      .wr_err_idx_i(wr_err_idx_i),
      .ring_base_o(ring_base_o),
      .ring_log2_o(ring_log2_o),
      .ring_rd_idx_o(ring_rd_idx_o),
      .ring_reset_o(ring_reset_o),
      .irq_o(irq_o)
  );

  // refusals and their error codes
  always_comb begin
    err_local = '0;
    wr_error  = 1'b0;
    table_we  = 1'b0;
    cs_cfg_we = 1'b0;

    if (!wr_strb_full) begin
      wr_error = 1'b1;
    end else if (wr_table) begin
      if (armed_post) begin
        wr_error = 1'b1;
        err_local[ERR_TABLE_WR_ARMED] = 1'b1;
      end else begin
        table_we = 1'b1;
      end
    end else if (wr_win.coreset) begin
      if (cs_armed_post) begin
        wr_error = 1'b1;
        err_local[ERR_CORESET_WR_ARMED] = 1'b1;
      end else begin
        cs_cfg_we = 1'b1;
      end
    end else if (wr_commit) begin
      if (!commit_early_ok && !commit_late_ok) begin
        wr_error = 1'b1;
        err_local[ERR_LATE_COMMIT] = 1'b1;
      end
    end else if (wr_cs_commit) begin
      if (!cs_commit_ok) begin
        wr_error = 1'b1;
        err_local[ERR_CORESET_COMMIT] = 1'b1;
      end
    end else if (status_wr_hit) begin
      wr_error = status_wr_error;
    end else if (!(wr_ctrl || wr_thresh || wr_quality || wr_read_only)) begin
      wr_error = 1'b1;
    end

    if (!wr_fire) begin
      err_local = '0;
      wr_error  = 1'b0;
      table_we  = 1'b0;
      cs_cfg_we = 1'b0;
    end
  end

  // next state
  logic write_applied;

  assign write_applied = wr_ok && !wr_error;

  always_comb begin
    enable_d = enable_q;
    dtx_enable_d = dtx_enable_q;
    slot_d = slot_post;
    commit_armed_d = armed_post;
    commit_late_d = commit_late_q;
    commit_target_d = commit_target_q;
    pend_valid_d = pend_valid_post;
    pend_slot_d = pend_slot_post;
    act_valid_d = act_valid_post;
    act_slot_d = act_slot_post;
    shadow_copy_d = shadow_copy_post;
    pend_copy_d = pend_copy_post;
    act_copy_d = act_copy_post;
    late_valid_d = late_valid_q;
    late_slot_d = late_slot_q;
    cs_shadow_d = cs_shadow_q;
    for (int unsigned cell_index = 0; cell_index < NUM_CELLS; cell_index++) begin
      cs_shadow_d[cell_index].overlap = cs_overlap[cell_index];
    end
    cs_work_d = cs_apply ? cs_shadow_q : cs_work_q;
    cs_armed_d = cs_armed_post;
    cs_target_d = cs_target_q;
    thresh_d = thresh_q;
    min_mean_d = min_mean_q;
    zero_max_d = zero_max_q;
    bal_band_d = bal_band_q;

    // register writes
    if (write_applied) begin
      if (wr_ctrl) begin
        enable_d = wr_data[0];
        dtx_enable_d = wr_data[1];
      end
      if (wr_commit) begin
        commit_armed_d  = 1'b1;
        commit_late_d   = commit_late_ok;
        commit_target_d = wr_slot;
      end
      if (wr_cs_commit) begin
        cs_armed_d  = 1'b1;
        cs_target_d = wr_slot;
      end
      if (cs_cfg_we) begin
        if (wr_win.word == 2'd0) begin
          cs_shadow_d[cs_cell].base16  = wr_data[3:0];
          cs_shadow_d[cs_cell].num_cce = wr_data[16:8];
        end else begin
          cs_shadow_d[cs_cell].duration = wr_data[1:0];
          cs_shadow_d[cs_cell].interleaved = wr_data[4];
          cs_shadow_d[cs_cell].bundle_size = wr_data[10:8];
          cs_shadow_d[cs_cell].il_size = wr_data[14:12];
          cs_shadow_d[cs_cell].shift_index = wr_data[24:16];
          cs_shadow_d[cs_cell].pbch = wr_data[31];
        end
      end
      if (wr_thresh) begin
        thresh_d = wr_data[THRESH_W-1:0];
      end
      if (wr_quality) begin
        min_mean_d = wr_data[7:0];
        zero_max_d = wr_data[15:8];
        bal_band_d = wr_data[23:16];
      end
    end

    if (wr_fire && err_local[ERR_LATE_COMMIT]) begin
      late_valid_d = 1'b1;
      late_slot_d  = wr_slot;
    end

  end

  assign cs_due_d = cs_armed_d && (cs_target_d == slot_d + 1'b1);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      enable_q <= 1'b0;
      dtx_enable_q <= 1'b0;
      slot_q <= '0;
      commit_armed_q <= 1'b0;
      commit_late_q <= 1'b0;
      commit_target_q <= '0;
      pend_valid_q <= 1'b0;
      pend_slot_q <= '0;
      act_valid_q <= 1'b0;
      act_slot_q <= '0;
      shadow_copy_q <= SHADOW_COPY_RESET;
      pend_copy_q <= PENDING_COPY_RESET;
      act_copy_q <= ACTIVE_COPY_RESET;
      late_valid_q <= 1'b0;
      late_slot_q <= '0;
      cs_shadow_q <= '0;
      cs_work_q <= '0;
      cs_armed_q <= 1'b0;
      cs_due_q <= 1'b0;
      cs_target_q <= '0;
      thresh_q <= THRESH_RESET;
      min_mean_q <= MIN_MEAN_RESET;
      zero_max_q <= ZERO_MAX_RESET;
      bal_band_q <= BAL_BAND_RESET;
    end else begin
      enable_q <= enable_d;
      dtx_enable_q <= dtx_enable_d;
      slot_q <= slot_d;
      commit_armed_q <= commit_armed_d;
      commit_late_q <= commit_late_d;
      commit_target_q <= commit_target_d;
      pend_valid_q <= pend_valid_d;
      pend_slot_q <= pend_slot_d;
      act_valid_q <= act_valid_d;
      act_slot_q <= act_slot_d;
      shadow_copy_q <= shadow_copy_d;
      pend_copy_q <= pend_copy_d;
      act_copy_q <= act_copy_d;
      late_valid_q <= late_valid_d;
      late_slot_q <= late_slot_d;
      cs_shadow_q <= cs_shadow_d;
      cs_work_q <= cs_work_d;
      cs_armed_q <= cs_armed_d;
      cs_due_q <= cs_due_d;
      cs_target_q <= cs_target_d;
      thresh_q <= thresh_d;
      min_mean_q <= min_mean_d;
      zero_max_q <= zero_max_d;
      bal_band_q <= bal_band_d;
    end
  end

  // table copies
  window_t rd_win;
  logic [AXIL_DATA_W-1:0] table_rd_data;

  assign rd_win = decode_window(rd_addr);

  umt_regs_tables u_tables (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .write_copy_i(shadow_copy_post),
      .read_copy_i(shadow_copy_q),
      .active_copy_i(act_copy_q),
      .desc_we_i(table_we && wr_win.desc),
      .cand_we_i(table_we && wr_win.cand),
      .rnti_we_i(table_we && wr_win.rnti),
      .set_we_i(table_we && wr_win.rnti_set),
      .wr_index_i(wr_win.index),
      .wr_word_i(wr_win.word),
      .wr_data_i(wr_data[CINIT_W-1:0]),
      .desc_sel_i(rd_win.desc),
      .cand_sel_i(rd_win.cand),
      .rnti_sel_i(rd_win.rnti),
      .set_sel_i(rd_win.rnti_set),
      .rd_index_i(rd_win.index),
      .rd_word_i(rd_win.word),
      .rd_data_o(table_rd_data),
      .desc_idx_i(desc_idx_i),
      .desc_o(desc_o),
      .cand_idx_i(cand_idx_i),
      .cand_o(cand_o),
      .rnti_set_o(rnti_set_o),
      .rnti_pool_o(rnti_pool_o)
  );

  // read mux
  logic [AXIL_DATA_W-1:0] rd_data;
  logic rd_error;
  logic rd_table;
  coreset_t rd_coreset;

  assign rd_coreset = cs_shadow_q[rd_win.index[CELL_IDX_W-1:0]];

  // the drop flag is not a register field
  logic unused_overlap;
  assign unused_overlap = rd_coreset.overlap;

  always_comb begin
    rd_data  = '0;
    rd_error = 1'b0;
    rd_table = 1'b0;
    case (rd_addr)
      REG_ID: rd_data = ID_VALUE;
      REG_BUILD: rd_data = BUILD_VALUE;
      REG_CTRL: rd_data[1:0] = {dtx_enable_q, enable_q};
      REG_SLOT: rd_data[SLOT_W-1:0] = slot_q;
      REG_COMMIT: begin
        rd_data[31] = commit_armed_q;
        rd_data[SLOT_W-1:0] = commit_target_q;
      end
      REG_CORESET_COMMIT: begin
        rd_data[31] = cs_armed_q;
        rd_data[SLOT_W-1:0] = cs_target_q;
      end
      REG_TABLE_STATUS: begin
        rd_data[0] = commit_armed_q;
        rd_data[1] = pend_valid_q;
        rd_data[2] = cs_armed_q;
        rd_data[3] = act_valid_q;
        rd_data[4] = busy_i;
        rd_data[31:16] = pend_slot_q;
      end
      REG_SCREEN_THRESH: rd_data[THRESH_W-1:0] = thresh_q;
      REG_SCREEN_QUALITY: rd_data[23:0] = {bal_band_q, zero_max_q, min_mean_q};
      default: begin
        if (rd_win.coreset) begin
          if (rd_win.word == 2'd0) begin
            rd_data[3:0]  = rd_coreset.base16;
            rd_data[16:8] = rd_coreset.num_cce;
          end else begin
            rd_data[1:0] = rd_coreset.duration;
            rd_data[4] = rd_coreset.interleaved;
            rd_data[10:8] = rd_coreset.bundle_size;
            rd_data[14:12] = rd_coreset.il_size;
            rd_data[24:16] = rd_coreset.shift_index;
            rd_data[31] = rd_coreset.pbch;
          end
        end else if (rd_win.desc || rd_win.cand || rd_win.rnti || rd_win.rnti_set) begin
          rd_table = 1'b1;
        end else if (status_rd_hit) begin
          rd_data = status_rd_data;
        end else begin
          rd_error = 1'b1;
        end
      end
    endcase
  end

  // read word, a cycle after the handshake like the table word
  logic [AXIL_DATA_W-1:0] rd_data_q;
  logic rd_table_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_data_q  <= '0;
      rd_error_q <= 1'b0;
      rd_table_q <= 1'b0;
    end else begin
      rd_data_q  <= rd_data;
      rd_error_q <= rd_error;
      rd_table_q <= rd_table;
    end
  end

  assign rd_word = rd_table_q ? table_rd_data : rd_data_q;

  // outputs
  assign enable_o = enable_q;
  assign screen_o = '{
          thresh: thresh_q,
          min_mean: min_mean_q,
          zero_max: zero_max_q,
          bal_band: bal_band_q,
          dtx_enable: dtx_enable_q
      };
  assign slot_o = slot_q;
  assign coreset_o = cs_work_q;
  assign coreset_next_o = cs_work_d;
  assign act_valid_o = act_valid_q;
  assign act_slot_o = act_slot_q;
  assign late_valid_o = late_valid_q;
  assign late_slot_o = late_slot_q;

  // table roles and commit state
  slot_t cs_lead_q;
  slot_t lead_post;
  logic [NUM_CELLS-1:0] shadow_overlap;

  assign cs_lead_q = cs_target_q - slot_q;
  assign lead_post = wr_slot - slot_post;

  always_comb begin
    for (int unsigned cell_index = 0; cell_index < NUM_CELLS; cell_index++) begin
      shadow_overlap[cell_index] = cs_shadow_q[cell_index].overlap;
    end
  end

  `UMT_ASSERT(
      copy_roles_distinct,
      (shadow_copy_q != pend_copy_q) && (shadow_copy_q != act_copy_q) && (pend_copy_q != act_copy_q))
  `UMT_ASSERT(copy_roles_in_range,
              (shadow_copy_q < 2'd3) && (pend_copy_q < 2'd3) && (act_copy_q < 2'd3))
  `UMT_ASSERT(pending_is_filling_slot, pend_valid_q |-> (pend_slot_q == slot_q))
  `UMT_ASSERT(late_commit_without_pending, (commit_armed_q && commit_late_q) |-> !pend_valid_q)
  `UMT_ASSERT(armed_target_reachable,
              commit_armed_q |-> (commit_target_q == (commit_late_q ? slot_q : slot_q + 1'b1)))
  `UMT_ASSERT(coreset_target_ahead, cs_armed_q |-> (cs_lead_q != '0) && !cs_lead_q[SLOT_W-1])
  `UMT_ASSERT(overlap_settled_when_armed, cs_armed_q |-> (shadow_overlap == cs_overlap))
  `UMT_ASSERT(early_commit_judged,
              commit_early_ok == (!armed_post && (wr_slot == slot_post + 1'b1)))
  `UMT_ASSERT(late_commit_judged,
              commit_late_ok == (!armed_post && (wr_slot == slot_post) && !pend_valid_post))
  `UMT_ASSERT(coreset_commit_judged,
              cs_commit_ok == (!cs_armed_post && (lead_post != '0) && !lead_post[SLOT_W-1]))
  `UMT_ASSERT(coreset_due_next_slot, cs_due_q == (cs_armed_q && (cs_target_q == slot_q + 1'b1)))
  `UMT_ASSERT(table_we_not_armed, table_we |-> !armed_post)
  // protection bits are ignored, and only checked for unknown values
  `UMT_ASSERT(awprot_known, s_axil_awvalid_i |-> !$isunknown(s_axil_awprot_i))
  `UMT_ASSERT(arprot_known, s_axil_arvalid_i |-> !$isunknown(s_axil_arprot_i))
  `UMT_ASSERT_KNOWN(enable_known, enable_o)

  `UMT_COVER(commit_in_tick_cycle, wr_fire && wr_commit && slot_tick_i)
  `UMT_COVER(early_then_pending, slot_tick_i && commit_armed_q && !commit_late_q)
  `UMT_COVER(late_applied, slot_tick_i && commit_armed_q && commit_late_q)
  `UMT_COVER(pending_and_early, slot_tick_i && pend_valid_q && commit_armed_q)
  `UMT_COVER(table_refused, err_local[ERR_TABLE_WR_ARMED])
  `UMT_COVER(coreset_applied, cs_apply)
  `UMT_COVER(cell_overlap_raised, err_overlap)

endmodule
