`ifndef UMT_CORNER_TESTS_SVH
`define UMT_CORNER_TESTS_SVH

// what became of each decode of one slot: an ABORT stage or done, for a done decode the
// cycle of its first record after the deadline, the engine that took its job (-1 for
// none), and whether the deadline came while its verdict ran
class umt_deadline_point;
  longint unsigned offset;
  int state[$];
  longint unsigned written[$];
  int engine[$];
  bit in_verdict[$];
endclass

class umt_corner_tests extends umt_dir_tests;
  localparam longint unsigned CASE_DRAIN_CYCLES = 4 * 71875;

  // records as the write port carries them, stamped with the cycle of their second beat
  longint unsigned port_cycle;
  longint unsigned port_tick;
  umt_pkg::rec_t port_rec[$];
  longint unsigned port_rec_cycle[$];
  int unsigned port_bursts;
  local logic [umt_pkg::AXI_DATA_W-1:0] low_beat;
  local bit low_held;

  function new(umt_env environment);
    super.new(environment);
  endfunction

  task automatic run(input string name, output bit known, output bit test_failed,
                     output string test_reason);
    // the base class starts its monitor and knows no empty name
    super.run("", known, test_failed, test_reason);
    known = 1'b1;
    failed = 1'b0;
    reason = "";
    fork
      watch_port();
    join_none
    case (name)
      "punct_sizes": punct_sizes();
      "repetition_al16": repetition_al16();
      "deadline_mid_decode": deadline_mid_decode();
      "deadline_in_enum": deadline_in_enum();
      "tables_rewrite_drain": tables_rewrite_drain();
      "error_codes": error_codes();
      "skip_reasons": skip_reasons();
      "list_full": list_full();
      "enum_budget": enum_budget();
      "budget_deadline": budget_deadline();
      default: known = 1'b0;
    endcase
    if (known && !failed && ring_errors != 0) fail(ring_first_error);
    test_failed = failed;
    test_reason = reason;
  endtask

  local task automatic watch_port();
    forever begin
      @(posedge sif.clk);
      port_cycle++;
      if (!sif.rst_n) begin
        low_held = 1'b0;
        port_bursts = 0;
        continue;
      end
      if (sif.slot_tick) port_tick = port_cycle;
      if (wr_bus.awvalid && wr_bus.awready) port_bursts++;
      if (wr_bus.wvalid && wr_bus.wready) begin
        if (!low_held) begin
          low_beat = wr_bus.wdata;
          low_held = 1'b1;
        end else begin
          port_rec.push_back({wr_bus.wdata, low_beat});
          port_rec_cycle.push_back(port_cycle);
          low_held = 1'b0;
        end
      end
    end
  endtask

  // cases

  function void load_prefix(string prefix, ref umt_slot_txn slots[$]);
    string dir;
    int found = 0;
    if (!$value$plusargs("UMT_CASES=%s", dir)) dir = "dv/tests/cases";
    for (int index = -1; index < 100; index++) begin
      umt_case_reader reader = new();
      string path;
      if (index < 0) path = $sformatf("%s/%s_%s.case", dir, prefix, build);
      else path = $sformatf("%s/%s_%s_%0d.case", dir, prefix, build, index);
      if (!reader.open(path)) continue;
      forever begin
        umt_slot_txn txn = new();
        if (!reader.next(txn)) break;
        slots.push_back(txn);
        found++;
      end
      if (reader.error != "") fail(reader.error);
      reader.close();
    end
    if (found == 0) fail($sformatf("no %s case for the %s build in %s", prefix, build, dir));
  endfunction

  task automatic randomize_traffic();
    env.mem.aw_ready_percent = $urandom_range(100, 20);
    env.mem.w_ready_percent = $urandom_range(100, 20);
    env.mem.max_resp_delay = $urandom_range(24, 0);
    env.fw_min_delay = 50;
    env.fw_max_delay = $urandom_range(3000, 100);
    env.fw_max_batch = $urandom_range(16, 1);
  endtask

  // case slots through the sequencer; every transmitted DCI that the floating-point
  // reference decoded must come back with its payload
  task automatic run_case_slots(umt_slot_txn slots[$]);
    int unsigned total_before = env.scoreboard.tx_total;
    int unsigned found_before = env.scoreboard.tx_found;
    int unsigned missed_before = env.scoreboard.tx_reference_missed;
    int unsigned expected_found = 0;
    umt_slot_txn idle = new();
    foreach (slots[i]) foreach (slots[i].tx[t]) if (slots[i].tx[t].ref_ok) expected_found++;
    randomize_traffic();
    bring_up($urandom_range(6, 2));
    idle.name = "enable";
    idle.slot = env.seq.hw_slot;
    idle.screen = env.seq.screen;
    env.scoreboard.add_slot(idle);
    env.seq.run(slots);
    env.drain(CASE_DRAIN_CYCLES);
    if (env.scoreboard.pending() != 0) begin
      fail($sformatf("%0d case slots never closed", env.scoreboard.pending()));
      return;
    end
    if (env.scoreboard.tx_reference_missed != missed_before ||
        env.scoreboard.tx_found - found_before < expected_found)
      fail($sformatf("%0d of %0d transmitted DCIs found, %0d decoded by the float reference",
                     env.scoreboard.tx_found - found_before,
                     env.scoreboard.tx_total - total_before, expected_found));
  endtask

  // (al, size) pairs a slot enumerates, al in the low three bits
  static function void slot_pairs(umt_slot_txn txn, ref bit pairs[int unsigned]);
    foreach (txn.desc[d]) begin
      if (!txn.desc[d].valid) continue;
      for (int i = 0; i < int'(txn.desc[d].cand_count); i++) begin
        int index = int'(txn.desc[d].cand_first) + i;
        if (index >= umt_pkg::NUM_CAND) break;
        pairs[{txn.desc[d].dci_size0, 3'(txn.cand[index].al)}] = 1'b1;
        if (txn.desc[d].two_sizes) pairs[{txn.desc[d].dci_size1, 3'(txn.cand[index].al)}] = 1'b1;
      end
    end
  endfunction

  // whether the pre-freeze of a punctured code (below ceil(3N/4 - E/2) when E >= 3N/4,
  // otherwise below ceil(9N/16 - E/4)) takes a position that would carry information
  static function bit prefreeze_binds(int unsigned size, umt_pkg::al_e al);
    umt_scl_model::code_t code = umt_scl_model::code_params(size, al);
    bit punctured[umt_pkg::MAX_N];
    int limit;
    int unsigned taken = 0;
    if (code.mode != umt_pkg::RM_PUNCTURING || code.k > code.e) return 1'b0;
    foreach (punctured[i]) punctured[i] = 1'b0;
    for (int unsigned m = 0; m < code.n - code.e; m++)
      punctured[umt_scl_model::subblock_index(code.n, m)] = 1'b1;
    if (4 * code.e >= 3 * code.n) limit = (3 * int'(code.n) - 2 * int'(code.e) + 3) / 4;
    else limit = (9 * int'(code.n) - 4 * int'(code.e) + 15) / 16;

    // the k most reliable positions that puncturing leaves
    for (int i = umt_pkg::MAX_N - 1; i >= 0 && taken < code.k; i--) begin
      int unsigned position = umt_model_tables::RELIABILITY[i];
      if (position >= code.n || punctured[position]) continue;
      if (int'(position) < limit) return 1'b1;
      taken++;
    end
    return 1'b0;
  endfunction

  // validity, N, rate-matching mode and pre-freeze of a size
  static function int unsigned rate_match_state(int unsigned size, umt_pkg::al_e al);
    umt_scl_model::code_t code = umt_scl_model::code_params(size, al);
    if (code.k > code.e) return 0;
    return 2 * (1 + 4 * code.n_log2 + int'(code.mode)) + int'(prefreeze_binds(size, al));
  endfunction

  task automatic punct_sizes();
    umt_slot_txn slots[$];
    bit pairs[int unsigned];
    int unsigned boundaries = 0;
    load_prefix("punct_bound", slots);
    load_prefix("punct_al1", slots);
    load_prefix("punct_al2", slots);
    load_prefix("punct_al4", slots);
    if (failed) return;

    // both sides of every step in validity, N, mode and pre-freeze are in the cases
    foreach (slots[i]) slot_pairs(slots[i], pairs);
    for (int al = 0; al <= 4; al++) begin
      for (int unsigned size = umt_pkg::MIN_A; size < umt_pkg::MAX_A; size++) begin
        if (rate_match_state(size, umt_pkg::al_e'(al)) ==
            rate_match_state(size + 1, umt_pkg::al_e'(al)))
          continue;
        boundaries++;
        if (!pairs.exists({8'(size), 3'(al)}) || !pairs.exists({8'(size + 1), 3'(al)}))
          fail($sformatf("no case at AL%0d with sizes %0d and %0d across a rate-matching boundary",
                         1 << al, size, size + 1));
      end
    end
    if (boundaries == 0) fail("no rate-matching boundary found");
    if (failed) return;
    run_case_slots(slots);
  endtask

  task automatic repetition_al16();
    umt_slot_txn slots[$];
    bit pairs[int unsigned];
    bit sent_smallest = 1'b0;
    bit sent_largest = 1'b0;
    load_prefix("repetition_al16", slots);
    load_prefix("repetition_al16_edges", slots);
    if (failed) return;
    foreach (slots[i]) slot_pairs(slots[i], pairs);
    foreach (slots[i]) begin
      foreach (slots[i].tx[t]) begin
        if (slots[i].tx[t].al != umt_pkg::AL16)
          fail($sformatf("repetition case %s sends a DCI at AL%0d", slots[i].name,
                         1 << slots[i].tx[t].al));
      end
    end
    if (!pairs.exists({8'(umt_pkg::MIN_A), 3'(umt_pkg::AL16)}) ||
        !pairs.exists({8'(umt_pkg::MAX_A), 3'(umt_pkg::AL16)}))
      fail("repetition cases lack the smallest or the largest size at AL16");

    // a DCI that the float reference decoded at each end
    foreach (slots[i]) begin
      foreach (slots[i].tx[t]) begin
        if (!slots[i].tx[t].ref_ok) continue;
        if (slots[i].tx[t].dci_size == umt_pkg::MIN_A) sent_smallest = 1'b1;
        if (slots[i].tx[t].dci_size == umt_pkg::MAX_A) sent_largest = 1'b1;
      end
    end
    if (!sent_smallest || !sent_largest)
      fail("repetition cases send no DCI of the smallest or the largest size at AL16");
    if (failed) return;
    run_case_slots(slots);
  endtask

  // errors

  // one error code: sticky bit, ERR_FIRST, IRQ_STATUS bit 2 and irq_o, cleared again; the
  // tests enable only the error interrupt
  task automatic expect_error(int code, string what, int expected_slot = -1);
    logic [31:0] status;
    logic [31:0] enable;
    wait_cycles(6);
    rd(umt_pkg::REG_IRQ_ENABLE, enable);
    rd(umt_pkg::REG_IRQ_STATUS, status);
    if (code >= 0) begin
      if (!status[2]) fail($sformatf("%s: IRQ_STATUS error bit clear", what));
      if (enable[2] && sif.irq !== 1'b1) fail($sformatf("%s: irq_o low with the error enabled", what));
    end else if (status[2]) begin
      fail($sformatf("%s: IRQ_STATUS error bit set with no error", what));
    end
    check_errors((code >= 0) ? (1 << code) : 0, what, expected_slot);
    wait_cycles(4);
    rd(umt_pkg::REG_IRQ_STATUS, status);
    if (status[2]) fail($sformatf("%s: IRQ_STATUS error bit set after ERR_STATUS was cleared", what));
    if (enable[2:0] == 3'b100 && sif.irq !== 1'b0)
      fail($sformatf("%s: irq_o high after ERR_STATUS was cleared", what));
  endtask

  task automatic error_codes();
    umt_slot_txn base;
    byte values[$];
    logic [31:0] value;
    int unsigned slot;
    int unsigned slot_ends;
    int unsigned overruns;
    int unsigned ticks;
    int first;

    base = load_case("css_uss_css");
    if (base == null) return;
    env.seq.irq_enable = 3'b100;
    env.seq.slot_cycles = 20000;
    bring_up(5);
    issue_slots = 1'b1;
    write_coresets(base.coreset);
    commit_coresets(base.coreset, env.seq.hw_slot + 1);
    wait_ticks_apart(300);
    tick_slot();
    expect_error(-1, "after bring-up");

    // table write while a commit is armed
    slot = env.seq.hw_slot;
    late_tables(base);
    wr_expect(16'(umt_pkg::RNTI_POOL_BASE + 4), {15'd0, 1'b1, ~base.pool[1].value},
              umt_pkg::AXI_RESP_SLVERR, "RNTI write while a commit is armed");
    rd_expect(16'(umt_pkg::RNTI_POOL_BASE + 4), {15'd0, base.pool[1].valid, base.pool[1].value},
              '1, "RNTI entry after a refused write");
    expect_error(umt_pkg::ERR_TABLE_WR_ARMED, "table write while armed", int'(slot));

    // commit refused, its slot's SLOT_END flagged
    wr_expect(umt_pkg::REG_COMMIT, 32'((slot + 2) % 65536), umt_pkg::AXI_RESP_SLVERR,
              "COMMIT two slots ahead");
    late_for[(slot+2)%65536] = 1'b1;
    rd_expect(umt_pkg::REG_COMMIT, 32'h8000_0000 | slot, 32'h8000_FFFF,
              "armed commit after a refused one");
    expect_error(umt_pkg::ERR_LATE_COMMIT, "refused commit", int'(slot));

    // CORESET commit refused
    wr_expect(umt_pkg::REG_CORESET_COMMIT, slot, umt_pkg::AXI_RESP_SLVERR,
              "CORESET_COMMIT for the counter's slot");
    rd_expect(umt_pkg::REG_TABLE_STATUS, 0, 32'h4, "refused CORESET commit armed");
    expect_error(umt_pkg::ERR_CORESET_COMMIT, "refused CORESET commit", int'(slot));

    // CORESET write while a CORESET commit is armed; the armed set equals the working one
    commit_coresets(base.coreset, slot + 3);
    wr_expect(umt_pkg::CORESET_BASE, umt_slot_seq::coreset_cfg0(plain_coreset(0, 4)),
              umt_pkg::AXI_RESP_SLVERR, "CORESET write while armed");
    rd_expect(umt_pkg::CORESET_BASE, umt_slot_seq::coreset_cfg0(base.coreset[0]), '1,
              "CORESET shadow after a refused write");
    expect_error(umt_pkg::ERR_CORESET_WR_ARMED, "CORESET write while armed", int'(slot));

    // block past the cell's CCE count
    values = base.stream_llr[0];
    noise(values, 2);
    env.axis.send_block(0, values);
    expect_error(umt_pkg::ERR_STREAM_RANGE, "block past the CCE count", int'(slot));

    // beats with no start-of-block
    orphan_beats(2);
    expect_error(umt_pkg::ERR_STREAM_FRAMING, "beats with no start-of-block", int'(slot));

    // the slot decodes the case; the next one gets a block still open at its tick, which
    // keeps its complete CCEs
    filling.tx = base.tx;
    filling.set_cell_llrs(0, base.stream_llr[0]);
    wait_ticks_apart(env.seq.slot_cycles);
    tick_slot();
    late_tables(base);
    values = base.stream_llr[0];
    env.axis.send_block(0, values, 60);
    values = values[0:8*umt_pkg::LLRS_PER_CCE-1];
    filling.tx = base.tx;
    filling.set_cell_llrs(0, values);
    wait_ticks_apart(env.seq.slot_cycles);
    tick_slot();
    env.axis.finish_block();
    expect_error(umt_pkg::ERR_STREAM_OPEN_AT_TICK, "block open at a tick");

    // write response error on the next slot's first burst
    settle();
    late_tables(base);
    send_case(base);
    env.mem.error_resp = umt_pkg::AXI_RESP_SLVERR;
    env.mem.error_burst.delete();
    env.mem.error_burst[port_bursts] = 1'b1;
    wait_ticks_apart(env.seq.slot_cycles);
    tick_slot();
    wait_ticks_apart(env.seq.slot_cycles);
    tick_slot();
    settle();
    env.mem.error_burst.delete();
    rd(umt_pkg::REG_RING_ERR_IDX, value);
    if (!value[31]) fail("RING_ERR_IDX not valid after a write error");
    expect_error(umt_pkg::ERR_AXI_WRITE, "write response error");
    rd_expect(umt_pkg::REG_RING_ERR_IDX, 0, 32'h8000_0000, "RING_ERR_IDX after ERR_STATUS cleared");
    if (env.lost_records == 0) fail("no record write failed");

    // slot late-commit flag of the refused commit, then the ring held full until a slot
    // is overrun
    wait_ticks_apart(2000);
    tick_slot();
    settle();
    expect_error(-1, "slots after the write error");
    env.fw_hold = 1'b1;
    bring_up(1);
    issue_slots = 1'b0;
    ring_check = 1'b1;
    got.delete();
    got_resp.delete();
    first = int'(env.seq.hw_slot);
    ticks = 0;
    value = 0;
    while (value == 0 && ticks < 40) begin
      wait_ticks_apart(400);
      tick_slot();
      ticks++;
      wait_cycles(300);
      rd(umt_pkg::REG_OVERRUN_COUNT, value);
    end
    if (value == 0) begin
      fail($sformatf("OVERRUN_COUNT still 0 after %0d ticks with the ring held full", ticks));
      return;
    end
    expect_error(umt_pkg::ERR_OVERRUN, "ring held full across ticks");
    fw_run = 1'b1;
    fw_gap_min = 20;
    fw_gap_max = 60;
    fw_batch = 2;
    fork
      fw_loop();
    join_none
    repeat (3) begin
      wait_ticks_apart(3000);
      tick_slot();
      ticks++;
    end
    wait_cycles(2000);
    fw_run = 1'b0;
    wait_cycles(200);
    fw_consume();
    check_got(0, 1'b0, first, slot_ends, overruns);
    if (overruns == 0) fail("no SLOT_END reported an overrun");
    if (slot_ends + overruns != ticks)
      fail($sformatf("%0d slot ends and %0d overruns for %0d ticks", slot_ends, overruns, ticks));
    rd_expect(umt_pkg::REG_OVERRUN_COUNT, overruns, '1, "OVERRUN_COUNT");
    ring_check = 1'b0;
    env.fw_release(fw_index);
  endtask

  // one cell of 16 CCEs, cell 1 unconfigured, pool entries 0 to 3 valid and 4 not; set 0
  // holds entries 0 to 3, set 1 is empty and set 2 holds only the invalid entry
  function umt_slot_txn reason_tables(int unsigned reason);
    umt_slot_txn txn = new();
    for (int r = 0; r < 5; r++) begin
      txn.pool[r].valid = (r < 4);
      txn.pool[r].value = 16'(16'h1357 + 16'h0101 * r);
    end
    txn.rnti_set[0] = 16'h000F;
    txn.rnti_set[2] = 16'h0010;
    for (int d = 0; d < 5; d++) begin
      txn.desc[d].cell_id = 0;
      txn.desc[d].dci_size0 = 8'd20;
      txn.desc[d].dci_size1 = 8'd30;
      txn.desc[d].cinit = 31'h0000_0155;
      txn.desc[d].cand_first = umt_pkg::CAND_W'(2 * d);
      txn.desc[d].cand_count = 2;
    end
    txn.desc[0].valid = 1'b1;
    txn.cand[0] = '{first_cce: 8'd0, al: umt_pkg::AL2};
    txn.cand[1] = '{first_cce: 8'd4, al: umt_pkg::AL4};
    case (reason)
      umt_pkg::SKIP_AL_INVALID: begin
        txn.cand[1].al = umt_pkg::al_e'(3'd5);
        txn.desc[1].valid = 1'b1;
        txn.cand[2] = '{first_cce: 8'd8, al: umt_pkg::al_e'(3'd7)};
        txn.desc[1].cand_count = 1;
      end
      umt_pkg::SKIP_CCE_RANGE: begin
        txn.cand[1] = '{first_cce: 8'd15, al: umt_pkg::AL2};
        txn.desc[1].valid = 1'b1;
        txn.desc[1].cell_id = 1;
        txn.cand[2] = '{first_cce: 8'd0, al: umt_pkg::AL1};
        txn.cand[3] = '{first_cce: 8'd16, al: umt_pkg::AL1};
        if (umt_pkg::NUM_CELLS < 8) begin
          txn.desc[2].valid = 1'b1;
          txn.desc[2].cell_id = umt_pkg::CELL_W'(umt_pkg::NUM_CELLS);
          txn.cand[4] = '{first_cce: 8'd0, al: umt_pkg::AL1};
          txn.desc[2].cand_count = 1;
        end
      end
      umt_pkg::SKIP_ALIGN: begin
        txn.cand[1] = '{first_cce: 8'd2, al: umt_pkg::AL4};
        txn.desc[1].valid = 1'b1;
        txn.cand[2] = '{first_cce: 8'd1, al: umt_pkg::AL2};
        txn.desc[1].cand_count = 1;
      end
      umt_pkg::SKIP_A_RANGE: begin
        txn.desc[1].valid = 1'b1;
        txn.desc[1].two_sizes = 1'b1;
        txn.desc[1].dci_size0 = 8'd0;
        txn.desc[1].dci_size1 = 8'(umt_pkg::MAX_A + 1);
        txn.cand[2] = '{first_cce: 8'd8, al: umt_pkg::AL8};
        txn.desc[1].cand_count = 1;
      end
      umt_pkg::SKIP_K_GT_E: begin
        txn.desc[1].valid = 1'b1;
        txn.desc[1].two_sizes = 1'b1;
        txn.desc[1].dci_size0 = 8'd84;
        txn.desc[1].dci_size1 = 8'd85;
        txn.cand[2] = '{first_cce: 8'd3, al: umt_pkg::AL1};
        txn.desc[1].cand_count = 1;
      end
      umt_pkg::SKIP_EMPTY_SET: begin
        txn.desc[1].valid = 1'b1;
        txn.desc[1].rnti_set = 1;
        txn.desc[2].valid = 1'b1;
        txn.desc[2].rnti_set = 2;
        txn.cand[2] = '{first_cce: 8'd8, al: umt_pkg::AL8};
        txn.cand[3] = '{first_cce: 8'd2, al: umt_pkg::AL1};
        txn.cand[4] = '{first_cce: 8'd2, al: umt_pkg::AL2};
        txn.desc[2].cand_count = 1;
      end
      umt_pkg::SKIP_CCE_MISSING: begin
        txn.cand[1] = '{first_cce: 8'd8, al: umt_pkg::AL8};
      end
      umt_pkg::SKIP_CLASS_BUDGET: begin
        // five descriptors of two sizes each on one cell: ten classes, two over budget
        for (int d = 1; d < 5; d++) begin
          txn.desc[d].valid = 1'b1;
          txn.desc[d].two_sizes = 1'b1;
          txn.desc[d].dci_size0 = 8'(40 + 2 * d);
          txn.desc[d].dci_size1 = 8'(41 + 2 * d);
          txn.desc[d].cand_first = 2;
          txn.desc[d].cand_count = 1;
        end
        txn.cand[2] = '{first_cce: 8'd1, al: umt_pkg::AL1};
      end
      default: ;
    endcase
    return txn;
  endfunction

  task automatic skip_reasons();
    umt_pkg::skip_e reasons[$] = '{umt_pkg::SKIP_AL_INVALID, umt_pkg::SKIP_CCE_RANGE,
                                   umt_pkg::SKIP_ALIGN, umt_pkg::SKIP_A_RANGE,
                                   umt_pkg::SKIP_K_GT_E, umt_pkg::SKIP_EMPTY_SET,
                                   umt_pkg::SKIP_CCE_MISSING, umt_pkg::SKIP_CLASS_BUDGET};
    umt_pkg::coreset_t cells[umt_pkg::NUM_CELLS];
    byte values[$];
    int unsigned skips_before;

    env.seq.irq_enable = 3'b100;
    bring_up(5);
    issue_slots = 1'b1;
    foreach (cells[c]) cells[c] = '0;
    cells[0] = plain_coreset(0, 16);
    write_coresets(cells);
    commit_coresets(cells, env.seq.hw_slot + 1);
    wait_ticks_apart(300);
    tick_slot();
    expect_error(-1, "after bring-up");
    noise(values, 12);

    // one slot per reason; CCEs 12 to 15 are never sent
    foreach (reasons[i]) begin
      string what = $sformatf("SKIP reason %0d", reasons[i]);
      skips_before = env.scoreboard.skips_matched;
      late_tables(reason_tables(reasons[i]));
      send_cell(0, values);
      wait_ticks_apart(500);
      tick_slot();
      wait_ticks_apart(6000);
      tick_slot();
      settle();
      if (env.scoreboard.skips_matched == skips_before)
        fail($sformatf("%s: no SKIP record matched", what));
      if (reasons[i] == umt_pkg::SKIP_CCE_MISSING) expect_error(-1, what);
      else expect_error(umt_pkg::ERR_DESC_INVALID, what, int'(env.seq.hw_slot - 1));
    end
  endtask

  // one descriptor of two sizes over count candidates, each on its own AL1 CCE; with odd
  // the last candidate has one size only, from a second descriptor
  function umt_slot_txn full_list_tables(int unsigned count, bit odd);
    umt_slot_txn txn = new();
    txn.pool[0] = '{valid: 1'b1, value: 16'h2468};
    txn.pool[1] = '{valid: 1'b1, value: 16'h1111};
    txn.rnti_set[3] = 16'h0003;
    txn.desc[0].valid = 1'b1;
    txn.desc[0].two_sizes = 1'b1;
    txn.desc[0].cell_id = 0;
    txn.desc[0].rnti_set = 3;
    txn.desc[0].dci_size0 = 8'd12;
    txn.desc[0].dci_size1 = 8'd24;
    txn.desc[0].cinit = 31'h0001_2345;
    txn.desc[0].cand_first = 0;
    txn.desc[0].cand_count = umt_pkg::CAND_CNT_W'(count);
    for (int i = 0; i < int'(count); i++) txn.cand[i] = '{first_cce: 8'(i), al: umt_pkg::AL1};
    if (odd) begin
      txn.desc[0].cand_count = umt_pkg::CAND_CNT_W'(count - 1);
      txn.desc[1] = txn.desc[0];
      txn.desc[1].two_sizes = 1'b0;
      txn.desc[1].cand_first = umt_pkg::CAND_W'(count - 1);
      txn.desc[1].cand_count = 1;
    end
    return txn;
  endfunction

  task automatic list_full();
    umt_pkg::coreset_t cells[umt_pkg::NUM_CELLS];
    byte values[$];
    int unsigned skips_before;

    env.seq.irq_enable = 3'b100;
    env.fw_min_delay = 20;
    env.fw_max_delay = 200;
    bring_up(6);
    issue_slots = 1'b1;
    wr_expect(umt_pkg::REG_CTRL, 32'h1, 0, "CTRL with DTX_EN low");
    env.seq.screen.dtx_enable = 1'b0;
    filling.screen = env.seq.screen;
    foreach (cells[c]) cells[c] = '0;
    cells[0] = plain_coreset(0, umt_pkg::BANK_CCES);
    write_coresets(cells);
    commit_coresets(cells, env.seq.hw_slot + 1);
    wait_ticks_apart(300);
    tick_slot();
    expect_error(-1, "after bring-up");

    // exactly NUM_DECODES decodes, then every further pair finds the list full; the second
    // slot stays one pair under the enumeration budget
    noise(values, umt_pkg::NUM_DECODES);
    late_tables(full_list_tables(umt_pkg::NUM_DECODES / 2, 1'b0), 1'b0);
    send_cell(0, values);
    wait_ticks_apart(3000);
    tick_slot();
    wait_ticks_apart(env.seq.slot_cycles);
    tick_slot();
    settle();
    expect_error(-1, "a list filled exactly");

    skips_before = env.scoreboard.skips_matched;
    late_tables(full_list_tables(umt_pkg::NUM_CAND, 1'b1), 1'b0);
    send_cell(0, values);
    wait_ticks_apart(3000);
    tick_slot();
    wait_ticks_apart(env.seq.slot_cycles);
    tick_slot();
    settle(800000);
    if (env.scoreboard.skips_matched - skips_before != 2 * umt_pkg::NUM_CAND - 1 - umt_pkg::NUM_DECODES)
      fail($sformatf("%0d SKIP records matched, expected %0d LIST_FULL",
                     env.scoreboard.skips_matched - skips_before,
                     2 * umt_pkg::NUM_CAND - 1 - umt_pkg::NUM_DECODES));
    expect_error(umt_pkg::ERR_LIST_FULL, "decode list full", int'(env.seq.hw_slot - 1));
  endtask

  task automatic enum_budget();
    umt_pkg::coreset_t cells[umt_pkg::NUM_CELLS];
    umt_slot_txn tables;

    env.seq.irq_enable = 3'b100;
    env.fw_min_delay = 20;
    env.fw_max_delay = 200;
    bring_up(6);
    issue_slots = 1'b1;
    foreach (cells[c]) cells[c] = '0;
    cells[0] = plain_coreset(0, umt_pkg::BANK_CCES);
    write_coresets(cells);
    commit_coresets(cells, env.seq.hw_slot + 1);
    wait_ticks_apart(300);
    tick_slot();
    expect_error(-1, "after bring-up");

    // 2 x NUM_CAND pairs on CCEs that never arrive, then one pair more
    tables = new();
    tables.pool[0] = '{valid: 1'b1, value: 16'h0BAD};
    tables.rnti_set[0] = 16'h0001;
    for (int i = 0; i < umt_pkg::NUM_CAND; i++)
      tables.cand[i] = '{first_cce: 8'(i), al: umt_pkg::AL1};
    tables.desc[0].valid = 1'b1;
    tables.desc[0].two_sizes = 1'b1;
    tables.desc[0].dci_size0 = 8'd30;
    tables.desc[0].dci_size1 = 8'd31;
    tables.desc[0].cinit = 31'h0000_7777;
    tables.desc[0].cand_count = umt_pkg::CAND_CNT_W'(umt_pkg::NUM_CAND);
    late_tables(tables, 1'b0);
    wait_ticks_apart(500);
    tick_slot();
    wait_ticks_apart(20000);
    tick_slot();
    settle(800000);
    expect_error(-1, "exactly 2 x NUM_CAND pairs");

    tables.desc[1] = tables.desc[0];
    tables.desc[1].two_sizes = 1'b0;
    tables.desc[1].cand_count = 1;
    tables.desc[1].cinit = 31'h0000_7778;
    tables.desc[2] = tables.desc[0];
    tables.desc[2].cinit = 31'h0000_7779;
    late_tables(tables, 1'b0);
    wait_ticks_apart(500);
    tick_slot();
    wait_ticks_apart(20000);
    tick_slot();
    settle(800000);
    expect_error(umt_pkg::ERR_ENUM_BUDGET, "more than 2 x NUM_CAND pairs",
                 int'(env.seq.hw_slot - 1));
  endtask

  // deadline

  localparam int STATE_DONE = 3;

  // the CSS case plus a descriptor of two larger sizes on three more candidates
  function umt_slot_txn deadline_tables(umt_slot_txn base);
    umt_slot_txn txn = new();
    int unsigned free_cand = 0;
    int unsigned free_desc = 0;
    copy_tables(txn, base);
    foreach (base.desc[d]) begin
      if (!base.desc[d].valid) continue;
      free_desc = d + 1;
      if (int'(base.desc[d].cand_first + base.desc[d].cand_count) > free_cand)
        free_cand = base.desc[d].cand_first + base.desc[d].cand_count;
    end
    txn.desc[free_desc] = base.desc[0];
    txn.desc[free_desc].two_sizes = 1'b1;
    txn.desc[free_desc].dci_size0 = 8'd100;
    txn.desc[free_desc].dci_size1 = 8'(umt_pkg::MAX_A);
    txn.desc[free_desc].cand_first = umt_pkg::CAND_W'(free_cand);
    txn.desc[free_desc].cand_count = 3;
    txn.cand[free_cand] = '{first_cce: 8'd4, al: umt_pkg::AL4};
    txn.cand[free_cand+1] = '{first_cce: 8'd12, al: umt_pkg::AL4};
    txn.cand[free_cand+2] = '{first_cce: 8'd8, al: umt_pkg::AL8};
    return txn;
  endfunction

  // one decode as descriptor, first CCE, AL and size
  static function logic [31:0] decode_key(int unsigned desc, int unsigned first_cce,
                                          int unsigned al, int unsigned size);
    return {3'(desc), 8'(first_cce), 3'(al), 8'(size), 10'd0};
  endfunction

  // decode keys in dispatch order: highest AL first, enumeration order within an AL
  static function void dispatch_order(umt_slot_txn txn, ref logic [31:0] keys[$]);
    keys.delete();
    for (int al = 4; al >= 0; al--) begin
      foreach (txn.desc[d]) begin
        if (!txn.desc[d].valid) continue;
        for (int i = 0; i < int'(txn.desc[d].cand_count); i++) begin
          umt_pkg::cand_t cand = txn.cand[int'(txn.desc[d].cand_first) + i];
          if (int'(cand.al) != al) continue;
          keys.push_back(decode_key(d, cand.first_cce, cand.al, txn.desc[d].dci_size0));
          if (txn.desc[d].two_sizes)
            keys.push_back(decode_key(d, cand.first_cce, cand.al, txn.desc[d].dci_size1));
        end
      end
    end
  endfunction

  static function logic [31:0] record_key(umt_pkg::rec_t rec);
    umt_pkg::rec_dci_t dci = umt_pkg::rec_dci_t'(rec);
    return decode_key(dci.cand.desc, dci.cand.first_cce, dci.cand.al, dci.cand.dci_size);
  endfunction

  // what became of each decode of the slot, from the records on the write port
  function void slot_outcome(int unsigned slot, logic [31:0] keys[$], longint unsigned deadline,
                             umt_deadline_point point);
    point.state.delete();
    point.written.delete();
    foreach (keys[k]) begin
      point.state.push_back(-1);
      point.written.push_back(0);
    end
    foreach (port_rec[i]) begin
      umt_pkg::rec_hdr_t hdr = header(port_rec[i]);
      int index = -1;
      if (int'(hdr.slot) != slot) continue;
      if (!(hdr.rec_type inside {umt_pkg::REC_DCI, umt_pkg::REC_DTX, umt_pkg::REC_ABORT})) continue;
      foreach (keys[k]) if (keys[k] == record_key(port_rec[i])) index = k;
      if (index < 0) begin
        fail($sformatf("record of no decode: %s", umt_scoreboard::describe(port_rec[i])));
        continue;
      end
      if (hdr.rec_type == umt_pkg::REC_ABORT) begin
        umt_pkg::rec_abort_t abort_rec = umt_pkg::rec_abort_t'(port_rec[i]);
        point.state[index] = int'(abort_rec.stage);
      end else if (point.state[index] != STATE_DONE) begin
        point.state[index] = STATE_DONE;
        point.written[index] = port_rec_cycle[i] - deadline;
      end
    end
    foreach (keys[k])
      if (point.state[k] < 0) fail($sformatf("slot %0d: decode %0d gave no record", slot, k));
  endfunction

  static function logic [31:0] job_key(umt_pkg::job_t job);
    return decode_key(job.desc, job.first_cce, job.al, job.dci_size);
  endfunction

  // the engine of each decode's job, from the job monitor's log; a decode aborted as
  // never dispatched has no job, and every other decode has exactly one
  function void slot_engines(int unsigned slot, logic [31:0] keys[$], umt_deadline_point point);
    umt_job_entry_t jobs[$];
    umt_verdict_entry_t verdicts[$];
    int jobs_of[$];
    point.engine.delete();
    point.in_verdict.delete();
    foreach (keys[k]) begin
      point.engine.push_back(-1);
      point.in_verdict.push_back(1'b0);
      jobs_of.push_back(0);
    end
    umt_job_log::select(slot, jobs);
    foreach (jobs[j]) begin
      logic [31:0] key = job_key(jobs[j].job);
      int index = -1;
      foreach (keys[k]) if (keys[k] == key) index = k;
      if (index < 0) begin
        fail($sformatf("slot %0d: job of no decode on engine %0d", slot, jobs[j].engine));
        continue;
      end
      point.engine[index] = int'(jobs[j].engine);
      jobs_of[index]++;
    end
    foreach (keys[k]) begin
      if (point.state[k] == umt_pkg::ABORT_QUEUED && jobs_of[k] != 0)
        fail($sformatf("slot %0d: decode %0d aborted as never dispatched has a job", slot, k));
      if (point.state[k] != umt_pkg::ABORT_QUEUED && jobs_of[k] != 1)
        fail($sformatf("slot %0d: decode %0d has %0d jobs", slot, k, jobs_of[k]));
    end

    // a verdict the deadline fell into must end in the decode's records
    umt_job_log::select_verdicts(slot, verdicts);
    foreach (verdicts[v]) begin
      if (!verdicts[v].ticked) continue;
      foreach (keys[k]) begin
        if (keys[k] != job_key(verdicts[v].job)) continue;
        point.in_verdict[k] = 1'b1;
        if (point.state[k] != STATE_DONE)
          fail($sformatf("slot %0d: decode %0d was in its verdict at the deadline but gave ABORT stage %0d",
                         slot, k, point.state[k]));
      end
    end
  endfunction

  // one slot of the victim tables whose deadline follows its start by about offset cycles
  task automatic deadline_slot(umt_slot_txn tables, umt_slot_txn base, longint unsigned offset,
                               logic [31:0] keys[$], output umt_deadline_point point);
    int unsigned victim;
    longint unsigned start;
    logic [31:0] aborts;
    int unsigned expected_aborts = 0;
    point = new();
    settle();
    port_rec.delete();
    port_rec_cycle.delete();
    late_tables(tables, 1'b0);
    send_case(base);
    wait_ticks_apart(300);
    victim = filling.slot;
    tick_slot();
    start = port_tick;
    wait_ticks_apart(int'(offset));
    tick_slot();
    point.offset = port_tick - start;
    settle();
    slot_outcome(victim, keys, port_tick, point);
    slot_engines(victim, keys, point);
    foreach (point.state[k]) if (point.state[k] >= 0 && point.state[k] != STATE_DONE) expected_aborts++;
    rd(umt_pkg::REG_ABORT_COUNT, aborts);
    if (aborts != expected_aborts)
      fail($sformatf("deadline %0d cycles after the start: ABORT_COUNT %0d, %0d ABORT records",
                     point.offset, aborts, expected_aborts));
    wr_expect(umt_pkg::REG_ABORT_COUNT, 0, 0, "ABORT_COUNT clear");
    expect_error(-1, $sformatf("deadline %0d cycles after the start", point.offset));
  endtask

  task automatic deadline_mid_decode();
    umt_slot_txn base;
    umt_slot_txn tables;
    umt_slot_txn skips = new();
    byte part[$];
    umt_dci_tx part_tx[$];
    int unsigned stalled_slot;
    int unsigned next_slot;
    logic [31:0] keys[$];
    umt_deadline_point calibration;
    umt_deadline_point points[$];
    longint unsigned margins[4] = '{10, 22, 34, 50};
    logic [31:0] aborts;
    longint unsigned done_at[$];
    longint unsigned offsets[$];
    longint unsigned last_done = 0;
    longint unsigned step;
    int unsigned pairs;
    int unsigned engines;
    int unsigned pair_cycles[$];
    int unsigned walk;
    bit seen[int];
    bit queued_behind;

    base = load_case("css_uss_css");
    if (base == null) return;
    tables = deadline_tables(base);
    dispatch_order(tables, keys);
    pairs = keys.size();
    engines = (pairs < umt_pkg::NUM_ENGINES) ? pairs : umt_pkg::NUM_ENGINES;
    env.seq.irq_enable = 3'b100;
    env.mem.aw_ready_percent = 100;
    env.mem.w_ready_percent = 100;
    env.mem.min_resp_delay = 0;
    env.mem.max_resp_delay = 2;
    env.fw_min_delay = 5;
    env.fw_max_delay = 40;
    bring_up(6);
    issue_slots = 1'b1;
    write_coresets(base.coreset);
    commit_coresets(base.coreset, env.seq.hw_slot + 1);
    wait_ticks_apart(300);
    tick_slot();

    // a slot long enough for every decode gives the cycle of each one's first record
    deadline_slot(tables, base, 30000, keys, calibration);
    foreach (calibration.state[k]) begin
      if (calibration.state[k] != STATE_DONE) fail($sformatf("calibration decode %0d aborted", k));
      done_at.push_back(calibration.offset + calibration.written[k]);
      if (done_at[k] > last_done) last_done = done_at[k];

      // every engine is free at the start, so decode k of the first round goes to engine k
      if (k < int'(engines) && calibration.engine[k] != k)
        fail($sformatf("calibration decode %0d ran on engine %0d", k, calibration.engine[k]));
    end
    if (failed) return;
    $display("deadline_mid_decode: %0d decodes, last record %0d cycles after the start", pairs,
             last_done);

    // offsets: densely over the first setups once enumeration is over (cycle W + 3), around
    // each first-round verdict and coarsely up to the last record
    walk_timing(tables, pair_cycles, walk);
    for (longint unsigned offset = walk + 24; offset < walk + 444; offset += 28)
      offsets.push_back(offset);
    for (int e = 0; e < int'(engines); e++)
      foreach (margins[j]) offsets.push_back(done_at[e] - margins[j]);
    step = (last_done / 24 > 60) ? last_done / 24 : 60;
    for (longint unsigned offset = walk + 420; offset < last_done + 80; offset += step)
      offsets.push_back(offset);
    offsets.shuffle();

    foreach (offsets[n]) begin
      umt_deadline_point point;
      int place;
      deadline_slot(tables, base, offsets[n], keys, point);
      if (failed) return;
      place = points.size();
      while (place > 0 && points[place-1].offset > point.offset) place--;
      points.insert(place, point);
    end

    foreach (points[n]) begin
      umt_deadline_point point = points[n];
      int dispatched = 0;
      int in_setup = 0;
      int in_decode = 0;
      string states = "";
      foreach (point.state[k]) states = {states, $sformatf(" %0d", point.state[k])};
      $display("deadline %0d cycles after the start: states%s", point.offset, states);

      // dispatch order is a prefix, one job per stage and engine
      foreach (point.state[k]) begin
        if (point.state[k] != umt_pkg::ABORT_QUEUED) begin
          if (dispatched != k)
            fail($sformatf("deadline %0d: decode %0d dispatched after decode %0d was not",
                           point.offset, k, dispatched));
          dispatched = k + 1;
        end
        if (point.state[k] == umt_pkg::ABORT_SETUP) in_setup++;
        if (point.state[k] == umt_pkg::ABORT_DECODE) in_decode++;

        // a decode that finished well before the deadline in the calibration slot
        if (point.state[k] != STATE_DONE && done_at[k] + 24 < point.offset)
          fail($sformatf("deadline %0d: decode %0d aborted in stage %0d, its record came at %0d",
                         point.offset, k, point.state[k], done_at[k]));

        // stages never go back as the deadline moves later
        if (n > 0 && points[n-1].offset + 8 < point.offset &&
            points[n-1].state[k] > point.state[k])
          fail($sformatf("decode %0d in stage %0d at deadline %0d but %0d at %0d", k,
                         points[n-1].state[k], points[n-1].offset, point.state[k], point.offset));
      end
      if (in_setup > umt_pkg::NUM_ENGINES || in_decode > umt_pkg::NUM_ENGINES)
        fail($sformatf("deadline %0d: %0d decodes aborted in setup and %0d in decode",
                       point.offset, in_setup, in_decode));

      // coverage per engine, as the job monitor saw the dispatch
      foreach (point.state[k]) begin
        int engine = point.engine[k];
        if (engine >= 0) begin
          if (point.in_verdict[k]) seen[8*engine+STATE_DONE] = 1'b1;
          else if (point.state[k] != STATE_DONE) seen[8*engine+point.state[k]] = 1'b1;
        end
        if (point.state[k] == umt_pkg::ABORT_QUEUED && dispatched > 0) queued_behind = 1'b1;
      end
    end
    for (int e = 0; e < umt_pkg::NUM_ENGINES; e++) begin
      if (!seen.exists(8 * e + umt_pkg::ABORT_SETUP))
        fail($sformatf("engine %0d never aborted in setup", e));
      if (!seen.exists(8 * e + umt_pkg::ABORT_DECODE))
        fail($sformatf("engine %0d never aborted in decode", e));
      if (!seen.exists(8 * e + STATE_DONE))
        fail($sformatf("no deadline fell in the verdict of engine %0d", e));
    end
    if (!queued_behind) fail("no decode was left queued behind busy engines");
    if (failed) return;

    // under output stall, with the next slot's SKIP records and decodes waiting behind
    // the aborts; that slot streams CCEs 0 to 7 only, so its AL8 candidates are skipped
    copy_tables(skips, base);
    part = base.stream_llr[0];
    part = part[0:8*umt_pkg::LLRS_PER_CCE-1];
    foreach (base.tx[t]) if (base.tx[t].first_cce + (1 << int'(base.tx[t].al)) <= 8) part_tx.push_back(base.tx[t]);
    settle();
    write_tables(tables, 1'b0);
    wr_expect(umt_pkg::REG_COMMIT, 32'((env.seq.hw_slot + 1) % 65536), 0, "early COMMIT");
    tables_for[(env.seq.hw_slot+1)%65536] = tables;
    wait_ticks_apart(300);
    tick_slot();
    send_case(base);
    write_tables(skips, 1'b0);
    wr_expect(umt_pkg::REG_COMMIT, 32'((env.seq.hw_slot + 1) % 65536), 0, "early COMMIT");
    tables_for[(env.seq.hw_slot+1)%65536] = skips;
    wait_ticks_apart(600);
    stalled_slot = filling.slot;
    tick_slot();
    next_slot = filling.slot;
    filling.tx = part_tx;
    send_cell(0, part);
    wait_cycles($urandom_range(400, 100));
    env.mem.stall = 1'b1;
    wait_ticks_apart(int'(done_at[pairs/2]));
    tick_slot();
    wait_cycles($urandom_range(3000, 500));
    env.mem.stall = 1'b0;
    wait_ticks_apart(12000);
    tick_slot();
    settle();
    rd(umt_pkg::REG_ABORT_COUNT, aborts);
    if (aborts == 0) fail("no decode aborted under output stall");
    wr_expect(umt_pkg::REG_ABORT_COUNT, 0, 0, "ABORT_COUNT clear");
    expect_error(-1, "deadline under output stall");

    // the slot started by that deadline decodes in full and writes its SKIP records
    begin
      int unsigned stalled_aborts = 0;
      int unsigned next_aborts = 0;
      int unsigned next_skips = 0;
      int unsigned next_dcis = 0;
      foreach (port_rec[i]) begin
        umt_pkg::rec_hdr_t hdr = header(port_rec[i]);
        if (int'(hdr.slot) == stalled_slot && hdr.rec_type == umt_pkg::REC_ABORT) stalled_aborts++;
        if (int'(hdr.slot) != next_slot) continue;
        if (hdr.rec_type == umt_pkg::REC_ABORT) next_aborts++;
        if (hdr.rec_type == umt_pkg::REC_SKIP) next_skips++;
        if (hdr.rec_type == umt_pkg::REC_DCI) next_dcis++;
      end
      if (stalled_aborts != aborts)
        fail($sformatf("deadline under output stall: ABORT_COUNT %0d, %0d ABORT records", aborts,
                       stalled_aborts));
      if (next_aborts != 0 || next_skips == 0 || next_dcis < part_tx.size())
        fail($sformatf("slot after the stalled deadline: %0d ABORT, %0d SKIP and %0d DCI records for %0d DCIs sent",
                       next_aborts, next_skips, next_dcis, part_tx.size()));
    end

    // the next slot decodes in full
    begin
      umt_deadline_point last;
      int unsigned found_before = env.scoreboard.tx_found;
      deadline_slot(tables, base, 30000, keys, last);
      foreach (last.state[k])
        if (last.state[k] != STATE_DONE) fail($sformatf("decode %0d aborted in the last slot", k));
      if (env.scoreboard.tx_found - found_before != base.tx.size())
        fail($sformatf("%0d of %0d DCIs found in the last slot", env.scoreboard.tx_found - found_before,
                       base.tx.size()));
    end
  endtask

  // walk cycle of every pair after the tick's cycle that starts the slot, and the walk's
  // length W: the walk starts two cycles after the tick, and each descriptor takes a cycle
  // to load, one per pair and one to move on
  static function void walk_timing(umt_slot_txn txn, ref int unsigned pair_cycles[$],
                                   output int unsigned walk);
    int unsigned next = 2;
    pair_cycles.delete();
    foreach (txn.desc[d]) begin
      int unsigned pairs = 0;
      if (txn.desc[d].valid && int'(txn.desc[d].cand_first) < umt_pkg::NUM_CAND) begin
        int unsigned count = txn.desc[d].cand_count;
        if (int'(txn.desc[d].cand_first) + count > umt_pkg::NUM_CAND)
          count = umt_pkg::NUM_CAND - int'(txn.desc[d].cand_first);
        pairs = count * (txn.desc[d].two_sizes ? 2 : 1);
      end
      for (int unsigned p = 0; p < pairs; p++) pair_cycles.push_back(next + 1 + p);
      next += 2 + pairs;
    end
    walk = next - 2;
  endfunction

  // two ticks in consecutive cycles, which tick_slot cannot give because the sequencer's
  // tick drops slot_tick_i for a cycle after each pulse; the bookkeeping is tick_slot's
  task automatic tick_twice(output bit both_seen);
    @(posedge sif.clk);
    sif.slot_tick <= 1'b1;
    @(posedge sif.clk);
    both_seen = sif.slot_tick;
    count_tick();
    @(posedge sif.clk);
    both_seen &= sif.slot_tick;
    sif.slot_tick <= 1'b0;
    count_tick();
  endtask

  function void count_tick();
    env.seq.cycles_since_tick = 0;
    env.seq.hw_slot = (env.seq.hw_slot + 1) % (1 << umt_pkg::SLOT_W);
    closed = filling;
    if (coreset_slot >= 0 && env.seq.hw_slot == coreset_slot) begin
      working = coreset_next;
      coreset_slot = -1;
    end
    filling = new_slot();
    register_closed();
  endfunction

  // one slot of the tables with its deadline about offset cycles after its start; a
  // deadline before the end of the enumeration cuts the walk, and an offset of 1 places
  // the deadline in the START cycle
  task automatic enum_deadline_slot(umt_slot_txn tables, umt_slot_txn base, longint unsigned offset,
                                    int unsigned pair_cycles[$], int unsigned walk,
                                    output longint unsigned measured, output bit cut,
                                    output int unsigned pairs_seen,
                                    output int unsigned abort_records);
    int unsigned victim;
    longint unsigned start;
    logic [31:0] aborts;
    logic [31:0] slot_value;
    int unsigned min_pairs = 0;
    int unsigned max_pairs = 0;
    int unsigned other_records = 0;
    bit slot_end_seen = 1'b0;
    umt_pkg::rec_slot_end_t slot_end;
    abort_records = 0;
    settle();
    port_rec.delete();
    port_rec_cycle.delete();
    late_tables(tables, 1'b0);
    send_case(base);
    wait_ticks_apart(300);
    victim = filling.slot;
    if (offset == 1) begin
      bit both_seen;
      tick_twice(both_seen);
      if (!both_seen) fail("slot_tick_i was not high in two consecutive cycles");
      measured = 1;
      rd(umt_pkg::REG_SLOT, slot_value);
      if (int'(slot_value[umt_pkg::SLOT_W-1:0]) != env.seq.hw_slot)
        fail($sformatf("SLOT is %0d after two ticks in consecutive cycles, expected %0d",
                       slot_value[umt_pkg::SLOT_W-1:0], env.seq.hw_slot));
    end else begin
      tick_slot();
      start = port_tick;
      wait_ticks_apart(int'(offset));
      tick_slot();
      measured = port_tick - start;
    end

    // the enumeration ends in cycle T + W + 3; the scheduler chapter's walk timing puts a
    // pair walked by D - 3 into the slot and one walked from D on out of it, and the two
    // cycles between are left open
    cut = measured < longint'(walk) + 3;
    if (cut) begin
      foreach (pair_cycles[p]) begin
        if (longint'(pair_cycles[p]) + 3 <= measured) min_pairs++;
        if (longint'(pair_cycles[p]) + 1 <= measured) max_pairs++;
      end
      env.scoreboard.cut_enumeration(victim, min_pairs, max_pairs);
    end
    settle();

    pairs_seen = 0;
    foreach (port_rec[i]) begin
      umt_pkg::rec_hdr_t hdr = header(port_rec[i]);
      if (int'(hdr.slot) != victim) continue;
      if (hdr.rec_type == umt_pkg::REC_ABORT) abort_records++;
      else if (hdr.rec_type != umt_pkg::REC_SLOT_END) other_records++;
      if (hdr.rec_type == umt_pkg::REC_SLOT_END) begin
        slot_end = umt_pkg::rec_slot_end_t'(port_rec[i]);
        slot_end_seen = 1'b1;
        pairs_seen = slot_end.pairs;
        if (slot_end.flags[UMT_SE_ENUM_DEADLINE] != cut)
          fail($sformatf("deadline %0d cycles after the start, walk of %0d cycles: ENUM_DEADLINE flag %0b",
                         measured, walk, slot_end.flags[UMT_SE_ENUM_DEADLINE]));
      end
    end
    if (!slot_end_seen) fail($sformatf("deadline %0d cycles after the start: no SLOT_END", measured));

    // in the START cycle the walk has not begun, so the slot is closed empty with the flag
    // alone
    if (offset == 1 && slot_end_seen &&
        (slot_end.flags != 8'(1 << UMT_SE_ENUM_DEADLINE) || slot_end.pairs != 0 ||
         slot_end.decodes != 0 || slot_end.skips != 0 || slot_end.aborts != 0 ||
         slot_end.merged != 0 || abort_records != 0 || other_records != 0))
      fail($sformatf("deadline in the START cycle: SLOT_END flags %b, %0d pairs, %0d decodes, %0d skips, %0d aborts, %0d merged, %0d other records",
                     slot_end.flags, slot_end.pairs, slot_end.decodes, slot_end.skips,
                     slot_end.aborts, slot_end.merged, abort_records + other_records));
    rd(umt_pkg::REG_ABORT_COUNT, aborts);
    if (aborts != abort_records)
      fail($sformatf("deadline %0d cycles after the start: ABORT_COUNT %0d, %0d ABORT records",
                     measured, aborts, abort_records));
    wr_expect(umt_pkg::REG_ABORT_COUNT, 0, 0, "ABORT_COUNT clear");
    if (cut)
      expect_error(UMT_ERR_ENUM_DEADLINE, $sformatf("deadline %0d cycles after the start", measured),
                   int'((victim + 1) % 65536));
    else expect_error(-1, $sformatf("deadline %0d cycles after the start", measured));
  endtask

  localparam longint unsigned FULL_OFFSET = 30000;

  // deadlines from the slot's start to past the end of its enumeration, densely around
  // that end; the scoreboard predicts a cut slot from the pairs it reports
  task automatic deadline_in_enum();
    umt_slot_txn base;
    umt_slot_txn tables;
    int unsigned pair_cycles[$];
    int unsigned walk;
    longint unsigned offsets[$];
    int unsigned partial = 0;
    int unsigned whole_cut = 0;
    int unsigned after = 0;
    int unsigned start_cycle = 0;
    longint unsigned measured;
    bit cut;
    int unsigned pairs_seen;
    int unsigned abort_records;

    base = load_case("css_uss_css");
    if (base == null) return;
    tables = deadline_tables(base);
    walk_timing(tables, pair_cycles, walk);
    env.seq.irq_enable = 3'b100;
    env.mem.aw_ready_percent = 100;
    env.mem.w_ready_percent = 100;
    env.fw_min_delay = 5;
    env.fw_max_delay = 40;
    bring_up(6);
    issue_slots = 1'b1;
    write_coresets(base.coreset);
    commit_coresets(base.coreset, env.seq.hw_slot + 1);
    wait_ticks_apart(300);
    tick_slot();

    // a deadline in the START cycle first and again after the sweep, each followed by a
    // slot with a distant deadline that must decode in full
    offsets.push_back(1);
    offsets.push_back(FULL_OFFSET);
    for (longint unsigned offset = 2; offset + 6 < walk; offset += 3) offsets.push_back(offset);
    for (longint unsigned offset = walk - 6; offset <= walk + 8; offset++) offsets.push_back(offset);
    offsets.push_back(1);
    offsets.push_back(FULL_OFFSET);
    while (offsets.size() != 0) begin
      longint unsigned offset = offsets.pop_front();
      enum_deadline_slot(tables, base, offset, pair_cycles, walk, measured, cut, pairs_seen,
                         abort_records);
      $display("deadline_in_enum: deadline %0d cycles after the start, walk %0d cycles: %s, %0d of %0d pairs",
               measured, walk, cut ? "cut" : "not cut", pairs_seen, pair_cycles.size());
      if (offset == 1 && cut && pairs_seen == 0) start_cycle++;
      if (offset == FULL_OFFSET && (cut || pairs_seen != pair_cycles.size() || abort_records != 0))
        fail($sformatf("slot after a deadline in the START cycle: %0d of %0d pairs, %0d ABORT records",
                       pairs_seen, pair_cycles.size(), abort_records));
      if (cut && pairs_seen > 0 && pairs_seen < pair_cycles.size()) partial++;
      if (cut && pairs_seen == pair_cycles.size()) whole_cut++;
      if (!cut) after++;
      if (failed) return;
    end
    if (start_cycle != 2) fail("a deadline in the START cycle did not close its slot empty");
    if (partial == 0) fail("no deadline cut the walk between two pairs");
    if (whole_cut == 0) fail("no deadline fell after the last pair and before the end of the enumeration");
    if (after == 0) fail("no deadline fell after the end of the enumeration");
  endtask

  // budget stop and deadline

  localparam int unsigned BUDGET_MARGIN = 20;
  localparam logic [31:0] SLOT_END_ERRORS = (32'(1) << umt_pkg::ERR_ENUM_BUDGET) |
      (32'(1) << umt_pkg::ERR_ENUM_DEADLINE) | (32'(1) << umt_pkg::ERR_LATE_COMMIT) |
      (32'(1) << umt_pkg::ERR_OVERRUN);

  // NUM_CAND - 2 candidates of two sizes in descriptor 0 and eight more in descriptor 1,
  // so the walk meets the budget four pairs into descriptor 1
  static function umt_slot_txn budget_tables();
    umt_slot_txn txn = new();
    txn.pool[0] = '{valid: 1'b1, value: 16'h1234};
    txn.rnti_set[0] = 16'h0001;
    for (int i = 0; i < umt_pkg::NUM_CAND; i++)
      txn.cand[i] = '{first_cce: umt_pkg::CCE_W'(4 * (i % 8)), al: umt_pkg::AL4};
    txn.desc[0].valid = 1'b1;
    txn.desc[0].two_sizes = 1'b1;
    txn.desc[0].cell_id = 0;
    txn.desc[0].rnti_set = 0;
    txn.desc[0].dci_size0 = 8'd20;
    txn.desc[0].dci_size1 = 8'd21;
    txn.desc[0].cand_first = 0;
    txn.desc[0].cand_count = umt_pkg::CAND_CNT_W'(umt_pkg::NUM_CAND - 2);
    txn.desc[1] = txn.desc[0];
    txn.desc[1].dci_size0 = 8'd30;
    txn.desc[1].dci_size1 = 8'd31;
    txn.desc[1].cand_count = 8;
    return txn;
  endfunction

  // one slot of the budget tables with its deadline about offset cycles after its start,
  // its SLOT_END and the error registers read after it
  task automatic budget_point(umt_slot_txn tables, byte values[$], longint unsigned offset,
                              int unsigned pair_cycles[$], int unsigned stop,
                              output longint unsigned measured,
                              output umt_pkg::rec_slot_end_t slot_end, output bit slot_end_seen,
                              output logic [31:0] status, output logic [31:0] first,
                              output int unsigned victim);
    longint unsigned start;
    int unsigned min_pairs = 0;
    int unsigned max_pairs = 0;
    logic [7:0] open_flags = '0;

    settle();
    port_rec.delete();
    port_rec_cycle.delete();
    wr_expect(umt_pkg::REG_ERR_STATUS, ERR_ALL, 0, "ERR_STATUS clear");
    late_tables(tables, 1'b0);
    send_cell(0, values);
    wait_ticks_apart(300);
    victim = filling.slot;
    tick_slot();
    start = port_tick;
    wait_ticks_apart(int'(offset));
    tick_slot();
    measured = port_tick - start;

    // a deadline up to the stop cycle cuts the walk before it meets the budget, and one 3
    // cycles after it comes after the end of the enumeration. For the two cycles between,
    // the scoreboard takes both flags from the record and the sweep checks them itself.
    if (measured <= longint'(stop) + 2) begin
      foreach (pair_cycles[p]) begin
        if (longint'(pair_cycles[p]) + 3 <= measured) min_pairs++;
        if (longint'(pair_cycles[p]) + 1 <= measured) max_pairs++;
      end
      env.scoreboard.cut_enumeration(victim, min_pairs, max_pairs);
    end
    if (measured > longint'(stop) && measured <= longint'(stop) + 2) begin
      open_flags[umt_pkg::SE_ENUM_DEADLINE] = 1'b1;
      open_flags[umt_pkg::SE_ENUM_BUDGET] = 1'b1;
      env.scoreboard.leave_flags_open(victim, open_flags);
    end
    settle();

    slot_end_seen = 1'b0;
    foreach (port_rec[i]) begin
      umt_pkg::rec_hdr_t hdr = header(port_rec[i]);
      if (int'(hdr.slot) != victim || hdr.rec_type != umt_pkg::REC_SLOT_END) continue;
      slot_end = umt_pkg::rec_slot_end_t'(port_rec[i]);
      slot_end_seen = 1'b1;
    end
    rd(umt_pkg::REG_ERR_STATUS, status);
    rd(umt_pkg::REG_ERR_FIRST, first);
  endtask

  // the deadline swept cycle by cycle across the walk's budget stop; every SLOT_END flag
  // that has an error must agree with ERR_STATUS, and ERR_FIRST with both
  task automatic budget_deadline();
    umt_pkg::coreset_t cells[umt_pkg::NUM_CELLS];
    umt_slot_txn tables;
    byte values[$];
    int unsigned pair_cycles[$];
    int unsigned walk;
    int unsigned stop;
    longint unsigned targets[$];
    longint shift = 0;
    bit measured_at[longint unsigned];
    int unsigned not_reached = 0;
    int unsigned budget_whole = 0;
    int unsigned budget_cut = 0;

    // the walk meets pair 2 x NUM_CAND + 1 in the cycle after the last pair it enumerates
    tables = budget_tables();
    walk_timing(tables, pair_cycles, walk);
    if (pair_cycles.size() <= 2 * umt_pkg::NUM_CAND) begin
      fail($sformatf("the tables hold %0d pairs, not more than 2 x NUM_CAND", pair_cycles.size()));
      return;
    end
    stop = pair_cycles[2 * umt_pkg::NUM_CAND];
    while (pair_cycles.size() > 2 * umt_pkg::NUM_CAND) void'(pair_cycles.pop_back());
    noise(values, 32);

    env.mem.aw_ready_percent = 100;
    env.mem.w_ready_percent = 100;
    env.fw_min_delay = 5;
    env.fw_max_delay = 40;
    bring_up(8);
    issue_slots = 1'b1;
    foreach (cells[c]) cells[c] = '0;
    cells[0] = plain_coreset(0, 32);
    write_coresets(cells);
    commit_coresets(cells, env.seq.hw_slot + 1);
    wait_ticks_apart(300);
    tick_slot();
    wait_ticks_apart(300);
    tick_slot();

    // the first point learns the offset between the wait and the ticks
    targets.push_back(stop - BUDGET_MARGIN - 4);
    for (longint unsigned target = stop - BUDGET_MARGIN; target <= stop + BUDGET_MARGIN; target++)
      targets.push_back(target);
    foreach (targets[n]) begin
      longint unsigned measured;
      umt_pkg::rec_slot_end_t slot_end;
      bit slot_end_seen;
      logic [31:0] status;
      logic [31:0] first;
      int unsigned victim;
      bit budget;
      bit cut;
      logic [umt_pkg::NUM_ERR-1:0] flagged;
      string what;

      budget_point(tables, values, longint'(targets[n]) - shift, pair_cycles, stop, measured,
                   slot_end, slot_end_seen, status, first, victim);
      if (n == 0) shift = longint'(measured) - longint'(targets[n]);
      measured_at[measured] = 1'b1;
      what = $sformatf("deadline %0d cycles after the start, budget stop at %0d", measured, stop);
      if (!slot_end_seen) begin
        fail($sformatf("%s: no SLOT_END", what));
        continue;
      end
      budget = slot_end.flags[umt_pkg::SE_ENUM_BUDGET];
      cut = slot_end.flags[umt_pkg::SE_ENUM_DEADLINE];
      $display("budget_deadline: %s: PAIRS %0d, flags %02h, overrun %0d, ERR_STATUS %03h, ERR_FIRST %08h",
               what, slot_end.pairs, slot_end.flags, slot_end.overrun, status, first);

      // flags against the interface specification's walk timing where it fixes them
      if (measured <= stop && (!cut || budget))
        fail($sformatf("%s: flags %02h, the deadline cuts the walk before the budget", what,
                       slot_end.flags));
      if (measured >= stop + 3 && (cut || !budget))
        fail($sformatf("%s: flags %02h, the enumeration ended at the budget before the deadline",
                       what, slot_end.flags));
      if (measured > stop && !budget)
        fail($sformatf("%s: flags %02h, the walk reached the budget before the deadline", what,
                       slot_end.flags));
      if (measured == stop + 1 && !cut)
        fail($sformatf("%s: flags %02h, the deadline comes before the end of the enumeration",
                       what, slot_end.flags));

      // every flag with an error against its ERR_STATUS bit
      if (budget != status[umt_pkg::ERR_ENUM_BUDGET])
        fail($sformatf("%s: SLOT_END flags %02h with ENUM_BUDGET %0b, ERR_STATUS %03h with ENUM_BUDGET %0b",
                       what, slot_end.flags, budget, status, status[umt_pkg::ERR_ENUM_BUDGET]));
      if (cut != status[umt_pkg::ERR_ENUM_DEADLINE])
        fail($sformatf("%s: SLOT_END flags %02h with ENUM_DEADLINE %0b, ERR_STATUS %03h with ENUM_DEADLINE %0b",
                       what, slot_end.flags, cut, status, status[umt_pkg::ERR_ENUM_DEADLINE]));
      if (slot_end.flags[umt_pkg::SE_LATE_COMMIT] != status[umt_pkg::ERR_LATE_COMMIT])
        fail($sformatf("%s: SLOT_END flags %02h, ERR_STATUS %03h, LATE_COMMIT differs", what,
                       slot_end.flags, status));
      if ((slot_end.overrun != 0) != status[umt_pkg::ERR_OVERRUN])
        fail($sformatf("%s: SLOT_END overrun field %0d, ERR_STATUS %03h", what, slot_end.overrun,
                       status));
      if ((status & ~SLOT_END_ERRORS) != 0)
        fail($sformatf("%s: ERR_STATUS %03h holds an error that the slot did not raise", what,
                       status));

      // ERR_FIRST: one of the bits set, and for the enumeration's errors the counter value
      // while the slot decodes
      if (first[8] != (status[UMT_NUM_ERR-1:0] != 0))
        fail($sformatf("%s: ERR_FIRST %08h with ERR_STATUS %03h", what, first, status));
      else if (first[8] && !status[first[3:0]])
        fail($sformatf("%s: ERR_FIRST code %0d, ERR_STATUS %03h", what, first[3:0], status));
      else if (first[8] && first[3:0] inside {4'(umt_pkg::ERR_ENUM_BUDGET), 4'(umt_pkg::ERR_ENUM_DEADLINE)} &&
               first[31:16] != 16'((victim + 1) % 65536))
        fail($sformatf("%s: ERR_FIRST slot %0d, expected %0d", what, first[31:16],
                       (victim + 1) % 65536));
      flagged = '0;
      flagged[umt_pkg::ERR_ENUM_BUDGET] = budget;
      flagged[umt_pkg::ERR_ENUM_DEADLINE] = cut;
      flagged[umt_pkg::ERR_LATE_COMMIT] = slot_end.flags[umt_pkg::SE_LATE_COMMIT];
      flagged[umt_pkg::ERR_OVERRUN] = slot_end.overrun != 0;
      check_software_view(what, env.scoreboard.sw.check_error_bits(status, flagged, '1));

      if (!budget) not_reached++;
      else if (cut) budget_cut++;
      else budget_whole++;
    end

    foreach (targets[n])
      if (n > 0 && !measured_at.exists(targets[n]))
        fail($sformatf("no deadline %0d cycles after the start", targets[n]));
    if (not_reached == 0) fail("no deadline cut the walk before it met the budget");
    if (budget_cut == 0) fail("no slot had the ENUM_BUDGET flag with its enumeration cut by the deadline");
    if (budget_whole == 0) fail("no slot had the ENUM_BUDGET flag with its enumeration ended before the deadline");
  endtask

  // tables rewritten while the last slot drains

  task automatic tables_rewrite_drain();
    umt_slot_txn base;
    umt_slot_txn other;
    umt_slot_txn rewritten;
    int unsigned drained_slot;
    longint unsigned commit_cycle;
    longint unsigned flip_cycle;
    int unsigned late_dcis = 0;
    int unsigned dcis = 0;
    umt_verdict_entry_t verdicts[$];
    umt_job_entry_t jobs[$];
    int unsigned finished_at_commit = 0;

    base = load_case("css_uss_css");
    other = load_case("css_uss_uss");
    if (base == null || other == null) return;

    // other's descriptors swapped and moved to set 5, its pool rotated
    rewritten = new();
    copy_tables(rewritten, other);
    foreach (rewritten.pool[r]) rewritten.pool[r] = other.pool[(r + 7) % umt_pkg::NUM_RNTI];
    rewritten.rnti_set[0] = 16'h0000;
    rewritten.rnti_set[5] = 16'hFFFF;
    rewritten.desc[0] = other.desc[1];
    rewritten.desc[1] = other.desc[0];
    rewritten.desc[0].rnti_set = 5;
    rewritten.desc[1].rnti_set = 5;

    env.seq.irq_enable = 3'b100;
    env.mem.min_resp_delay = 4;
    env.mem.max_resp_delay = 30;
    bring_up(4);
    issue_slots = 1'b1;
    write_coresets(base.coreset);
    commit_coresets(base.coreset, env.seq.hw_slot + 1);
    wait_ticks_apart(300);
    tick_slot();

    // the slot that will drain
    port_rec.delete();
    port_rec_cycle.delete();
    late_tables(base);
    send_case(base);
    wait_ticks_apart(2000);
    drained_slot = filling.slot;
    tick_slot();

    // its records held while the new tables go in for the next slot
    wait_cycles($urandom_range(200, 0));
    env.mem.stall = 1'b1;
    late_tables(rewritten, 1'b0);
    commit_cycle = port_cycle;
    umt_job_log::select_verdicts(drained_slot, verdicts);
    foreach (verdicts[v]) if (verdicts[v].done) finished_at_commit++;
    send_case(other);
    wait_ticks_apart($urandom_range(3000, 1800));
    tick_slot();
    flip_cycle = port_tick;
    wait_cycles($urandom_range(1500, 100));
    env.mem.w_ready_percent = 15;
    env.mem.stall = 1'b0;
    wait_cycles(3000);
    env.mem.w_ready_percent = 100;

    // the old tables once more
    late_tables(base);
    send_case(base);
    wait_ticks_apart(20000);
    tick_slot();
    wait_ticks_apart(20000);
    tick_slot();
    settle();

    // the drained slot's DCIs name the pool of its own tables
    foreach (port_rec[i]) begin
      umt_pkg::rec_dci_t dci = umt_pkg::rec_dci_t'(port_rec[i]);
      if (int'(dci.hdr.slot) != drained_slot || dci.hdr.rec_type != umt_pkg::REC_DCI) continue;
      dcis++;
      if (port_rec_cycle[i] > flip_cycle && port_rec_cycle[i] > commit_cycle) late_dcis++;
      if (!base.pool[dci.rnti_idx].valid || base.pool[dci.rnti_idx].value != dci.rnti)
        fail($sformatf("drained slot names RNTI %0d = %04h, its pool holds %04h", dci.rnti_idx,
                       dci.rnti, base.pool[dci.rnti_idx].value));
    end
    if (late_dcis == 0)
      fail($sformatf("none of the drained slot's %0d DCI records was written after the new tables were applied",
                     dcis));

    // a decode of the drained slot still queued or running when the new tables were committed
    umt_job_log::select(drained_slot, jobs);
    if (finished_at_commit >= jobs.size())
      fail($sformatf("all %0d decodes of the drained slot had ended before the commit", jobs.size()));
    expect_error(-1, "end of tables_rewrite_drain");
  endtask
endclass

`endif
