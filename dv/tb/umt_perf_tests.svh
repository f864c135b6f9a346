`ifndef UMT_PERF_TESTS_SVH
`define UMT_PERF_TESTS_SVH

// verdicts of the decode-time probe and ticks, with cycles; the jobs come from the job
// monitor's log
class umt_perf_log;
  static longint unsigned tick_cycle[$];
  static longint unsigned verdict_cycle[$];
  static int unsigned verdict_engine[$];
  static int unsigned verdict_time[$];

  static function void add_tick(longint unsigned cycle);
    tick_cycle.push_back(cycle);
  endfunction

  // the probe pulses one cycle after the verdict report
  static function void add_verdict(int unsigned engine, longint unsigned cycle, int unsigned cycles);
    verdict_cycle.push_back(cycle - 1);
    verdict_engine.push_back(engine);
    verdict_time.push_back(cycles);
  endfunction

  static function void clear();
    tick_cycle.delete();
    verdict_cycle.delete();
    verdict_engine.delete();
    verdict_time.delete();
  endfunction
endclass

// module-level probe, placed once inside umt_tb
`define UMT_PERF_PROBE \
  for (genvar e = 0; e < NUM_ENGINES; e++) begin : g_job_probe \
    always @(posedge clk) begin \
      if (rst_n && `UMT_ENGINE_PATH(e).decode_cycles_valid_q) \
        umt_perf_log::add_verdict(e, cycle, int'(`UMT_ENGINE_PATH(e).decode_cycles_q)); \
    end \
  end \
  always @(posedge clk) if (rst_n && slot_bus.slot_tick) umt_perf_log::add_tick(cycle);

// decodes of one slot matched to their jobs, engine by engine in acceptance order
class umt_slot_timing;
  int unsigned slot;
  longint unsigned start_cycle;
  int unsigned al[$];
  bit pbch[$];
  int unsigned engine[$];
  longint unsigned accept_cycle[$];
  longint unsigned verdict_cycle[$];
  int unsigned decode_time[$];
  int unsigned jobs;
  int unsigned unmatched;

  // the slot is decoded from the tick that follows its llrs
  function void collect(int unsigned slot_number);
    umt_job_entry_t accepted[$];
    int unsigned pending[int unsigned][$];
    slot = slot_number;
    jobs = 0;
    unmatched = 0;
    start_cycle = 0;
    umt_job_log::select(slot, accepted);
    foreach (accepted[i]) begin
      if (jobs == 0) begin
        foreach (umt_perf_log::tick_cycle[t])
          if (umt_perf_log::tick_cycle[t] < accepted[i].cycle) start_cycle = umt_perf_log::tick_cycle[t];
      end
      pending[accepted[i].engine].push_back(i);
      jobs++;
    end
    foreach (umt_perf_log::verdict_cycle[v]) begin
      int unsigned e = umt_perf_log::verdict_engine[v];
      int unsigned index;
      if (umt_perf_log::verdict_cycle[v] < start_cycle) continue;
      if (!pending.exists(e) || pending[e].size() == 0) continue;
      index = pending[e].pop_front();
      al.push_back(1 << int'(accepted[index].job.al));
      pbch.push_back(accepted[index].job.pbch);
      engine.push_back(e);
      accept_cycle.push_back(accepted[index].cycle);
      verdict_cycle.push_back(umt_perf_log::verdict_cycle[v]);
      decode_time.push_back(umt_perf_log::verdict_time[v]);
    end
    foreach (pending[e]) unmatched += pending[e].size();
  endfunction

  function int unsigned worst();
    int unsigned value = 0;
    foreach (decode_time[i]) if (decode_time[i] > value) value = decode_time[i];
    return value;
  endfunction

  function int unsigned worst_pbch(output int unsigned count);
    int unsigned value = 0;
    count = 0;
    foreach (decode_time[i]) begin
      if (!pbch[i]) continue;
      count++;
      if (decode_time[i] > value) value = decode_time[i];
    end
    return value;
  endfunction

  function longint unsigned last_verdict();
    longint unsigned value = start_cycle;
    foreach (verdict_cycle[i]) if (verdict_cycle[i] > value) value = verdict_cycle[i];
    return value - start_cycle;
  endfunction

  function longint unsigned first_dispatch();
    longint unsigned value = 0;
    foreach (accept_cycle[i])
      if (value == 0 || accept_cycle[i] - start_cycle < value) value = accept_cycle[i] - start_cycle;
    return value;
  endfunction

  // worst and mean decode time per aggregation level, one line each
  function void print_levels(string prefix, int unsigned target);
    for (int unsigned level = 1; level <= 16; level *= 2) begin
      int unsigned count = 0;
      int unsigned high = 0;
      longint unsigned sum = 0;
      foreach (al[i]) begin
        if (al[i] != level || pbch[i]) continue;
        count++;
        sum += decode_time[i];
        if (decode_time[i] > high) high = decode_time[i];
      end
      if (count == 0) continue;
      $display("%s: AL%0d, %0d decodes, worst %0d cycles, mean %.1f cycles (target %0d)", prefix,
               level, count, high, real'(sum) / real'(count), target);
    end
  endfunction
endclass

class umt_perf_tests;
  umt_env env;
  int seed;
  string cases_dir;
  string build;

  bit failed;
  string reason;

  // the specification's slot and decode-time targets
  localparam int unsigned SLOT_CYCLES = 71875;
  localparam int unsigned DECODES_LARGE = 192;
  localparam int unsigned DECODES_SMALL = 40;
  localparam int unsigned DECODE_TIME_LARGE = 1400;
  localparam int unsigned DECODE_TIME_SMALL = 1700;
  localparam longint unsigned DRAIN_CYCLES = 4 * SLOT_CYCLES;
  localparam int unsigned PBCH_DECODES = umt_pkg::NUM_V;
  localparam real NOISE_ESN0 = 0.0;
  localparam real SENT_ESN0 = 10.0;

  function new(umt_env environment);
    env = environment;
    if (!$value$plusargs("UMT_SEED=%d", seed)) seed = 1;
    if (!$value$plusargs("UMT_CASES=%s", cases_dir)) cases_dir = "dv/tests/cases";
    build = umt_case_reader::compiled_build();
  endfunction

  local function void fail(string text);
    if (!failed) reason = text;
    failed = 1'b1;
  endfunction

  task automatic run(input string name, output bit known, output bit failed_o,
                     output string reason_o);
    known = 1'b1;
    failed = 1'b0;
    reason = "";
    case (name)
      "slot_throughput": slot_throughput();
      default: known = 1'b0;
    endcase
    failed_o = failed;
    reason_o = reason;
  endtask

  function int unsigned decode_target();
    return (build == "large") ? DECODE_TIME_LARGE : DECODE_TIME_SMALL;
  endfunction

  function int unsigned slot_decodes();
    return (build == "large") ? DECODES_LARGE : DECODES_SMALL;
  endfunction

  // the throughput slot of this build, checked for its count and code size
  function umt_slot_txn load_slot();
    umt_case_reader reader = new();
    umt_slot_txn txn = new();
    string path = $sformatf("%s/slot_throughput_%s.case", cases_dir, build);
    int unsigned pairs = 0;
    if (!reader.open(path)) begin
      fail(reader.error);
      return null;
    end
    if (!reader.next(txn)) begin
      fail((reader.error != "") ? reader.error : $sformatf("%s holds no case", path));
      return null;
    end
    reader.close();
    foreach (txn.desc[d]) begin
      if (!txn.desc[d].valid) continue;
      for (int i = 0; i < int'(txn.desc[d].cand_count); i++) begin
        umt_pkg::cand_t cand = txn.cand[int'(txn.desc[d].cand_first)+i];
        if (int'(cand.al) < 2 || txn.desc[d].dci_size0 != umt_pkg::MAX_A || txn.desc[d].two_sizes)
          fail($sformatf("%s: descriptor %0d has a pair that is not N = 512, A = %0d", path, d,
                         umt_pkg::MAX_A));
        pairs++;
      end
    end
    if (pairs != slot_decodes())
      fail($sformatf("%s holds %0d pairs, the %s build's slot needs %0d", path, pairs, build,
                     slot_decodes()));
    return txn;
  endfunction

  // one throughput slot at the full tick spacing, with a fast ring so that nothing but the
  // engines sets the pace; the timing of its decodes is returned
  task automatic run_throughput_slot(umt_slot_txn txn, output umt_slot_timing timing);
    umt_slot_txn slots[$];
    umt_slot_txn idle = new();
    umt_slot_txn after = new();
    timing = new();
    env.mem.aw_ready_percent = 100;
    env.mem.w_ready_percent = 100;
    env.mem.max_resp_delay = 2;
    env.fw_min_delay = 10;
    env.fw_max_delay = 40;
    env.fw_max_batch = 64;
    env.seq.ring_log2 = umt_pkg::RING_LOG2_MAX;
    env.seq.screen.dtx_enable = 1'b1;
    env.reset($urandom_range(20, 2));
    env.seq.configure();
    env.ring_configured();
    umt_perf_log::clear();

    idle.name = "enable";
    idle.slot = env.seq.hw_slot;
    idle.screen = env.seq.screen;
    env.scoreboard.add_slot(idle);
    // the slot after it carries no descriptors, and its tick is the deadline of the
    // throughput slot
    after.name = "after_throughput";
    after.coreset = txn.coreset;
    slots.push_back(txn);
    slots.push_back(after);
    env.seq.run(slots);
    env.drain(DRAIN_CYCLES);
    if (env.scoreboard.pending() != 0) fail($sformatf("%0d slots never closed", env.scoreboard.pending()));
    timing.collect(txn.slot);
  endtask

  // the slot's PDCCH decodes of N = 512 and A = 140 on every cell but the last, which is a
  // PBCH cell with one PBCH and a descriptor asking for every hypothesis; the PBCH
  // decodes come last, so they meet the deadline first
  function umt_slot_txn pbch_slot();
    umt_slot_txn txn = new();
    int unsigned cells = umt_pkg::NUM_CELLS - 1;
    int unsigned cces = (umt_pkg::BANK_CCES - 16) / cells / 16 * 16;
    int unsigned left = slot_decodes();
    int unsigned next_desc = 0;
    int unsigned next_cand = 0;
    real n0 = umt_encoder::esn0_to_n0(NOISE_ESN0);
    logic [30:0] n_id = 31'($urandom_range(1007, 0));
    umt_pbch_tx pbch;
    byte values[$];
    txn.name = "slot_throughput_pbch";
    foreach (txn.pool[r]) begin
      txn.pool[r].valid = 1'b1;
      txn.pool[r].value = umt_pkg::RNTI_W'(16'h1000 + 16'($urandom_range(16'h0FFF, 0)) + 16'(r << 12));
    end
    txn.rnti_set[0] = '1;

    for (int unsigned c = 0; c < cells; c++) begin
      int unsigned positions[$];
      umt_pkg::al_e levels[$];
      txn.coreset[c] = '0;
      txn.coreset[c].base16 = 4'(c * cces / 16);
      txn.coreset[c].num_cce = umt_pkg::CCE_CNT_W'(cces);
      txn.coreset[c].duration = 2'd1;
      txn.coreset[c].bundle_size = 3'd6;
      txn.coreset[c].il_size = 3'd2;
      for (int al = 4; al >= 2; al--)
        for (int unsigned cce = 0; cce + (1 << al) <= cces; cce += (1 << al)) begin
          positions.push_back(cce);
          levels.push_back(umt_pkg::al_e'(al));
        end

      // a common and a UE-specific descriptor over the same candidates
      for (int unsigned s = 0; s < 2; s++) begin
        int unsigned count = (left + 2 * (cells - c) - s - 1) / (2 * (cells - c) - s);
        if (count > positions.size()) count = positions.size();
        txn.desc[next_desc] = '0;
        txn.desc[next_desc].valid = 1'b1;
        txn.desc[next_desc].cell_id = umt_pkg::CELL_W'(c);
        txn.desc[next_desc].dci_size0 = umt_pkg::A_W'(umt_pkg::MAX_A);
        txn.desc[next_desc].cinit = 31'({c[14:0], s[0], 15'($urandom)});
        txn.desc[next_desc].cand_first = umt_pkg::CAND_W'(next_cand);
        txn.desc[next_desc].cand_count = umt_pkg::CAND_CNT_W'(count);
        for (int unsigned i = 0; i < count; i++) begin
          txn.cand[next_cand].first_cce = umt_pkg::CCE_W'(positions[i]);
          txn.cand[next_cand].al = levels[i];
          next_cand++;
        end
        left -= count;
        next_desc++;
      end

      // noise and one DCI on the cell's first candidate
      values.delete();
      repeat (cces * umt_pkg::LLRS_PER_CCE) values.push_back(umt_encoder::channel_llr(0, n0));
      begin
        umt_dci_tx tx = new();
        bit bits[$];
        int unsigned slots[$];
        tx.cell_id = c;
        tx.first_cce = positions[0];
        tx.al = levels[0];
        tx.dci_size = umt_pkg::MAX_A;
        tx.rnti = txn.pool[$urandom_range(umt_pkg::NUM_RNTI - 1, 0)].value;
        tx.cinit = txn.desc[next_desc-2].cinit;
        tx.ref_ok = 1'b1;
        repeat (tx.dci_size) tx.payload.push_back(1'($urandom));
        umt_encoder::encode(tx.payload, tx.rnti, tx.al, tx.cinit, bits);
        umt_encoder::candidate_slots(txn.coreset[c], tx.first_cce, tx.al, slots);
        foreach (bits[i])
          values[slots[i/umt_pkg::LLRS_PER_REG]*umt_pkg::LLRS_PER_REG+i%umt_pkg::LLRS_PER_REG] =
              umt_encoder::channel_llr(bits[i] ? -1 : 1, umt_encoder::esn0_to_n0(SENT_ESN0));
        txn.tx.push_back(tx);
      end
      txn.set_cell_llrs(c, values);
    end

    txn.coreset[cells] = '0;
    txn.coreset[cells].base16 = 4'(cells * cces / 16);
    txn.coreset[cells].num_cce = umt_pkg::CCE_CNT_W'(umt_pkg::PBCH_CCES);
    txn.coreset[cells].pbch = 1'b1;
    txn.desc[next_desc] = '0;
    txn.desc[next_desc].valid = 1'b1;
    txn.desc[next_desc].pbch = 1'b1;
    txn.desc[next_desc].cell_id = umt_pkg::CELL_W'(cells);
    txn.desc[next_desc].cinit = n_id;
    txn.desc[next_desc].v_mask = '1;
    txn.desc[next_desc].cand_first = umt_pkg::CAND_W'(next_cand);
    txn.desc[next_desc].cand_count = 1;
    txn.cand[next_cand].first_cce = '0;
    txn.cand[next_cand].al = umt_pkg::AL8;
    pbch = new();
    pbch.cell_id = cells;
    pbch.first_cce = 0;
    pbch.n_id = n_id;
    pbch.v = $urandom_range(umt_pkg::NUM_V - 1, 0);
    pbch.ref_ok = 1'b1;
    repeat (umt_pkg::PBCH_A) pbch.payload.push_back(1'($urandom));
    txn.pbch_tx.push_back(pbch);
    values.delete();
    repeat (umt_pkg::PBCH_E) values.push_back(umt_encoder::channel_llr(0, n0));
    umt_encoder::place_pbch(pbch, umt_encoder::esn0_to_n0(SENT_ESN0), values);
    txn.set_cell_llrs(cells, values);
    if (left != 0) fail($sformatf("the PBCH throughput slot is %0d PDCCH decodes short", left));
    return txn;
  endfunction

  // the throughput slot's figures; PBCH decodes are timed like the others
  function void judge_slot(string what, umt_slot_timing timing, int unsigned jobs,
                           int unsigned aborts);
    int unsigned target = decode_target();
    int unsigned pbch_count;
    int unsigned pbch_worst = timing.worst_pbch(pbch_count);
    $display("%s: %s build, %0d decodes, %0d of them PBCH", what, build, timing.jobs, pbch_count);
    $display("%s: first dispatch %0d cycles after the tick", what, timing.first_dispatch());
    $display("%s: last verdict at cycle %0d of the %0d-cycle slot", what, timing.last_verdict(),
             SLOT_CYCLES);
    $display("%s: worst decode time %0d cycles (target %0d)", what, timing.worst(), target);
    timing.print_levels(what, target);
    if (pbch_count != 0)
      $display("%s: PBCH, %0d decodes, worst %0d cycles (target %0d)", what, pbch_count, pbch_worst,
               target);
    for (int unsigned e = 0; e < umt_pkg::NUM_ENGINES; e++) begin
      int unsigned count = 0;
      foreach (timing.engine[i]) if (timing.engine[i] == e) count++;
      $display("%s: engine %0d decoded %0d", what, e, count);
    end
    if (aborts != 0) fail($sformatf("%s: %0d decodes aborted", what, aborts));
    if (timing.jobs != jobs)
      fail($sformatf("%s: %0d jobs dispatched, the slot has %0d decodes", what, timing.jobs, jobs));
    if (timing.unmatched != 0 || timing.decode_time.size() != timing.jobs)
      fail($sformatf("%s: %0d of %0d decodes reported no decode time", what,
                     timing.jobs - timing.decode_time.size(), timing.jobs));
    if (timing.last_verdict() >= SLOT_CYCLES)
      fail($sformatf("%s: last verdict at cycle %0d of the %0d-cycle slot", what, timing.last_verdict(),
                     SLOT_CYCLES));
    if (timing.worst() > target)
      fail($sformatf("%s: decode time %0d cycles in the full slot, target %0d", what, timing.worst(),
                     target));
  endfunction

  task automatic slot_throughput();
    umt_slot_txn txn = load_slot();
    umt_slot_txn with_pbch = pbch_slot();
    umt_slot_timing timing;
    int unsigned target = decode_target();
    int unsigned aborts_before = env.scoreboard.aborts_seen;
    int unsigned pbch_missed;
    if (failed) return;

    run_throughput_slot(txn, timing);

    $display("slot_throughput: %s build, %0d decodes of N = 512, A = %0d", build, timing.jobs,
             umt_pkg::MAX_A);
    $display("slot_throughput: first dispatch %0d cycles after the tick", timing.first_dispatch());
    $display("slot_throughput: last verdict at cycle %0d of the %0d-cycle slot", timing.last_verdict(),
             SLOT_CYCLES);
    $display("slot_throughput: worst decode time %0d cycles (target %0d)", timing.worst(), target);
    timing.print_levels("slot_throughput", target);
    for (int unsigned e = 0; e < umt_pkg::NUM_ENGINES; e++) begin
      int unsigned count = 0;
      foreach (timing.engine[i]) if (timing.engine[i] == e) count++;
      $display("slot_throughput: engine %0d decoded %0d", e, count);
    end

    if (env.scoreboard.aborts_seen != aborts_before)
      fail($sformatf("%0d decodes aborted", env.scoreboard.aborts_seen - aborts_before));
    if (timing.jobs != slot_decodes())
      fail($sformatf("%0d jobs dispatched, the slot has %0d decodes", timing.jobs, slot_decodes()));
    if (timing.unmatched != 0 || timing.decode_time.size() != timing.jobs)
      fail($sformatf("%0d of %0d decodes reported no decode time", timing.jobs - timing.decode_time.size(),
                     timing.jobs));
    if (timing.last_verdict() >= SLOT_CYCLES)
      fail($sformatf("last verdict at cycle %0d of the %0d-cycle slot", timing.last_verdict(),
                     SLOT_CYCLES));
    if (timing.worst() > target)
      fail($sformatf("decode time %0d cycles in the full slot, target %0d", timing.worst(), target));

    // eight PBCH decodes on top of the PDCCH decodes
    aborts_before = env.scoreboard.aborts_seen;
    pbch_missed = env.scoreboard.pbch_reference_missed;
    run_throughput_slot(with_pbch, timing);
    judge_slot("slot_throughput with PBCH", timing, slot_decodes() + PBCH_DECODES,
               env.scoreboard.aborts_seen - aborts_before);
    if (env.scoreboard.pbch_reference_missed != pbch_missed) fail("the PBCH of the full slot was not decoded");
  endtask
endclass

`endif
