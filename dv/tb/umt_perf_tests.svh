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
        if (al[i] != level) continue;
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

  task automatic slot_throughput();
    umt_slot_txn txn = load_slot();
    umt_slot_timing timing;
    int unsigned target = decode_target();
    int unsigned aborts_before = env.scoreboard.aborts_seen;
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
  endtask
endclass

`endif
