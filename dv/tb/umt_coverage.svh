module umt_coverage (
    input logic clk,
    input logic rst_n
);
  import umt_pkg::*;

  localparam int unsigned NUM_MODES = 3;
  localparam int unsigned SMALL_DCI = 24;

  // the record the writer takes, at most one a cycle
  logic record_valid;
  rec_t record;
  rec_dci_t dci;
  rec_dtx_t dtx;
  rec_skip_t skip;
  rec_abort_t abort;
  rec_slot_end_t slot_end;
  logic [2:0] record_type;

  always_comb begin
    record_valid = umt_tb.dut.u_out.sched_rec_valid_i && umt_tb.dut.u_out.sched_rec_ready_o;
    record = umt_tb.dut.u_out.sched_rec_i;
    for (int e = 0; e < NUM_ENGINES; e++) begin
      if (umt_tb.dut.u_out.eng_rec_valid_i[e] && umt_tb.dut.u_out.eng_rec_ready_o[e]) begin
        record_valid = 1'b1;
        record = umt_tb.dut.u_out.eng_rec_i[e];
      end
    end
  end

  assign dci = rec_dci_t'(record);
  assign dtx = rec_dtx_t'(record);
  assign skip = rec_skip_t'(record);
  assign abort = rec_abort_t'(record);
  assign slot_end = rec_slot_end_t'(record);
  assign record_type = dci.hdr.rec_type;

  logic is_dci;
  logic is_dtx;
  logic is_skip;
  logic is_abort;
  logic is_slot_end;

  assign is_dci = rst_n && record_valid && record_type == REC_DCI;
  assign is_dtx = rst_n && record_valid && record_type == REC_DTX;
  assign is_skip = rst_n && record_valid && record_type == REC_SKIP;
  assign is_abort = rst_n && record_valid && record_type == REC_ABORT;
  assign is_slot_end = rst_n && record_valid && record_type == REC_SLOT_END;

  covergroup records_cg @(posedge clk);
    record_type: coverpoint record_type iff (rst_n && record_valid) {
      bins dci = {REC_DCI};
      bins dtx = {REC_DTX};
      bins skip = {REC_SKIP};
      bins abort = {REC_ABORT};
      bins slot_end = {REC_SLOT_END};
    }
    dci_al: coverpoint dci.cand.al iff (is_dci) {
      bins al1 = {AL1};
      bins al2 = {AL2};
      bins al4 = {AL4};
      bins al8 = {AL8};
      bins al16 = {AL16};
    }
    skip_reason: coverpoint skip.reason iff (is_skip) {
      bins cce_range = {SKIP_CCE_RANGE};
      bins align = {SKIP_ALIGN};
      bins cce_missing = {SKIP_CCE_MISSING};
      bins a_range = {SKIP_A_RANGE};
      bins k_gt_e = {SKIP_K_GT_E};
      bins empty_set = {SKIP_EMPTY_SET};
      bins list_full = {SKIP_LIST_FULL};
      bins class_budget = {SKIP_CLASS_BUDGET};
      bins al_invalid = {SKIP_AL_INVALID};
    }
    abort_stage: coverpoint abort.stage iff (is_abort) {
      bins queued = {ABORT_QUEUED};
      bins setup = {ABORT_SETUP};
      bins decode = {ABORT_DECODE};
    }
  endgroup

  records_cg records = new;

  // pairs by descriptor size
  covergroup pairs_cg @(posedge clk);
    size: coverpoint umt_tb.dut.u_sched.u_merge.pair_i.size_sel
        iff (rst_n && umt_tb.dut.u_sched.u_merge.take_i) {
      bins first = {1'b0};
      bins second = {1'b1};
    }
  endgroup

  pairs_cg pairs = new;

  // rate matching mode of every job in setup
  logic [NUM_MODES-1:0] mode_seen;
  logic [NUM_ENGINES-1:0][NUM_MODES-1:0] engine_mode;

  for (genvar e = 0; e < NUM_ENGINES; e++) begin : g_engine_mode
    always_comb begin
      engine_mode[e] = '0;
      if (`UMT_ENGINE_PATH(e).cfg_done &&
          int'(`UMT_ENGINE_PATH(e).cfg_mode) < NUM_MODES)
        engine_mode[e][`UMT_ENGINE_PATH(e).cfg_mode] = 1'b1;
    end
  end

  always_comb begin
    mode_seen = '0;
    for (int e = 0; e < NUM_ENGINES; e++) mode_seen |= engine_mode[e];
  end

  logic [NUM_ERR-1:0] error;

  assign error = umt_tb.dut.u_regs.err_new;

  // engine output held by the writer
  logic engine_held;

  assign engine_held = |(umt_tb.dut.u_out.eng_rec_valid_i & ~umt_tb.dut.u_out.eng_rec_ready_o);

  // ring limits
  logic ring_full_waiting;
  logic burst_at_ring_end;
  logic burst_at_page_end;

  assign ring_full_waiting = umt_tb.dut.u_out.free_space == '0 && umt_tb.dut.u_out.unissued != '0;
  assign burst_at_ring_end = umt_tb.dut.u_out.aw_fire &&
                             32'(umt_tb.dut.u_out.to_end) < 32'(umt_tb.dut.u_out.unissued) &&
                             32'(umt_tb.dut.u_out.burst_records) == 32'(umt_tb.dut.u_out.to_end);
  assign burst_at_page_end = umt_tb.dut.u_out.aw_fire &&
                             32'(umt_tb.dut.u_out.to_page) < 32'(umt_tb.dut.u_out.unissued) &&
                             32'(umt_tb.dut.u_out.burst_records) == 32'(umt_tb.dut.u_out.to_page);

  // dci, dtx and slot end details
  cover_dci_more_descriptors: cover property (@(posedge clk) is_dci && dci.hdr.flag);
  cover_dci_al16_small: cover property (@(posedge clk)
      is_dci && dci.cand.al == AL16 && dci.cand.dci_size <= A_W'(SMALL_DCI));
  cover_dtx_metric: cover property (@(posedge clk) is_dtx && dtx.fail[0]);
  cover_dtx_mean: cover property (@(posedge clk) is_dtx && dtx.fail[1]);
  cover_dtx_zero: cover property (@(posedge clk) is_dtx && dtx.fail[2]);
  cover_dtx_balance: cover property (@(posedge clk) is_dtx && dtx.fail[3]);
  cover_slot_end_plain: cover property (@(posedge clk)
      is_slot_end && slot_end.flags == '0 && slot_end.decodes != '0);
  cover_slot_end_no_tables: cover property (@(posedge clk)
      is_slot_end && slot_end.flags[SE_NO_TABLES]);
  cover_slot_end_late_commit: cover property (@(posedge clk)
      is_slot_end && slot_end.flags[SE_LATE_COMMIT]);
  cover_slot_end_enum_budget: cover property (@(posedge clk)
      is_slot_end && slot_end.flags[SE_ENUM_BUDGET]);
  cover_slot_end_deadline: cover property (@(posedge clk)
      is_slot_end && slot_end.flags[SE_DEADLINE]);
  cover_slot_end_overrun: cover property (@(posedge clk) is_slot_end && slot_end.overrun != '0);
  cover_slot_end_enum_deadline: cover property (@(posedge clk)
      is_slot_end && slot_end.flags[SE_ENUM_DEADLINE]);

  // merge hit and miss
  cover_merge_miss: cover property (@(posedge clk) disable iff (!rst_n)
      umt_tb.dut.u_sched.u_merge.new_o);
  cover_merge_hit: cover property (@(posedge clk) disable iff (!rst_n)
      umt_tb.dut.u_sched.u_merge.merged_o);

  // error codes
  cover_error_table_wr_armed: cover property (@(posedge clk) disable iff (!rst_n)
      error[ERR_TABLE_WR_ARMED]);
  cover_error_late_commit: cover property (@(posedge clk) disable iff (!rst_n)
      error[ERR_LATE_COMMIT]);
  cover_error_coreset_commit: cover property (@(posedge clk) disable iff (!rst_n)
      error[ERR_CORESET_COMMIT]);
  cover_error_coreset_wr_armed: cover property (@(posedge clk) disable iff (!rst_n)
      error[ERR_CORESET_WR_ARMED]);
  cover_error_stream_range: cover property (@(posedge clk) disable iff (!rst_n)
      error[ERR_STREAM_RANGE]);
  cover_error_stream_open_at_tick: cover property (@(posedge clk) disable iff (!rst_n)
      error[ERR_STREAM_OPEN_AT_TICK]);
  cover_error_stream_framing: cover property (@(posedge clk) disable iff (!rst_n)
      error[ERR_STREAM_FRAMING]);
  cover_error_desc_invalid: cover property (@(posedge clk) disable iff (!rst_n)
      error[ERR_DESC_INVALID]);
  cover_error_list_full: cover property (@(posedge clk) disable iff (!rst_n) error[ERR_LIST_FULL]);
  cover_error_enum_budget: cover property (@(posedge clk) disable iff (!rst_n)
      error[ERR_ENUM_BUDGET]);
  cover_error_axi_write: cover property (@(posedge clk) disable iff (!rst_n) error[ERR_AXI_WRITE]);
  cover_error_overrun: cover property (@(posedge clk) disable iff (!rst_n) error[ERR_OVERRUN]);
  cover_error_enum_deadline: cover property (@(posedge clk) disable iff (!rst_n)
      error[ERR_ENUM_DEADLINE]);

  // rate matching modes
  cover_mode_repetition: cover property (@(posedge clk) disable iff (!rst_n)
      mode_seen[RM_REPETITION]);
  cover_mode_puncturing: cover property (@(posedge clk) disable iff (!rst_n)
      mode_seen[RM_PUNCTURING]);
  cover_mode_shortening: cover property (@(posedge clk) disable iff (!rst_n)
      mode_seen[RM_SHORTENING]);

  // backpressure and ring limits
  cover_stream_stall: cover property (@(posedge clk) disable iff (!rst_n)
      umt_tb.axis_bus.tvalid && !umt_tb.axis_bus.tready);
  cover_aw_stall: cover property (@(posedge clk) disable iff (!rst_n)
      umt_tb.axi_bus.awvalid && !umt_tb.axi_bus.awready);
  cover_w_stall: cover property (@(posedge clk) disable iff (!rst_n)
      umt_tb.axi_bus.wvalid && !umt_tb.axi_bus.wready);
  cover_engine_held: cover property (@(posedge clk) disable iff (!rst_n) engine_held);
  cover_ring_full: cover property (@(posedge clk) disable iff (!rst_n) ring_full_waiting);
  cover_burst_ring_end: cover property (@(posedge clk) disable iff (!rst_n) burst_at_ring_end);
  cover_burst_page_end: cover property (@(posedge clk) disable iff (!rst_n) burst_at_page_end);
  cover_write_error: cover property (@(posedge clk) disable iff (!rst_n)
      umt_tb.axi_bus.bvalid && umt_tb.axi_bus.bready && umt_tb.axi_bus.bresp != 2'b00);
  cover_axil_write_error: cover property (@(posedge clk) disable iff (!rst_n)
      umt_tb.axil_bus.bvalid && umt_tb.axil_bus.bready && umt_tb.axil_bus.bresp != 2'b00);
  cover_axil_read_error: cover property (@(posedge clk) disable iff (!rst_n)
      umt_tb.axil_bus.rvalid && umt_tb.axil_bus.rready && umt_tb.axil_bus.rresp != 2'b00);

  // tables rewritten while the last slot drains
  cover_table_write_closing: cover property (@(posedge clk) disable iff (!rst_n)
      umt_tb.dut.u_regs.wr_ok && umt_tb.dut.u_regs.wr_table && umt_tb.dut.u_sched.u_close.active_o);

  // reset under traffic, sampled at the first clock in reset
  // the reset before the first clock meets random state, so a reset counts only after a
  // clock out of reset
  int unsigned clocks_out_of_reset = 0;

  always @(posedge clk) begin
    if (!rst_n) clocks_out_of_reset <= 0;
    else clocks_out_of_reset <= clocks_out_of_reset + 1;
  end

  cover_reset_records_in_flight: cover property (@(posedge clk)
      $fell(rst_n) && clocks_out_of_reset > 0 &&
      $past(umt_tb.dut.u_out.issue_idx_o != umt_tb.dut.u_out.wr_idx_o));
  cover_reset_stream_beat: cover property (@(posedge clk)
      $fell(rst_n) && clocks_out_of_reset > 0 && $past(umt_tb.axis_bus.tvalid));
  cover_reset_slot_closing: cover property (@(posedge clk)
      $fell(rst_n) && clocks_out_of_reset > 0 && $past(umt_tb.dut.u_sched.u_close.active_o));
endmodule

bind umt_tb umt_coverage u_coverage (
    .clk  (clk),
    .rst_n(rst_n)
);
