module umt_regs_status
  import umt_pkg::*;
(
    input  logic                        clk_i,
    input  logic                        rst_ni,
    input  slot_t                       slot_i,
    input  logic                        enable_i,
    input  logic                        busy_i,
    input  logic                        wr_fire_i,
    input  logic      [AXIL_ADDR_W-1:0] wr_addr_i,
    input  logic      [AXIL_DATA_W-1:0] wr_data_i,
    output logic                        wr_hit_o,
    output logic                        wr_error_o,
    input  logic      [AXIL_ADDR_W-1:0] rd_addr_i,
    output logic                        rd_hit_o,
    output logic      [AXIL_DATA_W-1:0] rd_data_o,
    input  logic      [    NUM_ERR-1:0] err_set_i,
    input  logic                        abort_rec_i,
    input  logic                        overrun_i,
    input  logic                        slot_end_i,
    input  ring_idx_t                   ring_wr_idx_i,
    input  ring_idx_t                   ring_issue_idx_i,
    input  logic                        wr_err_i,
    input  ring_idx_t                   wr_err_idx_i,
    output logic      [ AXI_ADDR_W-1:0] ring_base_o,
    output logic      [            4:0] ring_log2_o,
    output ring_idx_t                   ring_rd_idx_o,
    output logic                        ring_reset_o,
    output logic                        irq_o
);
  `include "umt_assert.svh"

  localparam int unsigned ERR_CODE_W = $bits(err_e);
  localparam int unsigned RING_BASE_LO_W = 27;
  localparam int unsigned RING_BASE_HI_W = AXI_ADDR_W - 32;
  localparam int unsigned RING_LOG2_W = 5;
  localparam int unsigned IRQ_W = 3;
  localparam logic [RING_LOG2_W-1:0] RING_LOG2_RESET = 5'd4;
  localparam logic [RING_LOG2_W-1:0] RING_LOG2_MIN = 5'd1;
  localparam logic [RING_LOG2_W-1:0] RING_LOG2_TOP = 5'(RING_LOG2_MAX);

  function automatic logic [ERR_CODE_W-1:0] lowest_code(logic [NUM_ERR-1:0] bits);
    logic [ERR_CODE_W-1:0] code;
    logic found;
    code  = '0;
    found = 1'b0;
    for (int unsigned i = 0; i < NUM_ERR; i++) begin
      if (bits[i] && !found) begin
        code  = ERR_CODE_W'(i);
        found = 1'b1;
      end
    end
    return code;
  endfunction

  logic [NUM_ERR-1:0] err_status_d, err_status_q;
  logic err_first_valid_d, err_first_valid_q;
  logic [ERR_CODE_W-1:0] err_first_code_d, err_first_code_q;
  slot_t err_first_slot_d, err_first_slot_q;
  logic [COUNT_W-1:0] abort_count_d, abort_count_q;
  logic [COUNT_W-1:0] overrun_count_d, overrun_count_q;
  logic slot_end_seen_d, slot_end_seen_q;
  logic fill_hit_d, fill_hit_q;
  logic [IRQ_W-1:0] irq_enable_d, irq_enable_q;
  logic irq_d, irq_q;
  logic [RING_BASE_LO_W-1:0] ring_base_lo_d, ring_base_lo_q;
  logic [RING_BASE_HI_W-1:0] ring_base_hi_d, ring_base_hi_q;
  logic [RING_LOG2_W-1:0] ring_log2_d, ring_log2_q;
  ring_idx_t ring_rd_idx_d, ring_rd_idx_q;
  ring_idx_t ring_irq_fill_d, ring_irq_fill_q;
  logic ring_err_valid_d, ring_err_valid_q;
  ring_idx_t ring_err_idx_d, ring_err_idx_q;
  logic ring_reset_d, ring_reset_q;

  // write decode
  logic wr_err_status;
  logic wr_abort_count;
  logic wr_overrun_count;
  logic wr_irq_status;
  logic wr_irq_enable;
  logic wr_ring_cfg;
  logic wr_ring_rd_idx;
  logic wr_ring_irq_fill;
  logic wr_read_only;
  logic ring_size_ok;
  logic applied;
  ring_idx_t ring_idx_mask;

  always_comb begin
    wr_err_status = 1'b0;
    wr_abort_count = 1'b0;
    wr_overrun_count = 1'b0;
    wr_irq_status = 1'b0;
    wr_irq_enable = 1'b0;
    wr_ring_cfg = 1'b0;
    wr_ring_rd_idx = 1'b0;
    wr_ring_irq_fill = 1'b0;
    wr_read_only = 1'b0;
    case (wr_addr_i)
      REG_ERR_STATUS: wr_err_status = 1'b1;
      REG_ERR_FIRST, REG_RING_WR_IDX, REG_RING_ERR_IDX, REG_RING_ISSUE_IDX: wr_read_only = 1'b1;
      REG_ABORT_COUNT: wr_abort_count = 1'b1;
      REG_OVERRUN_COUNT: wr_overrun_count = 1'b1;
      REG_IRQ_STATUS: wr_irq_status = 1'b1;
      REG_IRQ_ENABLE: wr_irq_enable = 1'b1;
      REG_RING_BASE_LO, REG_RING_BASE_HI, REG_RING_SIZE: wr_ring_cfg = 1'b1;
      REG_RING_RD_IDX: wr_ring_rd_idx = 1'b1;
      REG_RING_IRQ_FILL: wr_ring_irq_fill = 1'b1;
      default: ;
    endcase
  end

  assign wr_hit_o = wr_err_status || wr_abort_count || wr_overrun_count || wr_irq_status
      || wr_irq_enable || wr_ring_cfg || wr_ring_rd_idx || wr_ring_irq_fill || wr_read_only;

  // the ring moves only while the block is disabled and idle
  assign ring_size_ok = (wr_data_i[RING_LOG2_W-1:0] >= RING_LOG2_MIN)
      && (wr_data_i[RING_LOG2_W-1:0] <= RING_LOG2_TOP);
  assign wr_error_o = wr_ring_cfg
      && (enable_i || busy_i || ((wr_addr_i == REG_RING_SIZE) && !ring_size_ok));
  assign applied = wr_fire_i && !wr_error_o;
  assign ring_idx_mask = ring_idx_t'((18'd2 << ring_log2_q) - 18'd1);

  // sticky errors and first error, clears before same-cycle sets
  logic [NUM_ERR-1:0] err_clear;
  logic [NUM_ERR-1:0] err_kept;

  assign err_clear = (applied && wr_err_status) ? wr_data_i[NUM_ERR-1:0] : '0;
  assign err_kept  = err_status_q & ~err_clear;

  always_comb begin
    err_status_d = err_kept | err_set_i;
    err_first_valid_d = err_first_valid_q;
    err_first_code_d = err_first_code_q;
    err_first_slot_d = err_first_slot_q;
    if (err_kept == '0) begin
      err_first_valid_d = (err_set_i != '0);
      if (err_set_i != '0) begin
        err_first_code_d = lowest_code(err_set_i);
        err_first_slot_d = slot_i;
      end
    end

    ring_err_valid_d = ring_err_valid_q && !err_clear[ERR_AXI_WRITE];
    ring_err_idx_d   = ring_err_idx_q;
    if (wr_err_i && !ring_err_valid_d) begin
      ring_err_valid_d = 1'b1;
      ring_err_idx_d   = wr_err_idx_i;
    end
  end

  // counters, interrupt and ring registers
  always_comb begin
    abort_count_d = abort_count_q;
    overrun_count_d = overrun_count_q;
    slot_end_seen_d = slot_end_seen_q;
    irq_enable_d = irq_enable_q;
    ring_base_lo_d = ring_base_lo_q;
    ring_base_hi_d = ring_base_hi_q;
    ring_log2_d = ring_log2_q;
    ring_rd_idx_d = ring_rd_idx_q;
    ring_irq_fill_d = ring_irq_fill_q;
    ring_reset_d = 1'b0;

    if (applied) begin
      if (wr_abort_count) begin
        abort_count_d = '0;
      end
      if (wr_overrun_count) begin
        overrun_count_d = '0;
      end
      if (wr_irq_status && wr_data_i[0]) begin
        slot_end_seen_d = 1'b0;
      end
      if (wr_irq_enable) begin
        irq_enable_d = wr_data_i[IRQ_W-1:0];
      end
      if (wr_ring_cfg) begin
        case (wr_addr_i)
          REG_RING_BASE_LO: ring_base_lo_d = wr_data_i[31:5];
          REG_RING_BASE_HI: ring_base_hi_d = wr_data_i[RING_BASE_HI_W-1:0];
          default: ring_log2_d = wr_data_i[RING_LOG2_W-1:0];
        endcase
        ring_rd_idx_d = '0;
        ring_reset_d  = 1'b1;
      end
      if (wr_ring_rd_idx) begin
        ring_rd_idx_d = wr_data_i[RING_IDX_W-1:0] & ring_idx_mask;
      end
      if (wr_ring_irq_fill) begin
        ring_irq_fill_d = wr_data_i[RING_IDX_W-1:0];
      end
    end

    if (abort_rec_i && (abort_count_d != '1)) begin
      abort_count_d = abort_count_d + 1'b1;
    end
    if (overrun_i && (overrun_count_d != '1)) begin
      overrun_count_d = overrun_count_d + 1'b1;
    end
    if (slot_end_i) begin
      slot_end_seen_d = 1'b1;
    end
  end

  // fill compare registered ahead of the interrupt, to keep the subtract off the output
  ring_idx_t ring_fill;
  logic [IRQ_W-1:0] irq_status;

  assign ring_fill = (ring_wr_idx_i - ring_rd_idx_q) & ring_idx_mask;
  assign fill_hit_d = (ring_irq_fill_q != '0) && (ring_fill >= ring_irq_fill_q);
  assign irq_status = {(err_status_q != '0), fill_hit_q, slot_end_seen_q};
  assign irq_d = |(irq_status & irq_enable_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      err_status_q <= '0;
      err_first_valid_q <= 1'b0;
      err_first_code_q <= '0;
      err_first_slot_q <= '0;
      abort_count_q <= '0;
      overrun_count_q <= '0;
      slot_end_seen_q <= 1'b0;
      fill_hit_q <= 1'b0;
      irq_enable_q <= '0;
      irq_q <= 1'b0;
      ring_base_lo_q <= '0;
      ring_base_hi_q <= '0;
      ring_log2_q <= RING_LOG2_RESET;
      ring_rd_idx_q <= '0;
      ring_irq_fill_q <= '0;
      ring_err_valid_q <= 1'b0;
      ring_err_idx_q <= '0;
      ring_reset_q <= 1'b0;
    end else begin
      err_status_q <= err_status_d;
      err_first_valid_q <= err_first_valid_d;
      err_first_code_q <= err_first_code_d;
      err_first_slot_q <= err_first_slot_d;
      abort_count_q <= abort_count_d;
      overrun_count_q <= overrun_count_d;
      slot_end_seen_q <= slot_end_seen_d;
      fill_hit_q <= fill_hit_d;
      irq_enable_q <= irq_enable_d;
      irq_q <= irq_d;
      ring_base_lo_q <= ring_base_lo_d;
      ring_base_hi_q <= ring_base_hi_d;
      ring_log2_q <= ring_log2_d;
      ring_rd_idx_q <= ring_rd_idx_d;
      ring_irq_fill_q <= ring_irq_fill_d;
      ring_err_valid_q <= ring_err_valid_d;
      ring_err_idx_q <= ring_err_idx_d;
      ring_reset_q <= ring_reset_d;
    end
  end

  // read mux
  always_comb begin
    rd_data_o = '0;
    rd_hit_o  = 1'b1;
    case (rd_addr_i)
      REG_ERR_STATUS: rd_data_o[NUM_ERR-1:0] = err_status_q;
      REG_ERR_FIRST: begin
        rd_data_o[ERR_CODE_W-1:0] = err_first_code_q;
        rd_data_o[8] = err_first_valid_q;
        rd_data_o[31:16] = err_first_slot_q;
      end
      REG_ABORT_COUNT: rd_data_o[COUNT_W-1:0] = abort_count_q;
      REG_OVERRUN_COUNT: rd_data_o[COUNT_W-1:0] = overrun_count_q;
      REG_IRQ_STATUS: rd_data_o[IRQ_W-1:0] = irq_status;
      REG_IRQ_ENABLE: rd_data_o[IRQ_W-1:0] = irq_enable_q;
      REG_RING_BASE_LO: rd_data_o[31:5] = ring_base_lo_q;
      REG_RING_BASE_HI: rd_data_o[RING_BASE_HI_W-1:0] = ring_base_hi_q;
      REG_RING_SIZE: rd_data_o[RING_LOG2_W-1:0] = ring_log2_q;
      REG_RING_WR_IDX: rd_data_o[RING_IDX_W-1:0] = ring_wr_idx_i;
      REG_RING_RD_IDX: rd_data_o[RING_IDX_W-1:0] = ring_rd_idx_q;
      REG_RING_IRQ_FILL: rd_data_o[RING_IDX_W-1:0] = ring_irq_fill_q;
      REG_RING_ERR_IDX: begin
        rd_data_o[RING_IDX_W-1:0] = ring_err_idx_q;
        rd_data_o[31] = ring_err_valid_q;
      end
      REG_RING_ISSUE_IDX: rd_data_o[RING_IDX_W-1:0] = ring_issue_idx_i;
      default: rd_hit_o = 1'b0;
    endcase
  end

  assign ring_base_o = {ring_base_hi_q, ring_base_lo_q, 5'b0};
  assign ring_log2_o = ring_log2_q;
  assign ring_rd_idx_o = ring_rd_idx_q;
  assign ring_reset_o = ring_reset_q;
  assign irq_o = irq_q;

  `UMT_ASSERT(err_first_tracks_status, err_first_valid_q == (err_status_q != '0))
  `UMT_ASSERT(ring_rd_idx_masked, (ring_rd_idx_q & ~ring_idx_mask) == '0)
  `UMT_ASSERT(ring_log2_range, (ring_log2_q >= RING_LOG2_MIN) && (ring_log2_q <= RING_LOG2_TOP))
  `UMT_ASSERT_KNOWN(irq_known, irq_o)

  `UMT_COVER(error_with_clear, (err_clear != '0) && (err_set_i != '0))
  `UMT_COVER(count_with_clear, applied && wr_abort_count && abort_rec_i)

endmodule
