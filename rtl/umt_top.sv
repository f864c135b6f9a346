module umt_top
  import umt_pkg::*;
(
  input logic clk_i,
  input logic rst_ni,
  input logic slot_tick_i,
  output logic irq_o,

  input logic s_axil_awvalid_i,
  output logic s_axil_awready_o,
  input logic [AXIL_ADDR_W-1:0] s_axil_awaddr_i,
  input logic [2:0] s_axil_awprot_i,
  input logic s_axil_wvalid_i,
  output logic s_axil_wready_o,
  input logic [AXIL_DATA_W-1:0] s_axil_wdata_i,
  input logic [AXIL_DATA_W/8-1:0] s_axil_wstrb_i,
  output logic s_axil_bvalid_o,
  input logic s_axil_bready_i,
  output logic [1:0] s_axil_bresp_o,
  input logic s_axil_arvalid_i,
  output logic s_axil_arready_o,
  input logic [AXIL_ADDR_W-1:0] s_axil_araddr_i,
  input logic [2:0] s_axil_arprot_i,
  output logic s_axil_rvalid_o,
  input logic s_axil_rready_i,
  output logic [AXIL_DATA_W-1:0] s_axil_rdata_o,
  output logic [1:0] s_axil_rresp_o,

  input logic s_axis_tvalid_i,
  output logic s_axis_tready_o,
  input logic [BEAT_W-1:0] s_axis_tdata_i,
  input logic [3:0] s_axis_tuser_i,
  input logic s_axis_tlast_i,

  output logic m_axi_awvalid_o,
  input logic m_axi_awready_i,
  output logic [AXI_ID_W-1:0] m_axi_awid_o,
  output logic [AXI_ADDR_W-1:0] m_axi_awaddr_o,
  output logic [7:0] m_axi_awlen_o,
  output logic [2:0] m_axi_awsize_o,
  output logic [1:0] m_axi_awburst_o,
  output logic [3:0] m_axi_awcache_o,
  output logic [2:0] m_axi_awprot_o,
  output logic m_axi_wvalid_o,
  input logic m_axi_wready_i,
  output logic [AXI_DATA_W-1:0] m_axi_wdata_o,
  output logic [AXI_STRB_W-1:0] m_axi_wstrb_o,
  output logic m_axi_wlast_o,
  input logic m_axi_bvalid_i,
  output logic m_axi_bready_o,
  input logic [AXI_ID_W-1:0] m_axi_bid_i,
  input logic [1:0] m_axi_bresp_i
);

  // slot tick, registered at the port
  logic slot_tick_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_tick_q <= 1'b0;
    end else begin
      slot_tick_q <= slot_tick_i;
    end
  end

  // register outputs
  logic enable;
  screen_cfg_t screen;
  slot_t slot_count;
  coreset_t [NUM_CELLS-1:0] coreset;
  coreset_t [NUM_CELLS-1:0] coreset_next;
  logic act_valid;
  slot_t act_slot;
  logic late_valid;
  slot_t late_slot;
  logic [DESC_W-1:0] desc_idx;
  desc_t desc;
  logic [CAND_W-1:0] cand_idx;
  cand_t cand;
  logic [NUM_RNTI_SETS-1:0][NUM_RNTI-1:0] rnti_set;
  rnti_entry_t [NUM_RNTI-1:0] rnti_pool;
  logic [AXI_ADDR_W-1:0] ring_base;
  logic [4:0] ring_log2;
  ring_idx_t ring_rd_idx;
  logic ring_reset;

  // status into the registers
  logic [NUM_ERR-1:0] llr_err;
  logic [NUM_ERR-1:0] sched_err;
  logic [NUM_ERR-1:0] err_set;
  logic abort_rec;
  logic overrun;
  logic slot_end;
  ring_idx_t ring_wr_idx;
  ring_idx_t ring_issue_idx;
  logic wr_err;
  ring_idx_t wr_err_idx;
  logic sched_busy;
  logic out_busy;

  // decode bank
  coreset_t [NUM_CELLS-1:0] dec_coreset;
  logic [BANK_CCES-1:0] cce_valid;
  logic [BANK_CCES-1:0] cce_zero;
  logic [BANK_CCES-1:0] cce_sat;
  logic [NUM_ENGINES-1:0] rd_req;
  logic [NUM_ENGINES-1:0][REG_ADDR_W-1:0] rd_addr;
  logic [NUM_ENGINES-1:0] rd_gnt;
  logic [NUM_ENGINES-1:0] rd_valid;
  reg_word_t rd_data;

  // jobs and reports
  logic [NUM_ENGINES-1:0] job_valid;
  logic [NUM_ENGINES-1:0] job_ready;
  job_t job;
  logic unused_abort;
  logic [NUM_ENGINES-1:0][2:0] report_valid;
  report_t [NUM_ENGINES-1:0][2:0] report;

  // records
  logic [NUM_ENGINES-1:0] eng_rec_valid;
  logic [NUM_ENGINES-1:0] eng_rec_ready;
  rec_t [NUM_ENGINES-1:0] eng_rec;
  logic sched_rec_valid;
  logic sched_rec_ready;
  rec_t sched_rec;
  slot_t cur_slot;
  logic cur_slot_valid;

  // the slot counter is read by firmware only
  logic unused_slot;
  assign unused_slot = ^slot_count;

  assign err_set = llr_err | sched_err | (NUM_ERR'(wr_err) << ERR_AXI_WRITE);

  umt_regs u_regs (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .slot_tick_i     (slot_tick_q),
    .s_axil_awvalid_i(s_axil_awvalid_i),
    .s_axil_awready_o(s_axil_awready_o),
    .s_axil_awaddr_i (s_axil_awaddr_i),
    .s_axil_awprot_i (s_axil_awprot_i),
    .s_axil_wvalid_i (s_axil_wvalid_i),
    .s_axil_wready_o (s_axil_wready_o),
    .s_axil_wdata_i  (s_axil_wdata_i),
    .s_axil_wstrb_i  (s_axil_wstrb_i),
    .s_axil_bvalid_o (s_axil_bvalid_o),
    .s_axil_bready_i (s_axil_bready_i),
    .s_axil_bresp_o  (s_axil_bresp_o),
    .s_axil_arvalid_i(s_axil_arvalid_i),
    .s_axil_arready_o(s_axil_arready_o),
    .s_axil_araddr_i (s_axil_araddr_i),
    .s_axil_arprot_i (s_axil_arprot_i),
    .s_axil_rvalid_o (s_axil_rvalid_o),
    .s_axil_rready_i (s_axil_rready_i),
    .s_axil_rdata_o  (s_axil_rdata_o),
    .s_axil_rresp_o  (s_axil_rresp_o),
    .enable_o        (enable),
    .busy_i          (sched_busy | out_busy),
    .screen_o        (screen),
    .slot_o          (slot_count),
    .coreset_o       (coreset),
    .coreset_next_o  (coreset_next),
    .act_valid_o     (act_valid),
    .act_slot_o      (act_slot),
    .late_valid_o    (late_valid),
    .late_slot_o     (late_slot),
    .desc_idx_i      (desc_idx),
    .desc_o          (desc),
    .cand_idx_i      (cand_idx),
    .cand_o          (cand),
    .rnti_set_o      (rnti_set),
    .rnti_pool_o     (rnti_pool),
    .ring_base_o     (ring_base),
    .ring_log2_o     (ring_log2),
    .ring_rd_idx_o   (ring_rd_idx),
    .ring_reset_o    (ring_reset),
    .err_set_i       (err_set),
    .abort_rec_i     (abort_rec),
    .overrun_i       (overrun),
    .slot_end_i      (slot_end),
    .ring_wr_idx_i   (ring_wr_idx),
    .ring_issue_idx_i(ring_issue_idx),
    .wr_err_i        (wr_err),
    .wr_err_idx_i    (wr_err_idx),
    .irq_o           (irq_o)
  );

  umt_llr_in u_llr_in (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .slot_tick_i    (slot_tick_q),
    .enable_i       (enable),
    .coreset_i      (coreset),
    .coreset_next_i (coreset_next),
    .s_axis_tvalid_i(s_axis_tvalid_i),
    .s_axis_tready_o(s_axis_tready_o),
    .s_axis_tdata_i (s_axis_tdata_i),
    .s_axis_tuser_i (s_axis_tuser_i),
    .s_axis_tlast_i (s_axis_tlast_i),
    .err_set_o      (llr_err),
    .dec_coreset_o  (dec_coreset),
    .cce_valid_o    (cce_valid),
    .cce_zero_o     (cce_zero),
    .cce_sat_o      (cce_sat),
    .rd_req_i       (rd_req),
    .rd_addr_i      (rd_addr),
    .rd_gnt_o       (rd_gnt),
    .rd_valid_o     (rd_valid),
    .rd_data_o      (rd_data)
  );

  umt_sched u_sched (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .slot_tick_i     (slot_tick_q),
    .enable_i        (enable),
    .act_valid_i     (act_valid),
    .act_slot_i      (act_slot),
    .late_valid_i    (late_valid),
    .late_slot_i     (late_slot),
    .desc_idx_o      (desc_idx),
    .desc_i          (desc),
    .cand_idx_o      (cand_idx),
    .cand_i          (cand),
    .rnti_set_i      (rnti_set),
    .rnti_pool_i     (rnti_pool),
    .screen_i        (screen),
    .dec_coreset_i   (dec_coreset),
    .cce_valid_i     (cce_valid),
    .cce_zero_i      (cce_zero),
    .cce_sat_i       (cce_sat),
    .job_valid_o     (job_valid),
    .job_o           (job),
    .job_ready_i     (job_ready),
    .abort_o         (unused_abort),
    .report_valid_i  (report_valid),
    .report_i        (report),
    .rec_valid_o     (sched_rec_valid),
    .rec_ready_i     (sched_rec_ready),
    .rec_o           (sched_rec),
    .cur_slot_o      (cur_slot),
    .cur_slot_valid_o(cur_slot_valid),
    .err_set_o       (sched_err),
    .abort_rec_o     (abort_rec),
    .overrun_o       (overrun),
    .busy_o          (sched_busy)
  );

  for (genvar e = 0; e < NUM_ENGINES; e++) begin : g_engine
    umt_engine #(
      .ENGINE_ID(e)
    ) u_engine (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .job_valid_i   (job_valid[e]),
      .job_ready_o   (job_ready[e]),
      .job_i         (job),
      .tick_i        (slot_tick_i),
      .report_valid_o(report_valid[e]),
      .report_o      (report[e]),
      .rd_req_o      (rd_req[e]),
      .rd_addr_o     (rd_addr[e]),
      .rd_gnt_i      (rd_gnt[e]),
      .rd_valid_i    (rd_valid[e]),
      .rd_data_i     (rd_data),
      .cce_zero_i    (cce_zero),
      .cce_sat_i     (cce_sat),
      .rec_valid_o   (eng_rec_valid[e]),
      .rec_ready_i   (eng_rec_ready[e]),
      .rec_o         (eng_rec[e])
    );
  end

  umt_out u_out (
    .clk_i            (clk_i),
    .rst_ni           (rst_ni),
    .eng_rec_valid_i  (eng_rec_valid),
    .eng_rec_ready_o  (eng_rec_ready),
    .eng_rec_i        (eng_rec),
    .sched_rec_valid_i(sched_rec_valid),
    .sched_rec_ready_o(sched_rec_ready),
    .sched_rec_i      (sched_rec),
    .cur_slot_i       (cur_slot),
    .cur_slot_valid_i (cur_slot_valid),
    .ring_base_i      (ring_base),
    .ring_log2_i      (ring_log2),
    .ring_rd_idx_i    (ring_rd_idx),
    .ring_reset_i     (ring_reset),
    .m_axi_awvalid_o  (m_axi_awvalid_o),
    .m_axi_awready_i  (m_axi_awready_i),
    .m_axi_awid_o     (m_axi_awid_o),
    .m_axi_awaddr_o   (m_axi_awaddr_o),
    .m_axi_awlen_o    (m_axi_awlen_o),
    .m_axi_awsize_o   (m_axi_awsize_o),
    .m_axi_awburst_o  (m_axi_awburst_o),
    .m_axi_awcache_o  (m_axi_awcache_o),
    .m_axi_awprot_o   (m_axi_awprot_o),
    .m_axi_wvalid_o   (m_axi_wvalid_o),
    .m_axi_wready_i   (m_axi_wready_i),
    .m_axi_wdata_o    (m_axi_wdata_o),
    .m_axi_wstrb_o    (m_axi_wstrb_o),
    .m_axi_wlast_o    (m_axi_wlast_o),
    .m_axi_bvalid_i   (m_axi_bvalid_i),
    .m_axi_bready_o   (m_axi_bready_o),
    .m_axi_bid_i      (m_axi_bid_i),
    .m_axi_bresp_i    (m_axi_bresp_i),
    .wr_idx_o         (ring_wr_idx),
    .issue_idx_o      (ring_issue_idx),
    .wr_err_o         (wr_err),
    .wr_err_idx_o     (wr_err_idx),
    .slot_end_o       (slot_end),
    .busy_o           (out_busy)
  );

endmodule
