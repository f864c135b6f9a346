module umt_coverage (
    input logic clk,
    input logic rst_n
);
  import umt_pkg::*;

  localparam int unsigned NUM_AL = 5;
  localparam int unsigned NUM_SKIP = 10;
  localparam int unsigned NUM_STAGES = 3;
  localparam int unsigned NUM_FAIL = 4;
  localparam int unsigned NUM_MODES = 3;
  localparam int unsigned SMALL_DCI = 24;

  // records taken by the writer
  logic [NUM_ENGINES-1:0] eng_take;
  rec_t [NUM_ENGINES-1:0] eng_rec;
  logic sched_take;
  rec_t sched_rec;

  assign eng_take = umt_tb.dut.u_out.eng_rec_valid_i & umt_tb.dut.u_out.eng_rec_ready_o;
  assign eng_rec = umt_tb.dut.u_out.eng_rec_i;
  assign sched_take = umt_tb.dut.u_out.sched_rec_valid_i && umt_tb.dut.u_out.sched_rec_ready_o;
  assign sched_rec = umt_tb.dut.u_out.sched_rec_i;

  // engine records
  logic [NUM_AL-1:0] dci_al;
  logic dci_seen;
  logic dci_multi;
  logic dci_al16_small;
  logic dtx_seen;
  logic [NUM_FAIL-1:0] dtx_fail;

  always_comb begin
    rec_dci_t dci;
    rec_dtx_t dtx;
    dci_al = '0;
    dci_seen = 1'b0;
    dci_multi = 1'b0;
    dci_al16_small = 1'b0;
    dtx_seen = 1'b0;
    dtx_fail = '0;
    for (int e = 0; e < NUM_ENGINES; e++) begin
      dci = rec_dci_t'(eng_rec[e]);
      dtx = rec_dtx_t'(eng_rec[e]);
      if (eng_take[e] && dci.hdr.rec_type == REC_DCI) begin
        dci_seen = 1'b1;
        if (int'(dci.cand.al) < NUM_AL) dci_al[dci.cand.al] = 1'b1;
        if (dci.hdr.flag) dci_multi = 1'b1;
        if (dci.cand.al == AL16 && dci.cand.dci_size <= A_W'(SMALL_DCI)) dci_al16_small = 1'b1;
      end
      if (eng_take[e] && dtx.hdr.rec_type == REC_DTX) begin
        dtx_seen = 1'b1;
        dtx_fail |= dtx.fail;
      end
    end
  end

  // scheduler records
  logic skip_seen;
  logic [NUM_SKIP-1:0] skip_reason;
  logic abort_seen;
  logic [NUM_STAGES-1:0] abort_stage;
  logic slot_end_seen;
  logic slot_end_plain;
  logic [7:0] slot_end_flag;
  logic slot_end_overrun;

  always_comb begin
    rec_skip_t skip;
    rec_abort_t abort;
    rec_slot_end_t slot_end;
    skip = rec_skip_t'(sched_rec);
    abort = rec_abort_t'(sched_rec);
    slot_end = rec_slot_end_t'(sched_rec);
    skip_seen = sched_take && skip.hdr.rec_type == REC_SKIP;
    abort_seen = sched_take && abort.hdr.rec_type == REC_ABORT;
    slot_end_seen = sched_take && slot_end.hdr.rec_type == REC_SLOT_END;
    skip_reason = '0;
    if (skip_seen) skip_reason[skip.reason] = 1'b1;
    abort_stage = '0;
    if (abort_seen && int'(abort.stage) < NUM_STAGES) abort_stage[abort.stage] = 1'b1;
    slot_end_flag = slot_end_seen ? slot_end.flags : '0;
    slot_end_plain = slot_end_seen && slot_end.flags == '0 && slot_end.decodes != '0;
    slot_end_overrun = slot_end_seen && slot_end.overrun != '0;
  end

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

  // record types
  cover_dci: cover property (@(posedge clk) disable iff (!rst_n) dci_seen);
  cover_dtx: cover property (@(posedge clk) disable iff (!rst_n) dtx_seen);
  cover_skip: cover property (@(posedge clk) disable iff (!rst_n) skip_seen);
  cover_abort: cover property (@(posedge clk) disable iff (!rst_n) abort_seen);
  cover_slot_end: cover property (@(posedge clk) disable iff (!rst_n) slot_end_seen);

  // dci by aggregation level
  for (genvar i = 0; i < NUM_AL; i++) begin : g_dci_al
    cover_dci_al: cover property (@(posedge clk) disable iff (!rst_n) dci_al[i]);
  end

  cover_dci_more_descriptors: cover property (@(posedge clk) disable iff (!rst_n) dci_multi);
  cover_dci_al16_small: cover property (@(posedge clk) disable iff (!rst_n) dci_al16_small);

  // dtx by failed screen test
  for (genvar i = 0; i < NUM_FAIL; i++) begin : g_dtx_fail
    cover_dtx_fail: cover property (@(posedge clk) disable iff (!rst_n) dtx_fail[i]);
  end

  // both sizes of a descriptor, merge hit and miss
  for (genvar i = 0; i < MAX_SIZES; i++) begin : g_size
    cover_pair_size: cover property (@(posedge clk) disable iff (!rst_n)
        umt_tb.dut.u_sched.u_merge.take_i && umt_tb.dut.u_sched.u_merge.pair_i.size_sel == i[0]);
  end

  cover_merge_miss: cover property (@(posedge clk) disable iff (!rst_n)
      umt_tb.dut.u_sched.u_merge.new_o);
  cover_merge_hit: cover property (@(posedge clk) disable iff (!rst_n)
      umt_tb.dut.u_sched.u_merge.merged_o);

  // skip reasons, reason 0 is never written
  for (genvar i = 1; i < NUM_SKIP; i++) begin : g_skip
    cover_skip_reason: cover property (@(posedge clk) disable iff (!rst_n) skip_reason[i]);
  end

  // deadline by engine stage
  for (genvar i = 0; i < NUM_STAGES; i++) begin : g_abort
    cover_abort_stage: cover property (@(posedge clk) disable iff (!rst_n) abort_stage[i]);
  end

  // slot end flags
  cover_slot_end_plain: cover property (@(posedge clk) disable iff (!rst_n) slot_end_plain);
  cover_slot_end_no_tables: cover property (@(posedge clk) disable iff (!rst_n)
      slot_end_flag[SE_NO_TABLES]);
  cover_slot_end_late_commit: cover property (@(posedge clk) disable iff (!rst_n)
      slot_end_flag[SE_LATE_COMMIT]);
  cover_slot_end_enum_budget: cover property (@(posedge clk) disable iff (!rst_n)
      slot_end_flag[SE_ENUM_BUDGET]);
  cover_slot_end_deadline: cover property (@(posedge clk) disable iff (!rst_n)
      slot_end_flag[SE_DEADLINE]);
  cover_slot_end_overrun: cover property (@(posedge clk) disable iff (!rst_n) slot_end_overrun);

  // error codes
  for (genvar i = 0; i < NUM_ERR; i++) begin : g_error
    cover_error_code: cover property (@(posedge clk) disable iff (!rst_n)
        umt_tb.dut.u_regs.err_new[i]);
  end

  // rate matching modes
  for (genvar i = 0; i < NUM_MODES; i++) begin : g_mode
    cover_rm_mode: cover property (@(posedge clk) disable iff (!rst_n) mode_seen[i]);
  end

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
  cover_reset_records_in_flight: cover property (@(posedge clk)
      $fell(rst_n) && $past(umt_tb.dut.u_out.issue_idx_o != umt_tb.dut.u_out.wr_idx_o));
  cover_reset_stream_beat: cover property (@(posedge clk)
      $fell(rst_n) && $past(umt_tb.axis_bus.tvalid));
  cover_reset_slot_closing: cover property (@(posedge clk)
      $fell(rst_n) && $past(umt_tb.dut.u_sched.u_close.active_o));
endmodule

bind umt_tb umt_coverage u_coverage (
    .clk  (clk),
    .rst_n(rst_n)
);
