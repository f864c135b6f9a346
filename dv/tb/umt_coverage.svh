module umt_coverage (
    input logic clk,
    input logic rst_n
);
  import umt_pkg::*;

  localparam int unsigned NUM_MODES = 3;
  localparam int unsigned SMALL_DCI = 24;

  import "DPI-C" function void umt_coverage_exit();

  // records as the AXI4 write port carries them, two beats each
  logic record_valid;
  rec_t record;
  rec_dci_t dci;
  rec_dtx_t dtx;
  rec_skip_t skip;
  rec_abort_t abort;
  rec_slot_end_t slot_end;
  rec_pbch_t pbch;
  logic [2:0] record_type;
  logic beat_fire;
  logic second_beat_q;
  logic [AXI_DATA_W-1:0] first_beat_q;

  assign beat_fire = umt_tb.axi_bus.wvalid && umt_tb.axi_bus.wready;

  always @(posedge clk) begin
    if (!rst_n) second_beat_q <= 1'b0;
    else if (beat_fire) begin
      second_beat_q <= !second_beat_q;
      first_beat_q  <= umt_tb.axi_bus.wdata;
    end
  end

  assign record_valid = beat_fire && second_beat_q;
  assign record = {umt_tb.axi_bus.wdata, first_beat_q};
  assign dci = rec_dci_t'(record);
  assign dtx = rec_dtx_t'(record);
  assign skip = rec_skip_t'(record);
  assign abort = rec_abort_t'(record);
  assign slot_end = rec_slot_end_t'(record);
  assign pbch = rec_pbch_t'(record);
  assign record_type = dci.hdr.rec_type;

  logic is_dci;
  logic is_dtx;
  logic is_skip;
  logic is_abort;
  logic is_slot_end;
  logic is_pbch;

  assign is_pbch = rst_n && record_valid && record_type == REC_PBCH;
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
      bins pbch = {REC_PBCH};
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
    merged: coverpoint slot_end.merged iff (is_slot_end) {
      bins none = {0};
      bins one = {1};
      bins several = {[2:7]};
      bins many = {[8:$]};
    }
  endgroup

  records_cg records = new;

  // PBCH results and the reasons of PBCH SKIP records
  covergroup pbch_records_cg @(posedge clk);
    result: coverpoint pbch.result iff (is_pbch) {
      bins decoded = {PBCH_DECODED};
      bins crc_failed = {PBCH_CRC_FAILED};
      bins screened_out = {PBCH_SCREENED_OUT};
    }
    skip_reason: coverpoint skip.reason iff (is_skip && skip.pbch) {
      bins cell_overlap = {SKIP_CELL_OVERLAP};
      bins cell_mode = {SKIP_CELL_MODE};
      bins cce_range = {SKIP_CCE_RANGE};
      bins align = {SKIP_ALIGN};
      bins cce_missing = {SKIP_CCE_MISSING};
      bins class_budget = {SKIP_CLASS_BUDGET};
      bins list_full = {SKIP_LIST_FULL};
    }
  endgroup

  pbch_records_cg pbch_records = new;

  // pairs by descriptor size
  covergroup pairs_cg @(posedge clk);
    size: coverpoint umt_tb.dut.u_sched.u_merge.pair_i.size_sel
        iff (rst_n && umt_tb.dut.u_sched.u_merge.take_i) {
      bins first = {1'b0};
      bins second = {1'b1};
    }
  endgroup

  pairs_cg pairs = new;

  // pairs and descriptors of every slot the sequencer issued with its tables applied
  typedef enum int unsigned {
    SIZE_SHORT,
    SIZE_MEDIUM,
    SIZE_LONG
  } size_class_e;

  al_e drawn_al;
  size_class_e drawn_size;
  rm_mode_e drawn_mode;
  int unsigned drawn_rntis;

  covergroup drawn_pairs_cg;
    al: coverpoint drawn_al {
      bins al1 = {AL1};
      bins al2 = {AL2};
      bins al4 = {AL4};
      bins al8 = {AL8};
      bins al16 = {AL16};
    }
    size: coverpoint drawn_size {
      bins a1_to_12 = {SIZE_SHORT};
      bins a13_to_70 = {SIZE_MEDIUM};
      bins a71_to_140 = {SIZE_LONG};
    }
    mode: coverpoint drawn_mode {
      bins repetition = {RM_REPETITION};
      bins puncturing = {RM_PUNCTURING};
      bins shortening = {RM_SHORTENING};
    }
    size_x_al: cross size, al;
    mode_x_al: cross mode, al;
  endgroup

  covergroup drawn_sets_cg;
    rntis: coverpoint drawn_rntis {
      bins empty = {0};
      bins one = {1};
      bins few = {[2:4]};
      bins many = {[5:NUM_RNTI-1]};
      bins all = {NUM_RNTI};
    }
  endgroup

  drawn_pairs_cg drawn_pairs = new;
  drawn_sets_cg drawn_sets = new;

  // PBCH bit of every configured cell, the mode of every valid descriptor and every set
  // bit of a PBCH descriptor's V_MASK
  logic drawn_cell_pbch;
  logic drawn_desc_pbch;
  int unsigned drawn_v;

  covergroup drawn_pbch_cg;
    pbch_cell: coverpoint drawn_cell_pbch {
      bins pdcch = {1'b0};
      bins pbch = {1'b1};
    }
  endgroup

  covergroup drawn_mode_cg;
    mode: coverpoint drawn_desc_pbch {
      bins pdcch = {1'b0};
      bins pbch = {1'b1};
    }
  endgroup

  covergroup drawn_v_cg;
    v: coverpoint drawn_v {
      bins v0 = {0};
      bins v1 = {1};
      bins v2 = {2};
      bins v3 = {3};
      bins v4 = {4};
      bins v5 = {5};
      bins v6 = {6};
      bins v7 = {7};
    }
  endgroup

  drawn_pbch_cg drawn_cells = new;
  drawn_mode_cg drawn_modes = new;
  drawn_v_cg drawn_hypotheses = new;
  logic drawn_empty_v_mask = 1'b0;
  logic drawn_pdcch_v_mask = 1'b0;

  function automatic size_class_e size_class(int unsigned size);
    if (size <= 12) return SIZE_SHORT;
    if (size <= 70) return SIZE_MEDIUM;
    return SIZE_LONG;
  endfunction

  // only sizes the specification accepts at the candidate's level are drawn pairs
  function automatic void sample_pair(al_e al, int unsigned size);
    umt_scl_model::code_t code;
    if (int'(al) > int'(AL16) || size == 0 || size > MAX_A) return;
    code = umt_scl_model::code_params(size, al);
    if (code.k > code.e) return;
    drawn_al = al;
    drawn_size = size_class(size);
    drawn_mode = code.mode;
    drawn_pairs.sample();
  endfunction

  function automatic void sample_slot(umt_slot_txn txn);
    for (int c = 0; c < NUM_CELLS; c++) begin
      if (txn.coreset[c].num_cce == 0) continue;
      drawn_cell_pbch = txn.coreset[c].pbch;
      drawn_cells.sample();
    end
    for (int d = 0; d < NUM_DESC; d++) begin
      desc_t desc = txn.desc[d];
      logic [NUM_RNTI-1:0] members;
      if (!desc.valid) continue;
      drawn_desc_pbch = desc.pbch;
      drawn_modes.sample();
      if (desc.pbch) begin
        for (int v = 0; v < NUM_V; v++) begin
          if (!desc.v_mask[v]) continue;
          drawn_v = v;
          drawn_hypotheses.sample();
        end
        if (desc.v_mask == '0) drawn_empty_v_mask = 1'b1;
        continue;
      end
      if (desc.v_mask != '0) drawn_pdcch_v_mask = 1'b1;
      members = txn.rnti_set[desc.rnti_set];
      drawn_rntis = 0;
      for (int r = 0; r < NUM_RNTI; r++) if (members[r] && txn.pool[r].valid) drawn_rntis++;
      drawn_sets.sample();
      for (int i = 0; i < int'(desc.cand_count); i++) begin
        int index = int'(desc.cand_first) + i;
        if (index >= NUM_CAND) break;
        sample_pair(txn.cand[index].al, int'(desc.dci_size0));
        if (desc.two_sizes) sample_pair(txn.cand[index].al, int'(desc.dci_size1));
      end
    end
  endfunction

  int unsigned slots_seen = 0;

  always @(posedge clk) begin
    while (slots_seen < umt_slot_seq::keep_alive.size()) begin
      if (umt_slot_seq::keep_alive[slots_seen].tables_applied)
        sample_slot(umt_slot_seq::keep_alive[slots_seen]);
      slots_seen++;
    end
  end

  // write port stall cycles of every record, from its previous record to its second beat
  int unsigned stall_cycles = 0;
  int unsigned record_stall;

  covergroup backpressure_cg;
    level: coverpoint record_stall {
      bins none = {0};
      bins light = {[1:3]};
      bins heavy = {[4:31]};
      bins stalled = {[32:$]};
    }
  endgroup

  backpressure_cg backpressure = new;

  always @(posedge clk) begin
    if (!rst_n) stall_cycles <= 0;
    else if (record_valid) begin
      record_stall = stall_cycles + 32'(umt_tb.axi_bus.awvalid && !umt_tb.axi_bus.awready);
      backpressure.sample();
      stall_cycles <= 0;
    end else if ((umt_tb.axi_bus.awvalid && !umt_tb.axi_bus.awready) ||
                 (umt_tb.axi_bus.wvalid && !umt_tb.axi_bus.wready)) begin
      stall_cycles <= stall_cycles + 1;
    end
  end

  // engine stage that the deadline meets: ABORT records for the first three, and a
  // verdict that a tick arrived in for the last, since only the deadline tick can
  typedef enum int unsigned {
    PHASE_QUEUED,
    PHASE_SETUP,
    PHASE_DECODE,
    PHASE_VERDICT
  } phase_e;

  phase_e deadline_phase;

  covergroup deadline_cg;
    phase: coverpoint deadline_phase {
      bins queued = {PHASE_QUEUED};
      bins setup = {PHASE_SETUP};
      bins decode = {PHASE_DECODE};
      bins verdict = {PHASE_VERDICT};
    }
  endgroup

  deadline_cg deadline = new;

  int unsigned verdicts_seen = 0;

  always @(posedge clk) begin
    if (!rst_n) verdicts_seen = 0;
    if (32'(umt_job_log::verdicts.size()) < verdicts_seen) verdicts_seen = 0;
    if (rst_n && record_valid && record_type == REC_ABORT) begin
      case (abort.stage)
        ABORT_QUEUED: deadline_phase = PHASE_QUEUED;
        ABORT_SETUP: deadline_phase = PHASE_SETUP;
        default: deadline_phase = PHASE_DECODE;
      endcase
      deadline.sample();
    end
    while (verdicts_seen < 32'(umt_job_log::verdicts.size()) &&
           umt_job_log::verdicts[verdicts_seen].done) begin
      if (umt_job_log::verdicts[verdicts_seen].ticked) begin
        deadline_phase = PHASE_VERDICT;
        deadline.sample();
      end
      verdicts_seen++;
    end
  end

  // a verdict that outlasts a whole setup stage can only be waiting for the writer; hit when
  // its engine took a job of another K early enough to finish that job's setup during it
  localparam longint unsigned SETUP_CYCLES = 512;

  int unsigned held_seen = 0;
  logic held_other_k;

  function automatic int unsigned job_k(job_t job);
    umt_scl_model::code_t code = umt_scl_model::code_params(int'(job.dci_size), job.al);
    return code.k;
  endfunction

  bit held_found;
  bit held_this;
  umt_verdict_entry_t held_verdict;
  umt_job_entry_t held_entry;
  al_e held_al;

  covergroup held_cg;
    al: coverpoint held_al {
      bins al1 = {AL1};
      bins al2 = {AL2};
      bins al4 = {AL4};
      bins al8 = {AL8};
      bins al16 = {AL16};
    }
  endgroup

  held_cg held = new;

  always @(posedge clk) begin
    held_found = 1'b0;
    if (!rst_n) held_seen = 0;
    if (32'(umt_job_log::verdicts.size()) < held_seen) held_seen = 0;
    while (held_seen < 32'(umt_job_log::verdicts.size()) &&
           umt_job_log::verdicts[held_seen].done) begin
      held_verdict = umt_job_log::verdicts[held_seen];
      held_this = 1'b0;
      for (int j = umt_job_log::entries.size() - 1; j >= 0; j--) begin
        held_entry = umt_job_log::entries[j];
        if (held_entry.cycle <= held_verdict.start) break;
        if (held_entry.engine == held_verdict.engine &&
            held_entry.cycle + SETUP_CYCLES <= held_verdict.finish &&
            job_k(held_entry.job) != job_k(held_verdict.job))
          held_this = 1'b1;
      end
      if (rst_n && held_this) begin
        held_al = held_verdict.job.al;
        held.sample();
      end
      held_found |= held_this;
      held_seen++;
    end
    held_other_k <= rst_n && held_found;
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

  // PBCH records, aborts and skips of PDCCH pairs on PBCH cells
  cover_pbch_abort: cover property (@(posedge clk) is_abort && abort.pbch);
  cover_pbch_skip_pdcch_mode: cover property (@(posedge clk)
      is_skip && !skip.pbch && skip.reason == SKIP_CELL_MODE);
  cover_pbch_slot_end: cover property (@(posedge clk) is_slot_end && slot_end.pbchs != '0);
  cover_pbch_empty_v_mask: cover property (@(posedge clk) drawn_empty_v_mask);
  cover_pbch_pdcch_v_mask: cover property (@(posedge clk) drawn_pdcch_v_mask);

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
  cover_held_verdict_other_k: cover property (@(posedge clk) disable iff (!rst_n) held_other_k);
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

  // the coverage file is written here and the run ends without tearing the model down,
  // because Verilator 5.052 can crash while it frees class handle queues at teardown
  final umt_coverage_exit();
endmodule

bind umt_tb umt_coverage u_coverage (
    .clk  (clk),
    .rst_n(rst_n)
);
