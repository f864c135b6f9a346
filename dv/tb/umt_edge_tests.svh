`ifndef UMT_EDGE_TESTS_SVH
`define UMT_EDGE_TESTS_SVH

class umt_edge_tests extends umt_corner_tests;
  // where the overrun of a tick near the close of the last closing slot went
  localparam int OVERRUN_EARLY = 0;
  localparam int OVERRUN_FOLLOWING = 1;
  localparam int OVERRUN_NONE = 2;

  localparam int unsigned EDGE_SLOT_CYCLES = 20000;

  // sweep points of overrun_at_close, kept across waits
  int unsigned sweep_offset[$];
  int sweep_outcome[$];

  function new(umt_env environment);
    super.new(environment);
  endfunction

  task automatic run(input string name, output bit known, output bit test_failed,
                     output string test_reason);
    super.run("", known, test_failed, test_reason);
    known = 1'b1;
    failed = 1'b0;
    reason = "";
    case (name)
      "overrun_at_close": overrun_at_close();
      "skip_store_full": skip_store_full();
      "coreset_duration0": coreset_duration0();
      "cell_overlap": cell_overlap();
      "early_close_tick": early_close_tick();
      "slot_boundaries": slot_boundaries();
      "held_verdict": held_verdict();
      "held_verdict_high": held_verdict_high();
      default: known = 1'b0;
    endcase
    if (known && !failed && ring_errors != 0) fail(ring_first_error);
    test_failed = failed;
    test_reason = reason;
  endtask

  static function int unsigned slot_after(int unsigned slot, int unsigned count);
    return (slot + count) % (1 << umt_pkg::SLOT_W);
  endfunction

  // overrun at the close

  // slots without tables tick with the write port stalled until one is overrun; the port
  // is released and offset cycles later a tick comes while the last closing slot queues its
  // SLOT_END, before it or after it
  task automatic overrun_point(input int unsigned offset, output int outcome,
                               output longint unsigned last_close);
    logic [31:0] value;
    int unsigned ticks = 0;
    int unsigned counted;
    int unsigned target;
    int unsigned first;
    int unsigned slot_ends;
    int unsigned overruns;
    int unsigned early = 0;
    int unsigned following = 0;
    bit target_seen = 1'b0;
    bit following_seen = 1'b0;
    longint unsigned tick_at;
    string what = $sformatf("tick %0d cycles after the release", offset);

    outcome = -1;
    last_close = 0;
    wait_cycles(200);
    fw_consume();
    got.delete();
    got_resp.delete();
    got_index.delete();
    port_rec.delete();
    port_rec_cycle.delete();
    first = env.seq.hw_slot;
    env.mem.stall = 1'b1;
    value = 0;
    while (value == 0 && ticks < 40) begin
      wait_ticks_apart(300);
      tick_slot();
      ticks++;
      wait_cycles(100);
      rd(umt_pkg::REG_OVERRUN_COUNT, value);
    end
    if (value == 0) begin
      fail($sformatf("%s: OVERRUN_COUNT still 0 after %0d ticks with the port stalled", what, ticks));
      env.mem.stall = 1'b0;
      return;
    end
    counted = value;

    // the tick that follows the release starts the slot the counter names, unless overrun
    target = env.seq.hw_slot;
    wait_cycles(50);
    env.mem.stall = 1'b0;
    repeat (offset) @(posedge sif.clk);
    sif.slot_tick <= 1'b1;
    @(posedge sif.clk);
    sif.slot_tick <= 1'b0;
    count_tick();
    wait_cycles(4);
    tick_at = port_tick;

    // one more slot, whose SLOT_END takes an overrun counted with the last close
    wait_ticks_apart(3000);
    tick_slot();
    wait_cycles(400);
    fw_consume();
    check_got(0, 1'b0, int'(first), slot_ends, overruns);
    rd(umt_pkg::REG_OVERRUN_COUNT, value);
    if (value != overruns)
      fail($sformatf("%s: OVERRUN_COUNT %0d, SLOT_END records report %0d", what, value, overruns));

    foreach (got[i]) begin
      umt_pkg::rec_hdr_t hdr = header(got[i]);
      umt_pkg::rec_slot_end_t slot_end = umt_pkg::rec_slot_end_t'(got[i]);
      int unsigned distance = (int'(hdr.slot) - int'(target) + 65536) % 65536;
      if (hdr.rec_type != umt_pkg::REC_SLOT_END) continue;
      if (distance == 0) begin
        target_seen = 1'b1;
        if (slot_end.overrun != 0)
          fail($sformatf("%s: %s", what, umt_scoreboard::describe(got[i])));
      end else if (distance == 1) begin
        following_seen = 1'b1;
        following = slot_end.overrun;
      end else if (distance < 32768) begin
        fail($sformatf("%s: SLOT_END of a slot after the last tick: %s", what,
                       umt_scoreboard::describe(got[i])));
      end else begin
        early += slot_end.overrun;
      end
    end

    // the write of the last SLOT_END before the tick, counted back from the tick
    foreach (port_rec[i]) begin
      umt_pkg::rec_hdr_t hdr = header(port_rec[i]);
      int unsigned distance = (int'(hdr.slot) - int'(target) + 65536) % 65536;
      if (hdr.rec_type == umt_pkg::REC_SLOT_END && distance >= 32768 && port_rec_cycle[i] > last_close)
        last_close = port_rec_cycle[i];
    end
    last_close = (last_close + offset + 1 > tick_at) ? last_close + offset + 1 - tick_at : 0;

    if (!following_seen) fail($sformatf("%s: no SLOT_END of slot %0d", what, slot_after(target, 1)));
    else if (target_seen && following == 0 && early == counted) outcome = OVERRUN_NONE;
    else if (!target_seen && following == 1 && early == counted) outcome = OVERRUN_FOLLOWING;
    else if (!target_seen && following == 0 && early == counted + 1) outcome = OVERRUN_EARLY;
    else
      fail($sformatf("%s: slot %0d %0s, %0d overruns before it with %0d counted, %0d in the next SLOT_END",
                     what, target, target_seen ? "decoded" : "not decoded", early, counted, following));
    expect_error(umt_pkg::ERR_OVERRUN, what);
    wr_expect(umt_pkg::REG_OVERRUN_COUNT, 0, 0, "OVERRUN_COUNT clear");
  endtask

  task automatic overrun_at_close();
    longint unsigned last_close;
    int outcome;
    int unsigned span;
    int previous = OVERRUN_EARLY;
    int unsigned following = 0;

    env.seq.irq_enable = 3'b100;
    env.mem.aw_ready_percent = 100;
    env.mem.w_ready_percent = 100;
    env.mem.min_resp_delay = 2;
    env.mem.max_resp_delay = 2;
    env.fw_hold = 1'b1;
    bring_up(8);
    issue_slots = 1'b0;
    ring_check = 1'b1;
    wait_ticks_apart(300);
    tick_slot();
    wait_cycles(400);
    fw_consume();
    expect_error(-1, "after bring-up");

    // a tick long after the release gives the write of the last SLOT_END, which bounds the
    // cycle in which it was queued
    overrun_point(1500, outcome, last_close);
    if (failed) return;
    if (outcome != OVERRUN_NONE) fail("a tick 1,500 cycles after the release was overrun");
    span = int'(last_close) + 2;
    $display("overrun_at_close: last SLOT_END written %0d cycles after the release", last_close);
    if (span > 400) fail($sformatf("last SLOT_END written %0d cycles after the release", last_close));
    if (failed) return;

    for (int unsigned offset = 0; offset <= span; offset++) begin
      overrun_point(offset, outcome, last_close);
      if (failed) return;
      sweep_offset.push_back(offset);
      sweep_outcome.push_back(outcome);
    end

    // the overrun goes into a SLOT_END queued after the tick, then into the following one
    // for a tick in the cycle of the last queue, then no slot is lost
    for (int n = 0; n < sweep_outcome.size(); n++) begin
      $display("overrun_at_close: tick %0d cycles after the release: %0s", sweep_offset[n],
               (sweep_outcome[n] == OVERRUN_EARLY) ? "overrun in the closing SLOT_END" :
               (sweep_outcome[n] == OVERRUN_FOLLOWING) ? "overrun in the following SLOT_END" :
               "slot decoded");
      if (sweep_outcome[n] < previous)
        fail($sformatf("tick %0d cycles after the release: outcome %0d after %0d", sweep_offset[n],
                       sweep_outcome[n], previous));
      if (sweep_outcome[n] == OVERRUN_FOLLOWING) following++;
      previous = sweep_outcome[n];
    end
    if (sweep_outcome[0] != OVERRUN_EARLY) fail("the tick in the release cycle was not overrun");
    if (sweep_outcome[sweep_outcome.size()-1] != OVERRUN_NONE)
      fail("the tick after the last SLOT_END was written was overrun");
    if (following == 0) fail("no tick met the cycle in which the last closing slot queued its SLOT_END");
    if (following > 1) fail($sformatf("%0d tick cycles put the overrun into the following SLOT_END", following));
    ring_check = 1'b0;
    env.fw_release(fw_index);
  endtask

  // SKIP records held in the skip store

  // one cell of sixteen CCEs, candidate i on CCE i mod 16 at AL1
  static function umt_slot_txn store_tables();
    umt_slot_txn txn = new();
    txn.pool[0] = '{valid: 1'b1, value: 16'h5A5A};
    txn.pool[3] = '{valid: 1'b1, value: 16'h0C0C};
    txn.rnti_set[0] = 16'h0009;
    for (int i = 0; i < umt_pkg::NUM_CAND; i++)
      txn.cand[i] = '{first_cce: umt_pkg::CCE_W'(i % 16), al: umt_pkg::AL1};
    for (int d = 0; d < 3; d++) begin
      txn.desc[d].rnti_set = 0;
      txn.desc[d].dci_size0 = 8'd20;
      txn.desc[d].dci_size1 = 8'd30;
      txn.desc[d].cinit = 31'h0000_2B67;
    end
    return txn;
  endfunction

  // three slots behind the stalled port: the fill slot, a slot of 2 x NUM_CAND skipped
  // pairs whose records cannot leave the skip store, and the last slot, enumerated while
  // they are held; with a decode, the last pair of the walk shows whether it was held
  task automatic store_round(umt_slot_txn fill, umt_slot_txn skips, umt_slot_txn last,
                             bit last_decodes);
    umt_job_entry_t jobs[$];
    byte values[$];
    int unsigned skips_before = env.scoreboard.skips_matched;
    int unsigned last_slot;
    int unsigned expected_skips;
    bit held;

    expected_skips = 1 + 4 * umt_pkg::NUM_CAND - (last_decodes ? 1 : 0);
    settle();
    env.mem.stall = 1'b1;
    late_tables(fill, 1'b0);
    noise(values, 12);
    send_cell(1, values);
    wait_ticks_apart(2000);
    tick_slot();
    late_tables(skips, 1'b0);
    wait_ticks_apart(EDGE_SLOT_CYCLES);
    tick_slot();
    late_tables(last, 1'b0);
    values.delete();
    noise(values, 16);
    send_cell(1, values);
    wait_ticks_apart(EDGE_SLOT_CYCLES);
    last_slot = filling.slot;
    tick_slot();

    // without a hold the last pair is walked in cycle T + 2 x NUM_CAND + 8 and its job
    // follows a few cycles after the end of the enumeration
    wait_cycles(4 * umt_pkg::NUM_CAND + 600);
    umt_job_log::select(last_slot, jobs);
    held = jobs.size() == 0;
    env.mem.stall = 1'b0;
    if (last_decodes)
      $display("skip_store_full: last pair of slot %0d %0s until the port was released", last_slot,
               held ? "held" : "not held");
    wait_ticks_apart(EDGE_SLOT_CYCLES);
    tick_slot();
    settle();
    umt_job_log::select(last_slot, jobs);
    if (jobs.size() != (last_decodes ? 1 : 0))
      fail($sformatf("slot %0d: %0d jobs", last_slot, jobs.size()));
    if (env.scoreboard.skips_matched - skips_before != expected_skips)
      fail($sformatf("slot %0d and the two before it: %0d SKIP records matched, expected %0d",
                     last_slot, env.scoreboard.skips_matched - skips_before, expected_skips));
    expect_error(-1, $sformatf("SKIP records of slot %0d held behind the stalled port", last_slot));
  endtask

  task automatic skip_store_full();
    umt_pkg::coreset_t cells[umt_pkg::NUM_CELLS];
    umt_slot_txn fill = store_tables();
    umt_slot_txn skips = store_tables();
    umt_slot_txn last = store_tables();

    // ten decodes on cell 1 fill the writer's buffer and part of the engine record FIFOs,
    // and a pair on a CCE that never arrives leaves a SKIP record and SLOT_END in the
    // scheduler's record FIFO
    fill.desc[0].valid = 1'b1;
    fill.desc[0].cell_id = 1;
    fill.desc[0].cand_count = 11;
    fill.cand[10].first_cce = 8'd12;

    // 2 x NUM_CAND pairs on cell 0, which streams nothing
    skips.desc[0].valid = 1'b1;
    skips.desc[0].two_sizes = 1'b1;
    skips.desc[0].cand_count = umt_pkg::CAND_CNT_W'(umt_pkg::NUM_CAND);

    // 2 x NUM_CAND - 1 skipped pairs, then a decode on cell 1 as the last pair of the walk
    last.desc[0].valid = 1'b1;
    last.desc[0].two_sizes = 1'b1;
    last.desc[0].cand_count = umt_pkg::CAND_CNT_W'(umt_pkg::NUM_CAND - 1);
    last.desc[1].valid = 1'b1;
    last.desc[1].cand_first = umt_pkg::CAND_W'(umt_pkg::NUM_CAND - 1);
    last.desc[1].cand_count = 1;
    last.desc[2] = last.desc[1];
    last.desc[2].cell_id = 1;

    env.seq.irq_enable = 3'b100;
    env.mem.aw_ready_percent = 100;
    env.mem.w_ready_percent = 100;
    env.mem.min_resp_delay = 0;
    env.mem.max_resp_delay = 4;
    env.fw_min_delay = 20;
    env.fw_max_delay = 200;
    env.fw_max_batch = 256;
    bring_up(11);
    issue_slots = 1'b1;
    foreach (cells[c]) cells[c] = '0;
    cells[0] = plain_coreset(0, 16);
    cells[1] = plain_coreset(1, 16);
    write_coresets(cells);
    commit_coresets(cells, env.seq.hw_slot + 1);
    wait_ticks_apart(300);
    tick_slot();
    settle();
    expect_error(-1, "after bring-up");

    // the last slot skips every pair, then it ends in a decode
    store_round(fill, skips, skips, 1'b0);
    store_round(fill, skips, last, 1'b1);
  endtask

  // CORESET DURATION 0

  task automatic coreset_duration0();
    string shapes[2] = '{"coreset_shape2", "coreset_shape3"};
    int unsigned found_before;

    env.seq.irq_enable = 3'b100;
    env.scoreboard.keep_records = 1'b1;
    bring_up(6);
    issue_slots = 1'b1;
    wait_ticks_apart(300);
    tick_slot();
    foreach (shapes[s]) begin
      umt_slot_txn base = load_case(shapes[s]);
      umt_pkg::coreset_t zero[umt_pkg::NUM_CELLS];
      int unsigned slot_zero;
      int unsigned slot_one;
      int unsigned expected_found = 0;
      if (base == null) return;
      if (base.coreset[0].duration != 1) begin
        fail($sformatf("%s is not a one-symbol CORESET", shapes[s]));
        return;
      end
      foreach (base.tx[t]) if (base.tx[t].ref_ok) expected_found++;
      found_before = env.scoreboard.tx_found;

      // the same case with DURATION 0, then with DURATION 1
      zero = base.coreset;
      zero[0].duration = 2'd0;
      write_coresets(zero);
      rd_expect(16'(umt_pkg::CORESET_BASE + 4), umt_slot_seq::coreset_cfg1(zero[0]), CORESET1_MASK,
                "CORESET_CFG1 with DURATION 0");
      commit_coresets(zero, env.seq.hw_slot + 1);
      wait_ticks_apart(300);
      tick_slot();
      slot_zero = filling.slot;
      late_tables(base);
      send_case(base);
      write_coresets(base.coreset);
      commit_coresets(base.coreset, env.seq.hw_slot + 1);
      wait_ticks_apart(EDGE_SLOT_CYCLES);
      tick_slot();
      slot_one = filling.slot;
      late_tables(base);
      send_case(base);
      wait_ticks_apart(EDGE_SLOT_CYCLES);
      tick_slot();
      wait_ticks_apart(EDGE_SLOT_CYCLES);
      tick_slot();
      settle();
      if (failed) return;

      if (env.scoreboard.tx_found - found_before < 2 * expected_found)
        fail($sformatf("%s: %0d of the %0d DCIs sent twice found", shapes[s],
                       env.scoreboard.tx_found - found_before, 2 * expected_found));
      same_records(slot_zero, slot_one, shapes[s]);
      expect_error(-1, {shapes[s], " with DURATION 0"});
    end
    env.scoreboard.keep_records = 1'b0;
  endtask

  // overlapping cells

  // the case's descriptors on cell 0 and a copy of them on each further cell up to cells
  static function umt_slot_txn cell_copies(umt_slot_txn base, int unsigned cells);
    umt_slot_txn txn = new();
    int unsigned count = 0;
    copy_tables(txn, base);
    foreach (base.desc[d]) if (base.desc[d].valid) count = d + 1;
    for (int unsigned c = 1; c < cells; c++) begin
      for (int unsigned d = 0; d < count; d++) begin
        txn.desc[c*count+d] = base.desc[d];
        txn.desc[c*count+d].cell_id = umt_pkg::CELL_W'(c);
      end
    end
    return txn;
  endfunction

  // the case's DCIs again on another cell, which streams the same block
  static function void copy_dcis(umt_slot_txn base, int unsigned cell_id, ref umt_dci_tx sent[$]);
    foreach (base.tx[t]) begin
      umt_dci_tx copy = new();
      copy.cell_id = cell_id;
      copy.first_cce = base.tx[t].first_cce;
      copy.al = base.tx[t].al;
      copy.dci_size = base.tx[t].dci_size;
      copy.rnti = base.tx[t].rnti;
      copy.payload = base.tx[t].payload;
      copy.cinit = base.tx[t].cinit;
      copy.ref_ok = base.tx[t].ref_ok;
      sent.push_back(copy);
    end
  endfunction

  // verdict records of one cell, slot and sequence numbers cleared
  function void cell_verdicts(int unsigned slot, int unsigned cell_id, ref umt_pkg::rec_t found[$]);
    umt_pkg::rec_t records[$];
    found.delete();
    if (!env.scoreboard.kept.exists(slot)) return;
    records = env.scoreboard.kept[slot];
    foreach (records[i]) begin
      umt_pkg::rec_dci_t dci = umt_pkg::rec_dci_t'(records[i]);
      if (!(dci.hdr.rec_type inside {umt_pkg::REC_DCI, umt_pkg::REC_DTX})) continue;
      if (dci.cand.cell_id == umt_pkg::CELL_W'(cell_id)) found.push_back(plain_record(records[i]));
    end
  endfunction

  // DCIs of the case that the float reference decoded and the slot reported on a cell
  function int unsigned dcis_found(int unsigned slot, int unsigned cell_id, umt_slot_txn base);
    umt_pkg::rec_t records[$];
    int unsigned found = 0;
    if (!env.scoreboard.kept.exists(slot)) return 0;
    records = env.scoreboard.kept[slot];
    foreach (base.tx[t]) begin
      bit seen = 1'b0;
      if (!base.tx[t].ref_ok) continue;
      foreach (records[i]) begin
        umt_pkg::rec_dci_t dci = umt_pkg::rec_dci_t'(records[i]);
        if (dci.hdr.rec_type == umt_pkg::REC_DCI && dci.cand.cell_id == umt_pkg::CELL_W'(cell_id) &&
            dci.cand.first_cce == umt_pkg::CCE_W'(base.tx[t].first_cce) && dci.cand.al == base.tx[t].al &&
            dci.cand.dci_size == umt_pkg::A_W'(base.tx[t].dci_size) && dci.rnti == base.tx[t].rnti)
          seen = 1'b1;
      end
      if (seen) found++;
    end
    return found;
  endfunction

  // every SKIP record of the slot names a dropped cell with reason CELL_OVERLAP, one for
  // each of their pairs, and SLOT_END counts them with no flag
  function void overlap_skips(int unsigned slot, umt_slot_txn tables, bit dropped[umt_pkg::NUM_CELLS]);
    umt_pkg::rec_t records[$];
    int unsigned pairs = 0;
    int unsigned skips = 0;
    foreach (tables.desc[d]) begin
      if (!tables.desc[d].valid || tables.desc[d].cell_id >= umt_pkg::NUM_CELLS) continue;
      if (dropped[tables.desc[d].cell_id])
        pairs += tables.desc[d].cand_count * (tables.desc[d].two_sizes ? 2 : 1);
    end
    if (!env.scoreboard.kept.exists(slot)) begin
      fail($sformatf("records of slot %0d not kept", slot));
      return;
    end
    records = env.scoreboard.kept[slot];
    foreach (records[i]) begin
      umt_pkg::rec_hdr_t hdr = header(records[i]);
      umt_pkg::rec_skip_t skip = umt_pkg::rec_skip_t'(records[i]);
      umt_pkg::rec_slot_end_t slot_end = umt_pkg::rec_slot_end_t'(records[i]);
      if (hdr.rec_type == umt_pkg::REC_SKIP) begin
        skips++;
        if (int'(skip.reason) != UMT_SKIP_CELL_OVERLAP || !dropped[skip.cand.cell_id])
          fail($sformatf("slot %0d: %s", slot, umt_scoreboard::describe(records[i])));
      end else if (hdr.rec_type == umt_pkg::REC_SLOT_END) begin
        if (slot_end.skips != 10'(pairs) || slot_end.flags != 0 ||
            slot_end.pairs != slot_end.decodes + slot_end.skips + slot_end.merged)
          fail($sformatf("slot %0d: %0d pairs of dropped cells, %s", slot, pairs,
                         umt_scoreboard::describe(records[i])));
      end else if (dropped[skip.cand.cell_id]) begin
        fail($sformatf("slot %0d: record of a dropped cell: %s", slot,
                       umt_scoreboard::describe(records[i])));
      end
    end
    if (skips != pairs)
      fail($sformatf("slot %0d: %0d SKIP records for %0d pairs of dropped cells", slot, skips, pairs));
  endfunction

  task automatic cell_overlap();
    umt_slot_txn base;
    umt_slot_txn alone;
    umt_slot_txn tables;
    umt_pkg::coreset_t cs_alone[umt_pkg::NUM_CELLS];
    umt_pkg::coreset_t cs_overlap[umt_pkg::NUM_CELLS];
    umt_pkg::coreset_t cs_apart[umt_pkg::NUM_CELLS];
    bit dropped[umt_pkg::NUM_CELLS];
    bit none[umt_pkg::NUM_CELLS];
    umt_pkg::rec_t reference[$];
    umt_pkg::rec_t seen[$];
    umt_dci_tx sent[$];
    byte values[$];
    int unsigned cells = (umt_pkg::NUM_CELLS < 3) ? umt_pkg::NUM_CELLS : 3;
    int unsigned slot_alone;
    int unsigned slot_overlap[2];
    int unsigned slot_apart;
    int unsigned expected_found = 0;

    base = load_case("css_uss_css");
    if (base == null) return;
    alone = cell_copies(base, 1);
    tables = cell_copies(base, cells);
    foreach (base.tx[t]) if (base.tx[t].ref_ok) expected_found++;

    // cell 0 alone; cell 1 over global CCEs 0 to 31 and, with three cells, cell 2 over 16
    // to 31, which meets cell 1 but not cell 0; then every cell apart
    foreach (cs_alone[c]) begin
      cs_alone[c] = '0;
      dropped[c] = 1'b0;
      none[c] = 1'b0;
    end
    cs_alone[0] = base.coreset[0];
    cs_overlap = cs_alone;
    cs_apart = cs_alone;
    for (int unsigned c = 1; c < cells; c++) begin
      cs_overlap[c] = base.coreset[0];
      cs_overlap[c].base16 = 4'(c - 1);
      cs_apart[c] = base.coreset[0];
      cs_apart[c].base16 = 4'(c);
      dropped[c] = 1'b1;
    end
    cs_overlap[1].num_cce = umt_pkg::CCE_CNT_W'(32);

    env.seq.irq_enable = 3'b100;
    env.scoreboard.keep_records = 1'b1;
    bring_up(6);
    issue_slots = 1'b1;
    write_coresets(cs_alone);
    commit_coresets(cs_alone, env.seq.hw_slot + 1);
    wait_ticks_apart(300);
    tick_slot();
    expect_error(-1, "after bring-up");

    // the case on cell 0 alone
    slot_alone = filling.slot;
    late_tables(alone);
    send_case(base);
    write_coresets(cs_overlap);
    commit_coresets(cs_overlap, env.seq.hw_slot + 1);
    wait_ticks_apart(EDGE_SLOT_CYCLES);
    tick_slot();
    expect_error(UMT_ERR_CELL_OVERLAP, "tick into an overlapping CORESET set", int'(env.seq.hw_slot));

    // two slots with overlapping cells, each cell streamed after cell 0 with noise that would
    // overwrite cell 0's CCEs
    for (int n = 0; n < 2; n++) begin
      slot_overlap[n] = filling.slot;
      late_tables(tables);
      send_case(base);
      for (int unsigned c = 1; c < cells; c++) begin
        values.delete();
        noise(values, cs_overlap[c].num_cce);
        send_cell(c, values);
      end
      if (n == 1) begin
        write_coresets(cs_apart);
        commit_coresets(cs_apart, env.seq.hw_slot + 1);
      end
      wait_ticks_apart(EDGE_SLOT_CYCLES);
      tick_slot();
      if (n == 0)
        expect_error(UMT_ERR_CELL_OVERLAP, "second tick with the overlap", int'(env.seq.hw_slot));
    end
    expect_error(-1, "tick into a CORESET set without overlap");

    // every cell decodes
    slot_apart = filling.slot;
    late_tables(tables);
    send_case(base);
    for (int unsigned c = 1; c < cells; c++) begin
      copy_dcis(base, c, sent);
      send_cell(c, base.stream_llr[0]);
    end
    foreach (sent[t]) filling.tx.push_back(sent[t]);
    wait_ticks_apart(EDGE_SLOT_CYCLES);
    tick_slot();
    wait_ticks_apart(EDGE_SLOT_CYCLES);
    tick_slot();
    settle();
    if (failed) return;
    expect_error(-1, "slots after the overlap");

    // cell 0 as when alone, the dropped cells skipped
    cell_verdicts(slot_alone, 0, reference);
    if (reference.size() == 0) fail($sformatf("slot %0d: no verdict record of cell 0", slot_alone));
    foreach (slot_overlap[n]) begin
      cell_verdicts(slot_overlap[n], 0, seen);
      if (seen.size() != reference.size())
        fail($sformatf("slot %0d: %0d verdict records of cell 0, %0d when alone", slot_overlap[n],
                       seen.size(), reference.size()));
      foreach (reference[i])
        if (!(reference[i] inside {seen}))
          fail($sformatf("slot %0d: cell 0 lacks %s", slot_overlap[n],
                         umt_scoreboard::describe(reference[i])));
      overlap_skips(slot_overlap[n], tables, dropped);
    end
    overlap_skips(slot_apart, tables, none);
    for (int unsigned c = 0; c < cells; c++) begin
      cell_verdicts(slot_apart, c, seen);
      if (seen.size() != reference.size())
        fail($sformatf("slot %0d: %0d verdict records of cell %0d, %0d of cell 0 alone", slot_apart,
                       seen.size(), c, reference.size()));
    end
    if (dcis_found(slot_alone, 0, base) != expected_found)
      fail($sformatf("slot %0d: %0d of %0d DCIs found on cell 0 alone", slot_alone,
                     dcis_found(slot_alone, 0, base), expected_found));
    for (int unsigned c = 0; c < cells; c++)
      if (dcis_found(slot_apart, c, base) != expected_found)
        fail($sformatf("slot %0d: %0d of %0d DCIs found on cell %0d", slot_apart,
                       dcis_found(slot_apart, c, base), expected_found, c));
    env.scoreboard.keep_records = 1'b0;
  endtask

  // two slots gave the same records apart from slot and sequence numbers, verdicts in any
  // order
  function void same_records(int unsigned first, int unsigned second, string what);
    umt_pkg::rec_t left[$];
    umt_pkg::rec_t right[$];
    bit used[int];
    if (!env.scoreboard.kept.exists(first) || !env.scoreboard.kept.exists(second)) begin
      fail($sformatf("%s: records of slot %0d or %0d not kept", what, first, second));
      return;
    end
    left = env.scoreboard.kept[first];
    right = env.scoreboard.kept[second];
    foreach (left[i]) left[i] = plain_record(left[i]);
    foreach (right[i]) right[i] = plain_record(right[i]);
    if (left.size() != right.size())
      fail($sformatf("%s: %0d records with DURATION 0, %0d with DURATION 1", what, left.size(),
                     right.size()));
    foreach (left[i]) begin
      int match = -1;
      foreach (right[j]) if (match < 0 && !used.exists(j) && right[j] == left[i]) match = j;
      if (match < 0) fail($sformatf("%s: with DURATION 0 only: %s", what, umt_scoreboard::describe(left[i])));
      else used[match] = 1'b1;
    end
  endfunction

  // slot boundaries

  localparam longint unsigned BOUNDARY_LIMIT = 60000;
  localparam longint unsigned CLOSE_CALIBRATION = 20000;
  localparam int unsigned ERR_OVERRUN_BIT = 1 << umt_pkg::ERR_OVERRUN;
  localparam int unsigned ERR_ENUM_DEADLINE_BIT = 1 << umt_pkg::ERR_ENUM_DEADLINE;

  // deadline of the slot that follows the swept one, from its start
  longint unsigned next_deadline;

  // the tables and a descriptor on cell 1, which streams nothing, so that its pairs give
  // SKIP records of reason CCE_MISSING after the decodes
  static function umt_slot_txn missing_tables(umt_slot_txn base, int unsigned candidates,
                                              bit two_sizes);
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
    txn.desc[free_desc].cell_id = 1;
    txn.desc[free_desc].two_sizes = two_sizes;
    txn.desc[free_desc].dci_size1 = 8'd20;
    txn.desc[free_desc].cand_first = umt_pkg::CAND_W'(free_cand);
    txn.desc[free_desc].cand_count = umt_pkg::CAND_CNT_W'(candidates);
    for (int unsigned i = 0; i < candidates; i++)
      txn.cand[free_cand+i] = '{first_cce: umt_pkg::CCE_W'(8 + i), al: umt_pkg::AL1};
    return txn;
  endfunction

  // pairs of the tables on one cell
  static function int unsigned cell_pairs(umt_slot_txn txn, int unsigned cell_id);
    int unsigned pairs = 0;
    foreach (txn.desc[d])
      if (txn.desc[d].valid && txn.desc[d].cell_id == umt_pkg::CELL_W'(cell_id))
        pairs += txn.desc[d].cand_count * (txn.desc[d].two_sizes ? 2 : 1);
    return pairs;
  endfunction

  // the case's cell and an empty cell 1 of sixteen CCEs
  task automatic boundary_coresets(umt_slot_txn base);
    umt_pkg::coreset_t cells[umt_pkg::NUM_CELLS];
    foreach (cells[c]) cells[c] = '0;
    cells[0] = base.coreset[0];
    cells[1] = plain_coreset(1, 16);
    write_coresets(cells);
    commit_coresets(cells, env.seq.hw_slot + 1);
    wait_ticks_apart(300);
    tick_slot();
    settle();
    expect_error(-1, "after bring-up");
  endtask

  function int unsigned port_count(int unsigned slot, umt_pkg::rec_type_e kind);
    int unsigned count = 0;
    foreach (port_rec[i]) begin
      umt_pkg::rec_hdr_t hdr = header(port_rec[i]);
      if (int'(hdr.slot) == slot && hdr.rec_type == kind) count++;
    end
    return count;
  endfunction

  function int unsigned port_records(int unsigned slot);
    int unsigned count = 0;
    foreach (port_rec[i]) if (int'(header(port_rec[i]).slot) == slot) count++;
    return count;
  endfunction

  // cycles of the slot's last verdict record and of its SLOT_END on the write port, 0 when
  // not written
  function void port_times(int unsigned slot, output longint unsigned last_verdict,
                           output longint unsigned slot_end);
    last_verdict = 0;
    slot_end = 0;
    foreach (port_rec[i]) begin
      umt_pkg::rec_hdr_t hdr = header(port_rec[i]);
      if (int'(hdr.slot) != slot) continue;
      if (hdr.rec_type inside {umt_pkg::REC_DCI, umt_pkg::REC_DTX}) last_verdict = port_rec_cycle[i];
      if (hdr.rec_type == umt_pkg::REC_SLOT_END) slot_end = port_rec_cycle[i];
    end
  endfunction

  task automatic wait_slot_end_written(int unsigned slot, string what);
    longint unsigned last_verdict;
    longint unsigned slot_end;
    longint unsigned waited = 0;
    port_times(slot, last_verdict, slot_end);
    while (slot_end == 0 && waited < BOUNDARY_LIMIT) begin
      wait_cycles(8);
      waited += 8;
      port_times(slot, last_verdict, slot_end);
    end
    if (slot_end == 0)
      fail($sformatf("%s: SLOT_END of slot %0d not written within %0d cycles", what, slot, waited));
  endtask

  // ABORT_COUNT against the ABORT records written since port_rec was cleared, then the
  // overrun count and the error bits, each cleared after
  task automatic check_counters(int unsigned overruns, int unsigned errors, string what);
    logic [31:0] value;
    int unsigned aborts = 0;
    foreach (port_rec[i]) if (header(port_rec[i]).rec_type == umt_pkg::REC_ABORT) aborts++;
    rd(umt_pkg::REG_ABORT_COUNT, value);
    if (value != aborts)
      fail($sformatf("%s: ABORT_COUNT %0d, %0d ABORT records", what, value, aborts));
    wr_expect(umt_pkg::REG_ABORT_COUNT, 0, 0, "ABORT_COUNT clear");
    rd(umt_pkg::REG_OVERRUN_COUNT, value);
    if (value != overruns) fail($sformatf("%s: OVERRUN_COUNT %0d, expected %0d", what, value, overruns));
    wr_expect(umt_pkg::REG_OVERRUN_COUNT, 0, 0, "OVERRUN_COUNT clear");
    check_errors(errors, what);
  endtask

  function void random_backpressure();
    env.mem.aw_ready_percent = $urandom_range(70, 15);
    env.mem.w_ready_percent = $urandom_range(70, 15);
    env.mem.min_resp_delay = $urandom_range(8, 0);
    env.mem.max_resp_delay = env.mem.min_resp_delay + $urandom_range(40, 0);
    env.fw_min_delay = 20;
    env.fw_max_delay = $urandom_range(600, 60);
    env.fw_max_batch = $urandom_range(8, 1);
    $display("slot_boundaries: AWREADY %0d%%, WREADY %0d%%, response delay %0d to %0d, firmware up to %0d cycles and %0d records",
             env.mem.aw_ready_percent, env.mem.w_ready_percent, env.mem.min_resp_delay,
             env.mem.max_resp_delay, env.fw_max_delay, env.fw_max_batch);
  endfunction

  // early close

  // the tables in one slot with its deadline offset cycles after its start, the next slot
  // decoding the same tables from that deadline, then a slot without tables
  task automatic early_close_point(umt_slot_txn tables, umt_slot_txn base, longint unsigned offset,
                                   output longint unsigned measured,
                                   output longint unsigned last_verdict,
                                   output longint unsigned slot_end, output int unsigned aborts);
    int unsigned swept;
    int unsigned next;
    longint unsigned start;
    string what;
    settle();
    port_rec.delete();
    port_rec_cycle.delete();
    late_tables(tables, 1'b0);
    send_case(base);
    wait_ticks_apart(300);
    swept = filling.slot;
    tick_slot();
    start = port_tick;
    next = filling.slot;
    late_tables(tables, 1'b0);
    send_case(base);
    if (env.seq.cycles_since_tick >= longint'(offset))
      fail($sformatf("the next slot's tables and LLRs took %0d cycles, past the deadline at %0d",
                     env.seq.cycles_since_tick, offset));
    wait_ticks_apart(int'(offset));
    tick_slot();
    measured = port_tick - start;
    what = $sformatf("deadline %0d cycles after the start", measured);
    wait_ticks_apart(int'(next_deadline));
    tick_slot();
    settle();
    port_times(swept, last_verdict, slot_end);
    if (last_verdict != 0) last_verdict -= start;
    if (slot_end != 0) slot_end -= start;
    aborts = port_count(swept, umt_pkg::REC_ABORT);
    if (port_count(next, umt_pkg::REC_ABORT) != 0)
      fail($sformatf("%s: the next slot was aborted at its own deadline", what));
    check_counters(0, 0, what);
  endtask

  // a slot that closes early, with its deadline swept over the cycles in which its last
  // records are queued and written
  task automatic early_close_tick();
    umt_slot_txn base;
    umt_slot_txn tables;
    longint unsigned measured;
    longint unsigned last_verdict;
    longint unsigned slot_end;
    longint unsigned shift;
    longint unsigned calibration_verdict;
    longint unsigned targets[$];
    int unsigned aborts;
    int unsigned aborted_points = 0;
    int unsigned previous_aborts = 0;
    bit near_close[int];

    base = load_case("css_uss_css");
    if (base == null) return;

    // four engines finish the four decodes of the case before the next slot's tables are
    // written, so the large build decodes ten
    tables = missing_tables((umt_pkg::NUM_ENGINES > 1) ? deadline_tables(base) : base, 3, 1'b0);
    env.seq.irq_enable = 3'b100;
    env.mem.aw_ready_percent = 100;
    env.mem.w_ready_percent = 100;
    env.mem.min_resp_delay = 2;
    env.mem.max_resp_delay = 2;
    env.fw_min_delay = 5;
    env.fw_max_delay = 40;
    bring_up(6);
    issue_slots = 1'b1;
    ring_check = 1'b1;
    boundary_coresets(base);

    next_deadline = CLOSE_CALIBRATION;
    early_close_point(tables, base, CLOSE_CALIBRATION, measured, last_verdict, slot_end, aborts);
    if (failed) return;
    $display("early_close_tick: last verdict record %0d and SLOT_END %0d cycles after the start",
             last_verdict, slot_end);
    if (aborts != 0 || last_verdict < 100 || slot_end <= last_verdict || slot_end > last_verdict + 200) begin
      fail($sformatf("calibration slot: %0d ABORT records, last verdict record at %0d, SLOT_END at %0d",
                     aborts, last_verdict, slot_end));
      return;
    end
    shift = measured - CLOSE_CALIBRATION;
    calibration_verdict = last_verdict;
    next_deadline = slot_end + 2000;

    // every eighth cycle over the last decodes, every fourth up to the closing records,
    // then every cycle
    for (longint unsigned t = last_verdict - 400; t < last_verdict - 24; t += 8) targets.push_back(t);
    for (longint unsigned t = last_verdict - 24; t < slot_end - 24; t += 4) targets.push_back(t);
    for (longint unsigned t = slot_end - 24; t <= slot_end + 3; t++) targets.push_back(t);
    foreach (targets[n]) begin
      int relative;
      early_close_point(tables, base, targets[n] - shift, measured, last_verdict, slot_end, aborts);
      if (failed) return;
      relative = int'(measured) - int'(slot_end);
      $display("early_close_tick: deadline %0d cycles after the start, %0d from the SLOT_END write, %0d ABORT records",
               measured, relative, aborts);
      if (aborts != 0) aborted_points++;
      if (n > 0 && aborts > previous_aborts)
        fail($sformatf("deadline %0d cycles after the start aborted %0d decodes, %0d at the point before",
                       measured, aborts, previous_aborts));
      previous_aborts = aborts;
      if (aborts != 0 && measured >= calibration_verdict)
        fail($sformatf("deadline %0d cycles after the start aborted %0d decodes, all verdicts were written by %0d",
                       measured, aborts, calibration_verdict));
      if (relative >= -16 && relative <= 0) near_close[relative] = 1'b1;
    end
    if (aborted_points == 0) fail("no deadline fell before the last decode's verdict");
    if (near_close.num() < 8)
      fail($sformatf("only %0d deadlines fell within 16 cycles before the SLOT_END write", near_close.num()));
    ring_check = 1'b0;
  endtask

  // slot boundaries under backpressure

  // a deadline while the slot's decodes run, and the next slot decoding the same tables at
  // once behind its records; the next deadline waits for the cut slot's SLOT_END, so it
  // is no overrun
  task automatic deadline_round(umt_slot_txn busy, umt_slot_txn base);
    int unsigned cut_slot;
    int unsigned next_slot;
    int unsigned offset = $urandom_range(6000, 300);
    string what;
    random_backpressure();
    settle();
    port_rec.delete();
    port_rec_cycle.delete();
    late_tables(busy, 1'b0);
    send_case(base);
    wait_ticks_apart(300);
    cut_slot = filling.slot;
    tick_slot();
    next_slot = filling.slot;
    late_tables(busy, 1'b0);
    send_case(base);
    wait_ticks_apart(offset);
    tick_slot();
    what = $sformatf("deadline %0d cycles into slot %0d", offset, cut_slot);
    wait_ticks_apart(12000);
    wait_slot_end_written(cut_slot, what);
    tick_slot();
    settle();
    $display("slot_boundaries: deadline %0d cycles into slot %0d: %0d ABORT records, slot %0d %0d ABORT records",
             offset, cut_slot, port_count(cut_slot, umt_pkg::REC_ABORT), next_slot,
             port_count(next_slot, umt_pkg::REC_ABORT));
    check_counters(0, 0, what);
  endtask

  // a slot closes early behind the stalled write port with more SKIP records than the
  // record FIFOs hold, so its SLOT_END cannot be queued. Its own deadline is no overrun,
  // but the next tick, with the slot past that deadline and still closing, overruns the
  // slot it would start.
  task automatic stalled_close(umt_slot_txn early, umt_slot_txn base);
    umt_verdict_entry_t verdicts[$];
    umt_job_entry_t jobs[$];
    int unsigned closing_slot;
    int unsigned next_slot;
    int unsigned lost_slot;
    int unsigned decodes = cell_pairs(early, 0);
    int unsigned done = 0;
    longint unsigned waited = 0;
    string what = "slot closed early behind the stalled port";

    env.mem.aw_ready_percent = 100;
    env.mem.w_ready_percent = 100;
    env.mem.min_resp_delay = 0;
    env.mem.max_resp_delay = 4;
    env.fw_min_delay = 20;
    env.fw_max_delay = 200;
    env.fw_max_batch = 16;
    settle();
    port_rec.delete();
    port_rec_cycle.delete();
    env.mem.stall = 1'b1;
    late_tables(early, 1'b0);
    send_case(base);
    wait_ticks_apart(300);
    closing_slot = filling.slot;
    tick_slot();
    next_slot = filling.slot;
    late_tables(base, 1'b0);
    send_case(base);

    // every verdict done before the deadline
    while ((jobs.size() < decodes || done < decodes) && waited < BOUNDARY_LIMIT) begin
      wait_cycles(16);
      waited += 16;
      umt_job_log::select(closing_slot, jobs);
      umt_job_log::select_verdicts(closing_slot, verdicts);
      done = 0;
      foreach (verdicts[v]) if (verdicts[v].done) done++;
    end
    if (jobs.size() != decodes || done != decodes) begin
      fail($sformatf("%s: %0d jobs and %0d verdicts done of %0d decodes", what, jobs.size(), done,
                     decodes));
      env.mem.stall = 1'b0;
      return;
    end
    wait_cycles(200);
    tick_slot();
    wait_cycles($urandom_range(2000, 600));
    lost_slot = filling.slot;
    issue_slots = 1'b0;
    tick_slot();
    issue_slots = 1'b1;
    env.scoreboard.expected_overrun = 1;
    wait_cycles(300);
    if (port_rec.size() != 0) fail($sformatf("%s: a record was written with the port stalled", what));
    env.mem.stall = 1'b0;
    wait_slot_end_written(next_slot, what);
    tick_slot();
    settle();
    $display("slot_boundaries: slot %0d closed early, %0d records; slot %0d %0d ABORT records; slot %0d overrun",
             closing_slot, port_records(closing_slot), next_slot,
             port_count(next_slot, umt_pkg::REC_ABORT), lost_slot);
    if (port_count(closing_slot, umt_pkg::REC_ABORT) != 0)
      fail($sformatf("%s: slot %0d was aborted at its deadline", what, closing_slot));
    if (port_count(closing_slot, umt_pkg::REC_SKIP) != cell_pairs(early, 1))
      fail($sformatf("%s: %0d SKIP records, expected %0d", what,
                     port_count(closing_slot, umt_pkg::REC_SKIP), cell_pairs(early, 1)));
    if (port_records(lost_slot) != 0) fail($sformatf("%s: slot %0d was overrun but wrote records", what, lost_slot));
    check_counters(1, ERR_OVERRUN_BIT, what);
  endtask

  // slot_tick_i high in two consecutive cycles: the second tick cuts the slot that the first
  // started in its START cycle. With a slot still decoding, the first tick is that slot's
  // deadline, and the second overruns the slot it would start, because the slot is still
  // closing.
  task automatic double_tick_round(umt_slot_txn busy, umt_slot_txn base, bit running);
    int unsigned first_slot = 0;
    int unsigned cut_slot;
    int unsigned after_slot;
    logic [31:0] value;
    bit both_seen;
    string what = running ? "two ticks in a row while a slot decodes" :
        "two ticks in a row after an early close";
    random_backpressure();
    settle();
    port_rec.delete();
    port_rec_cycle.delete();
    if (running) begin
      late_tables(busy, 1'b0);
      send_case(base);
      wait_ticks_apart(300);
      first_slot = filling.slot;
      tick_slot();
    end
    cut_slot = filling.slot;
    late_tables(base, 1'b0);
    send_case(base);
    wait_ticks_apart(running ? $urandom_range(1000, 300) : 300);

    @(posedge sif.clk);
    sif.slot_tick <= 1'b1;
    @(posedge sif.clk);
    both_seen = sif.slot_tick;
    count_tick();
    env.scoreboard.cut_enumeration(cut_slot, 0, 0);
    after_slot = filling.slot;
    @(posedge sif.clk);
    both_seen &= sif.slot_tick;
    sif.slot_tick <= 1'b0;
    issue_slots = !running;
    count_tick();
    issue_slots = 1'b1;
    if (running) env.scoreboard.expected_overrun = 1;
    if (!both_seen) fail("slot_tick_i was not high in two consecutive cycles");
    rd(umt_pkg::REG_SLOT, value);
    if (int'(value[umt_pkg::SLOT_W-1:0]) != env.seq.hw_slot)
      fail($sformatf("%s: SLOT is %0d, expected %0d", what, value[umt_pkg::SLOT_W-1:0],
                     env.seq.hw_slot));

    wait_slot_end_written(cut_slot, what);
    wait_ticks_apart(3000);
    tick_slot();
    settle();
    if (running) begin
      $display("slot_boundaries: two ticks in a row: slot %0d %0d ABORT records, slot %0d cut, slot %0d overrun",
               first_slot, port_count(first_slot, umt_pkg::REC_ABORT), cut_slot, after_slot);
      if (port_records(after_slot) != 0)
        fail($sformatf("%s: slot %0d was overrun but wrote records", what, after_slot));
    end
    if (port_records(cut_slot) != 1)
      fail($sformatf("%s: slot %0d cut in its START cycle wrote %0d records", what, cut_slot,
                     port_records(cut_slot)));
    check_counters(running ? 1 : 0,
                   running ? (ERR_OVERRUN_BIT | ERR_ENUM_DEADLINE_BIT) : ERR_ENUM_DEADLINE_BIT, what);
  endtask

  task automatic slot_boundaries();
    umt_slot_txn base;
    umt_slot_txn busy;
    umt_slot_txn early;
    base = load_case("css_uss_css");
    if (base == null) return;
    busy = deadline_tables(base);
    early = missing_tables(base, 8, 1'b1);
    env.seq.irq_enable = 3'b100;
    bring_up(3);
    issue_slots = 1'b1;
    ring_check = 1'b1;
    boundary_coresets(base);
    for (int round = 0; round < 3 && !failed; round++) deadline_round(busy, base);
    for (int round = 0; round < 2 && !failed; round++) begin
      stalled_close(early, base);
      if (!failed) double_tick_round(busy, base, 1'b1);
      if (!failed) double_tick_round(busy, base, 1'b0);
      if (!failed) deadline_round(busy, base);
    end
    ring_check = 1'b0;
  endtask

  // held verdict

  // a decode's longest setup stage (code tables and rate recovery at AL16, with the bank
  // shared by every engine) and longest decode, with margin
  localparam longint unsigned HELD_SETUP = 512;
  localparam longint unsigned HELD_QUIET = 3000;
  localparam longint unsigned HELD_LIMIT = 200000;
  localparam real HELD_ESN0 = 14.0;
  localparam real FILL_ESN0 = 0.0;

  // records that the stalled port lets the engines write before a verdict must wait: the
  // writer's buffer and every engine's record FIFO
  localparam int unsigned HELD_FILL = 8 + 4 * umt_pkg::NUM_ENGINES;

  // decodes behind the fill: a held verdict, a decode and a setup on every engine, and more
  localparam int unsigned HELD_DECODES = 3 * umt_pkg::NUM_ENGINES + 4;
  localparam int unsigned HELD_FILL_CANDS = 6;
  localparam int unsigned HELD_PER_CELL =
      (HELD_DECODES + umt_pkg::NUM_CELLS - 2) / (umt_pkg::NUM_CELLS - 1);
  localparam int unsigned HELD_CELL_CCES = ((4 * HELD_PER_CELL + 15) / 16) * 16;

  // AL8 and AL16 rounds: the fill's six candidates at AL16 on cell 0, and the other cells
  // as large as the bank allows, up to one AL16 candidate per decode
  localparam int unsigned HIGH_FILL_CCES = umt_pkg::MAX_AL * HELD_FILL_CANDS;
  localparam int unsigned HIGH_CELL_ROOM =
      ((umt_pkg::BANK_CCES - HIGH_FILL_CCES) / (umt_pkg::NUM_CELLS - 1) / 16) * 16;
  localparam int unsigned HIGH_CELL_CCES = (umt_pkg::MAX_AL * HELD_PER_CELL < HIGH_CELL_ROOM) ?
      umt_pkg::MAX_AL * HELD_PER_CELL : HIGH_CELL_ROOM;

  // stimulus of a round, kept in members across the waits
  byte held_llrs[umt_pkg::NUM_CELLS][$];
  umt_dci_tx held_sent[$];
  int unsigned held_dcis;
  umt_pkg::al_e held_levels[$];
  int unsigned held_level;
  string held_name;
  // every round must hold a DCI verdict of its own level behind a job of another K
  bit held_each_round;

  static function int unsigned held_k(umt_pkg::job_t job);
    umt_scl_model::code_t code = umt_scl_model::code_params(int'(job.dci_size), job.al);
    return code.k;
  endfunction

  // cell 0 holds the fill: noise decodes at AL8, or AL16 in an AL16 round, dispatched first
  // because of their level, whose DTX records fill the writer and the record FIFOs. The
  // other cells hold one decode per descriptor at the round's level, each with a size that
  // no other decode of the slot has, so any two of them differ in K.
  function umt_slot_txn held_tables(umt_pkg::al_e al, umt_pkg::coreset_t cells[umt_pkg::NUM_CELLS]);
    umt_slot_txn txn = new();
    umt_pkg::al_e fill_al = (int'(al) > int'(umt_pkg::AL8)) ? al : umt_pkg::AL8;
    int unsigned places = 0;
    int unsigned sizes[$];
    int unsigned max_size = (al == umt_pkg::AL1) ? 84 : umt_pkg::MAX_A;
    int unsigned fill_desc = (HELD_FILL + 2 * HELD_FILL_CANDS - 1) / (2 * HELD_FILL_CANDS);
    logic [umt_pkg::CINIT_W-1:0] cell_cinit[umt_pkg::NUM_CELLS];
    logic [15:0] used[$];
    int unsigned next_cand = 0;

    // sizes from 12 up, below which K stays at 36
    for (int unsigned size = 12; size <= max_size; size++) sizes.push_back(size);
    sizes.shuffle();

    foreach (txn.pool[r]) begin
      logic [15:0] value;
      do value = 16'($urandom_range(16'hFFEF, 1)); while (value inside {used});
      used.push_back(value);
      txn.pool[r] = '{valid: 1'b1, value: value};
    end
    foreach (txn.rnti_set[s]) repeat ($urandom_range(4, 1))
      txn.rnti_set[s][$urandom_range(umt_pkg::NUM_RNTI - 1, 0)] = 1'b1;
    foreach (cell_cinit[c]) cell_cinit[c] = umt_pkg::CINIT_W'($urandom_range(1007, 0));

    for (int unsigned d = 0; d < fill_desc; d++) begin
      txn.desc[d].valid = 1'b1;
      txn.desc[d].cell_id = 0;
      txn.desc[d].rnti_set = 0;
      txn.desc[d].two_sizes = 1'b1;
      txn.desc[d].dci_size0 = umt_pkg::A_W'(sizes.pop_front());
      txn.desc[d].dci_size1 = umt_pkg::A_W'(sizes.pop_front());
      txn.desc[d].cinit = cell_cinit[0];
      txn.desc[d].cand_first = umt_pkg::CAND_W'(next_cand);
      txn.desc[d].cand_count = umt_pkg::CAND_CNT_W'(HELD_FILL_CANDS);
      for (int unsigned i = 0; i < HELD_FILL_CANDS; i++) begin
        txn.cand[next_cand] = '{first_cce: umt_pkg::CCE_W'((1 << int'(fill_al)) * i), al: fill_al};
        next_cand++;
      end
    end
    if (fill_desc * 2 * HELD_FILL_CANDS != HELD_FILL) begin
      fail($sformatf("%0d fill decodes cannot make %0d records", fill_desc * 2 * HELD_FILL_CANDS,
                     HELD_FILL));
      return txn;
    end

    // at AL8 and AL16 the cells have fewer candidates than there are decodes, so the
    // candidates are dealt over the cells in descriptor order and the decodes past the last
    // one share a candidate at another size. Only the first decode on a candidate carries a
    // DCI, so the first decodes after the fill, which are the ones held, carry one.
    if (int'(al) > int'(umt_pkg::AL4)) begin
      places = (umt_pkg::NUM_CELLS - 1) * (cells[1].num_cce >> int'(al));
      if (places == 0) begin
        fail($sformatf("no AL%0d candidate fits a cell of %0d CCEs", 1 << int'(al), cells[1].num_cce));
        return txn;
      end
    end

    held_sent.delete();
    for (int unsigned t = 0; t < HELD_DECODES; t++) begin
      int unsigned d = fill_desc + t;
      int unsigned cell_id = 1 + t / HELD_PER_CELL;
      int unsigned first_cce = 4 * (t % HELD_PER_CELL);
      int unsigned members[$];
      umt_dci_tx tx = new();
      if (places != 0) begin
        cell_id = 1 + (t % places) % (umt_pkg::NUM_CELLS - 1);
        first_cce = (1 << int'(al)) * ((t % places) / (umt_pkg::NUM_CELLS - 1));
      end
      txn.desc[d].valid = 1'b1;
      txn.desc[d].cell_id = umt_pkg::CELL_W'(cell_id);
      txn.desc[d].rnti_set = umt_pkg::RNTI_SET_W'(1 + t % (umt_pkg::NUM_RNTI_SETS - 1));
      txn.desc[d].dci_size0 = umt_pkg::A_W'(sizes.pop_front());
      txn.desc[d].cinit = cell_cinit[cell_id];
      txn.desc[d].cand_first = umt_pkg::CAND_W'(next_cand);
      txn.desc[d].cand_count = 1;
      txn.cand[next_cand] = '{first_cce: umt_pkg::CCE_W'(first_cce), al: al};
      next_cand++;
      if (places != 0 && t >= places) continue;

      for (int unsigned r = 0; r < umt_pkg::NUM_RNTI; r++)
        if (txn.rnti_set[txn.desc[d].rnti_set][r]) members.push_back(r);
      tx.cell_id = cell_id;
      tx.first_cce = first_cce;
      tx.al = al;
      tx.dci_size = txn.desc[d].dci_size0;
      tx.rnti = txn.pool[members[$urandom_range(members.size() - 1, 0)]].value;
      tx.cinit = txn.desc[d].cinit;
      tx.ref_ok = 1'b1;
      repeat (tx.dci_size) tx.payload.push_back(1'($urandom));
      held_sent.push_back(tx);
    end
    return txn;
  endfunction

  // noise on every cell, the DCIs on their candidates
  function void held_render(umt_pkg::coreset_t cells[umt_pkg::NUM_CELLS]);
    for (int unsigned c = 0; c < umt_pkg::NUM_CELLS; c++) begin
      real n0 = umt_encoder::esn0_to_n0((c == 0) ? FILL_ESN0 : HELD_ESN0);
      held_llrs[c].delete();
      repeat (cells[c].num_cce * umt_pkg::LLRS_PER_CCE)
        held_llrs[c].push_back(umt_encoder::channel_llr(0, n0));
    end
    foreach (held_sent[t]) begin
      umt_dci_tx tx = held_sent[t];
      real n0 = umt_encoder::esn0_to_n0(HELD_ESN0);
      bit bits[$];
      int unsigned slots[$];
      umt_encoder::encode(tx.payload, tx.rnti, tx.al, tx.cinit, bits);
      umt_encoder::candidate_slots(cells[tx.cell_id], tx.first_cce, tx.al, slots);
      foreach (bits[i]) begin
        int unsigned index = slots[i/umt_pkg::LLRS_PER_REG] * umt_pkg::LLRS_PER_REG +
            i % umt_pkg::LLRS_PER_REG;
        held_llrs[tx.cell_id][index] = umt_encoder::channel_llr(bits[i] ? -1 : 1, n0);
      end
    end
  endfunction

  // whether a verdict record of the decode was a DCI record
  function bit held_dci_written(int unsigned slot, umt_pkg::job_t job);
    foreach (port_rec[i]) begin
      umt_pkg::rec_dci_t dci = umt_pkg::rec_dci_t'(port_rec[i]);
      if (int'(dci.hdr.slot) == slot && dci.hdr.rec_type == umt_pkg::REC_DCI &&
          dci.cand.cell_id == job.cell_id && dci.cand.first_cce == job.first_cce &&
          dci.cand.al == job.al && dci.cand.dci_size == job.dci_size)
        return 1'b1;
    end
    return 1'b0;
  endfunction

  // one slot with the write port stalled from just after its start until every engine has
  // stopped taking jobs, then released
  task automatic held_round(umt_pkg::al_e al, umt_pkg::coreset_t cells[umt_pkg::NUM_CELLS]);
    umt_slot_txn tables;
    umt_job_entry_t jobs[$];
    umt_verdict_entry_t verdicts[$];
    int unsigned slot;
    int unsigned decodes = HELD_FILL + HELD_DECODES;
    int unsigned seen = 0;
    int unsigned found_before = env.scoreboard.tx_found;
    int unsigned missed_before = env.scoreboard.tx_reference_missed;
    int unsigned engines_met = 0;
    int unsigned engines_dci = 0;
    longint unsigned waited = 0;
    longint unsigned quiet = 0;
    longint unsigned released;
    string what = $sformatf("AL%0d round", 1 << int'(al));

    tables = held_tables(al, cells);
    if (failed) return;
    held_render(cells);
    env.mem.aw_ready_percent = $urandom_range(100, 30);
    env.mem.w_ready_percent = $urandom_range(100, 30);
    env.mem.min_resp_delay = 0;
    env.mem.max_resp_delay = $urandom_range(24, 0);
    $display("%s: %s, AWREADY %0d%%, WREADY %0d%%, response delay up to %0d", held_name, what,
             env.mem.aw_ready_percent, env.mem.w_ready_percent, env.mem.max_resp_delay);
    settle();

    // whole tables, because an AL1 candidate on CCE 0 is an all-zero entry, which a partial
    // write skips, and the last round's entry would stay
    late_tables(tables);
    filling.tx = held_sent;
    for (int unsigned c = 0; c < umt_pkg::NUM_CELLS; c++) send_cell(c, held_llrs[c]);
    wait_ticks_apart(300);
    port_rec.delete();
    port_rec_cycle.delete();
    slot = filling.slot;
    tick_slot();

    // the slot before has no tables and has closed, but any record that the tick queues
    // leaves before the port stalls, so the fill's records alone take the buffers; the
    // first verdict needs a setup and a decode at AL8
    wait_cycles(200);
    if (port_records(slot) != 0) begin
      fail($sformatf("%s: a verdict record came before the port was stalled", what));
      return;
    end
    env.mem.stall = 1'b1;
    port_rec.delete();
    port_rec_cycle.delete();

    // the engines take jobs until each holds a verdict, a decode and a setup
    while (quiet < HELD_QUIET && waited < HELD_LIMIT) begin
      wait_cycles(16);
      waited += 16;
      umt_job_log::select(slot, jobs);
      if (jobs.size() != seen) quiet = 0;
      else quiet += 16;
      seen = jobs.size();
    end
    released = umt_job_log::now;
    if (port_rec.size() != 0) fail($sformatf("%s: a record was written with the port stalled", what));
    env.mem.stall = 1'b0;
    if (quiet < HELD_QUIET || seen >= decodes) begin
      fail($sformatf("%s: %0d of %0d decodes dispatched with the port stalled, %0d cycles without a job",
                     what, seen, decodes, quiet));
      return;
    end
    wait_slot_end_written(slot, what);
    tick_slot();
    settle();
    if (failed) return;

    // on every engine a verdict that started before the release and ended after it, and a
    // job of another K accepted while it waited, early enough to finish its setup
    umt_job_log::select(slot, jobs);
    umt_job_log::select_verdicts(slot, verdicts);
    if (jobs.size() != decodes) fail($sformatf("%s: %0d jobs for %0d decodes", what, jobs.size(), decodes));
    for (int unsigned e = 0; e < umt_pkg::NUM_ENGINES; e++) begin
      int held = -1;
      int unsigned behind = 0;
      int unsigned other_k = 0;
      int unsigned held_k_value;
      longint unsigned ahead = 0;
      foreach (verdicts[v])
        if (verdicts[v].engine == e && verdicts[v].start + HELD_SETUP <= released &&
            verdicts[v].done && verdicts[v].finish > released)
          held = v;
      if (held < 0) begin
        fail($sformatf("%s: no verdict of engine %0d waited for the writer", what, e));
        continue;
      end
      held_k_value = held_k(verdicts[held].job);
      foreach (jobs[j]) begin
        if (jobs[j].engine != e || jobs[j].cycle <= verdicts[held].start) continue;
        if (jobs[j].cycle + HELD_SETUP > released) continue;
        behind++;
        if (held_k(jobs[j].job) != held_k_value) begin
          other_k++;
          ahead = released - jobs[j].cycle;
        end
      end
      if (held_dci_written(slot, verdicts[held].job)) held_dcis++;
      $display("%s: %s, engine %0d: verdict of A = %0d at AL%0d (K = %0d, %0s) held %0d cycles, %0d jobs in setup during it, %0d of another K, the last %0d cycles before the release",
               held_name, what, e, verdicts[held].job.dci_size, 1 << int'(verdicts[held].job.al),
               held_k_value, held_dci_written(slot, verdicts[held].job) ? "DCI" : "no DCI",
               verdicts[held].finish - verdicts[held].start, behind, other_k, ahead);
      if (other_k != 0) engines_met++;
      if (other_k != 0 && verdicts[held].job.al == al && held_dci_written(slot, verdicts[held].job))
        engines_dci++;
    end
    if (engines_met == 0)
      fail($sformatf("%s: no job of another K passed its setup while a verdict was held", what));
    else if (held_each_round && engines_dci == 0)
      fail($sformatf("%s: no DCI verdict at AL%0d was held while a job of another K passed its setup",
                     what, 1 << int'(al)));
    if (env.scoreboard.tx_reference_missed != missed_before ||
        env.scoreboard.tx_found - found_before != held_sent.size())
      fail($sformatf("%s: %0d of %0d DCIs sent found", what, env.scoreboard.tx_found - found_before,
                     held_sent.size()));
    check_counters(0, 0, what);
  endtask

  task automatic held_run(umt_pkg::coreset_t cells[umt_pkg::NUM_CELLS]);
    held_levels.shuffle();
    env.seq.irq_enable = 3'b100;
    env.fw_min_delay = 20;
    env.fw_max_delay = 400;
    env.fw_max_batch = 32;
    bring_up(8);
    issue_slots = 1'b1;
    ring_check = 1'b1;
    write_coresets(cells);
    commit_coresets(cells, env.seq.hw_slot + 1);
    wait_ticks_apart(300);
    tick_slot();
    settle();
    expect_error(-1, "after bring-up");
    held_dcis = 0;
    for (held_level = 0; held_level < held_levels.size() && !failed; held_level++)
      held_round(held_levels[held_level], cells);
    if (!failed && held_dcis == 0) fail("no held verdict wrote a DCI record");
    ring_check = 1'b0;
  endtask

  task automatic held_verdict();
    umt_pkg::coreset_t cells[umt_pkg::NUM_CELLS];

    // the fill's AL8 candidates on cell 0, the rest one cell after another
    foreach (cells[c]) begin
      if (c == 0) cells[c] = plain_coreset(0, 8 * HELD_FILL_CANDS);
      else cells[c] = plain_coreset((8 * HELD_FILL_CANDS) / 16 + (c - 1) * HELD_CELL_CCES / 16,
                                    HELD_CELL_CCES);
    end
    held_name = "held_verdict";
    held_each_round = 1'b0;
    held_levels = '{umt_pkg::AL1, umt_pkg::AL2, umt_pkg::AL4};
    held_run(cells);
  endtask

  task automatic held_verdict_high();
    umt_pkg::coreset_t cells[umt_pkg::NUM_CELLS];

    foreach (cells[c]) begin
      if (c == 0) cells[c] = plain_coreset(0, HIGH_FILL_CCES);
      else cells[c] = plain_coreset(HIGH_FILL_CCES / 16 + (c - 1) * HIGH_CELL_CCES / 16,
                                    HIGH_CELL_CCES);
    end
    held_name = "held_verdict_high";
    held_each_round = 1'b1;
    held_levels = '{umt_pkg::AL8, umt_pkg::AL16};
    held_run(cells);
  endtask

  static function umt_pkg::rec_t plain_record(umt_pkg::rec_t rec);
    umt_pkg::rec_hdr_t hdr = rec[$bits(umt_pkg::rec_hdr_t)-1:0];
    hdr.seq = '0;
    hdr.slot = '0;
    rec[$bits(umt_pkg::rec_hdr_t)-1:0] = hdr;
    return rec;
  endfunction
endclass

`endif
