`ifndef UMT_TESTS_SVH
`define UMT_TESTS_SVH

class umt_tests;
  umt_env env;
  string name;
  string cases_dir;
  int seed;
  string build;

  bit failed;
  string reason;
  string result_note;
  bit accuracy_test;

  // the specification's decode-time targets, N = 512 and A = 140
  localparam int unsigned DECODE_TIME_LARGE = 1400;
  localparam int unsigned DECODE_TIME_SMALL = 1700;

  localparam longint unsigned DRAIN_CYCLES = 4 * 71875;

  // random slots per blind_slot run
  localparam int unsigned BLIND_SLOTS = 4;

  function new(umt_env environment, string test_name);
    env  = environment;
    name = test_name;
    if (!$value$plusargs("UMT_SEED=%d", seed)) seed = 1;
    if (!$value$plusargs("UMT_CASES=%s", cases_dir)) cases_dir = "dv/tests/cases";
    build = umt_case_reader::compiled_build();
  endfunction

  // the verdict is one line, so line breaks of a message become spaces
  function void fail(string text);
    string line = "";
    bit space = 1'b0;
    foreach (text[i]) begin
      if (text[i] == "\n" || text[i] == " ") begin
        space = 1'b1;
        continue;
      end
      if (space && line != "") line = {line, " "};
      space = 1'b0;
      line = {line, string'(text[i])};
    end
    if (!failed) reason = line;
    failed = 1'b1;
  endfunction

  task automatic run();
    case (name)
      "blind_slot": blind_slot();
      "blind_slot_cases": blind_slot_cases();
      "encoder_check": encoder_check();
      "decode_time": decode_time();
      "coreset_shapes": case_test('{"coreset_shape"});
      "css_uss": case_test('{"css_uss_css", "css_uss_uss"});
      "clipped": case_test('{"clipped"});
      "reset_alone": reset_alone();
      "reset_mid_traffic": reset_mid_traffic();
      default: other_test();
    endcase
  endtask

  // directed register, ring and reset tests, then the accuracy tests
  task automatic other_test();
    umt_dir_tests directed = new(env);
    umt_corner_tests corner = new(env);
    umt_edge_tests edge_cases = new(env);
    umt_acc_tests accuracy = new(env);
    umt_bank_end_tests bank_end = new(env);
    umt_gap_tests gaps = new(env);
    umt_gap3_tests more_gaps = new(env);
    umt_gap2_tests gaps2 = new(env);
    bit known;
    bit test_failed;
    string test_reason;
    string given;
    directed.run(name, known, test_failed, test_reason);
    if (!known) corner.run(name, known, test_failed, test_reason);
    if (!known) edge_cases.run(name, known, test_failed, test_reason);
    if (!known) begin
      accuracy.run(name, known, test_failed, test_reason);
      accuracy_test = accuracy.accuracy_test;
    end
    if (!known) umt_merge_tests::dispatch(this, known, test_failed, test_reason);
    if (!known) bank_end.run(name, known, test_failed, test_reason);
    if (!known) gaps.run(name, known, test_failed, test_reason);
    if (!known) more_gaps.run(name, known, test_failed, test_reason);
    if (!known) gaps2.run(name, known, test_failed, test_reason);
    if (!known) umt_pbch_tests::dispatch(this, known, test_failed, test_reason);
    if (!known) begin
      fail($sformatf("unknown test '%s'", name));
      return;
    end

    // a shortened accuracy run never passes, and its verdict names the plusarg first
    given = accuracy_test ? umt_acc_tests::shortening() : "";
    if (given != "" && (failed || test_failed)) begin
      if (!failed) fail(test_reason);
      reason = {given, " given, and ", reason};
    end else if (given != "") begin
      fail({given, " given, so the run is not the specification's"});
    end else if (test_failed) begin
      fail(test_reason);
    end
  endtask

  // cases

  // every case of every file named after a prefix and this build, with an optional
  // numeric or aggregation-level suffix
  function void load_cases(string prefixes[$], ref umt_slot_txn slots[$]);
    string suffixes[$];
    suffixes.push_back("");
    for (int al = 1; al <= 16; al *= 2) suffixes.push_back($sformatf("_al%0d", al));
    for (int index = 0; index < 1000; index++) suffixes.push_back($sformatf("_%0d", index));
    foreach (prefixes[p]) begin
      int found = 0;
      foreach (suffixes[x]) begin
        string path;
        umt_case_reader reader = new();
        if (prefixes[p] == "coreset_shape") begin
          if (x >= 16) break;
          path = $sformatf("%s/%s%0d_%s.case", cases_dir, prefixes[p], x, build);
        end else begin
          path = $sformatf("%s/%s_%s%s.case", cases_dir, prefixes[p], build, suffixes[x]);
        end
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
      if (found == 0) fail($sformatf("no %s case for the %s build in %s", prefixes[p], build, cases_dir));
    end
  endfunction

  // bring-up

  task automatic randomize_traffic(bit backpressure);
    env.mem.aw_ready_percent = backpressure ? $urandom_range(100, 20) : 100;
    env.mem.w_ready_percent = backpressure ? $urandom_range(100, 20) : 100;
    env.mem.max_resp_delay = backpressure ? $urandom_range(24, 0) : 2;
    env.fw_min_delay = backpressure ? 50 : 10;
    env.fw_max_delay = backpressure ? $urandom_range(3000, 100) : 100;
    env.fw_max_batch = backpressure ? $urandom_range(16, 1) : 64;
  endtask

  task automatic bring_up();
    env.reset($urandom_range(20, 2));
    env.seq.configure();
    env.ring_configured();
  endtask

  // the slot in which ENABLE was set is closed by the first tick and has no tables
  function void expect_enable_slot();
    umt_slot_txn idle = new();
    idle.name = "enable";
    idle.slot = env.seq.hw_slot;
    idle.screen = env.seq.screen;
    env.scoreboard.add_slot(idle);
  endfunction

  task automatic run_slots(umt_slot_txn slots[$]);
    expect_enable_slot();
    env.seq.run(slots);
    env.drain(DRAIN_CYCLES);
  endtask

  task automatic case_test(string prefixes[$]);
    umt_slot_txn slots[$];
    int unsigned expected_found = 0;
    load_cases(prefixes, slots);
    if (failed) return;
    foreach (slots[i]) foreach (slots[i].tx[t]) if (slots[i].tx[t].ref_ok) expected_found++;
    randomize_traffic(1'b1);
    env.seq.screen.dtx_enable = 1'b1;
    bring_up();
    run_slots(slots);

    // a DCI that the float reference decoded must come back, because the model shares the
    // specification's mapping, scrambling and screen, so agreeing with it is not enough
    if (env.scoreboard.tx_reference_missed != 0 || env.scoreboard.tx_found < expected_found)
      fail($sformatf("%0d of %0d transmitted DCIs found, %0d decoded by the float reference",
                     env.scoreboard.tx_found, env.scoreboard.tx_total, expected_found));
  endtask

  // tests

  // the slots are built by a function and run by a task that takes them as an argument,
  // because a queue of class handles local to the suspending task crashed Verilator 5.052
  // when the task returned
  task automatic blind_slot();
    umt_slot_txn slots[$];
    umt_rand_slot_builder builder = new();
    int unsigned clean;
    string error;
    build_random_slots(builder, slots, clean, error);
    if (error != "") begin
      fail(error);
      return;
    end
    env.seq.screen.dtx_enable = 1'($urandom);
    env.seq.ring_log2 = $urandom_range(8, 2);
    run_random_slots(slots);
    if (failed) return;

    // dcis sent at 12 dB or more on clean cces must come back, which keeps a broken
    // transmitter from passing on noise alone
    if (env.scoreboard.tx_reference_missed != 0)
      fail($sformatf("%0d of %0d clean DCIs sent were not reported",
                     env.scoreboard.tx_reference_missed, clean));
    result_note = $sformatf("%0d random slots, %0d clean DCIs sent", BLIND_SLOTS, clean);
  endtask

  function void build_random_slots(umt_rand_slot_builder builder, ref umt_slot_txn slots[$],
                                   output int unsigned clean, output string error);
    umt_slot_txn txn;
    clean = 0;
    error = "";
    for (int i = 0; i < BLIND_SLOTS; i++) begin
      txn = builder.build();
      if (builder.error != "") begin
        error = builder.error;
        return;
      end
      $display("blind_slot: %s", builder.summary(txn));
      txn.print();
      clean += builder.must_decode;
      slots.push_back(txn);
    end
  endfunction

  // backpressure redrawn for every slot
  task automatic run_random_slots(umt_slot_txn slots[$]);
    umt_rand_traffic traffic;
    traffic = new();
    if (!traffic.randomize()) begin
      fail("traffic constraints failed");
      return;
    end
    traffic.apply(env);
    bring_up();
    expect_enable_slot();
    env.seq.start(slots[0]);
    for (int i = 0; i < slots.size(); i++) begin
      if (!traffic.randomize()) begin
        fail("traffic constraints failed");
        return;
      end
      traffic.apply(env);
      $display("blind_slot: slot %0d traffic: %s", env.seq.hw_slot,
               traffic.convert2string());
      env.seq.run_slot(slots[i], (i + 1 < slots.size()) ? slots[i+1] : null);
    end
    env.drain(DRAIN_CYCLES);
  endtask

  // the stored blind_slot cases, then slots that mix them with fresh noise and one of
  // noise only
  task automatic blind_slot_cases();
    umt_slot_txn cases[$];
    umt_slot_txn slots[$];
    umt_slot_builder builder = new();
    load_cases('{"blind_slot"}, cases);
    if (failed) return;
    builder.seed = seed;
    foreach (cases[i]) slots.push_back(cases[i]);
    slots.push_back(builder.build_mixed(cases[$urandom_range(cases.size()-1, 0)]));
    slots.push_back(builder.build_noise());
    slots.push_back(builder.build_mixed(cases[$urandom_range(cases.size()-1, 0)]));
    if (builder.error != "") begin
      fail(builder.error);
      return;
    end
    randomize_traffic(1'b1);
    env.seq.screen.dtx_enable = 1'($urandom);
    env.seq.ring_log2 = $urandom_range(6, 2);
    bring_up();
    run_slots(slots);
  endtask

  // the testbench transmitter against the generator's vectors
  task automatic encoder_check();
    umt_encoder_check check = new();
    string path = {cases_dir, "/encoder_vectors.txt"};
    if (!check.run(path)) fail(check.error);
    result_note = $sformatf("%0d codes and %0d candidate REG orders checked",
                            check.codes_checked, check.maps_checked);
  endtask

  // the isolated cases, then every decode of the throughput slot
  task automatic decode_time();
    umt_slot_txn decode_slots[$];
    int unsigned worst;
    int unsigned full_worst;
    int unsigned target = (build == "large") ? DECODE_TIME_LARGE : DECODE_TIME_SMALL;
    worst = 0;
    load_cases('{"decode_time"}, decode_slots);
    if (failed) return;
    foreach (decode_slots[i]) begin
      foreach (decode_slots[i].desc[d]) begin
        if (!decode_slots[i].desc[d].valid) continue;
        if (decode_slots[i].desc[d].dci_size0 != umt_pkg::MAX_A ||
            (decode_slots[i].desc[d].two_sizes && decode_slots[i].desc[d].dci_size1 != umt_pkg::MAX_A))
          fail($sformatf(
               "decode_time case %s has a size other than %0d", decode_slots[i].name, umt_pkg::MAX_A));
      end
    end
    randomize_traffic(1'b0);
    bring_up();
    env.decode_times.clear();
    run_slots(decode_slots);
    if (env.decode_times.cycles.size() == 0) begin
      fail("the decode-time probe reported no decode");
      return;
    end
    foreach (env.decode_times.cycles[i]) begin
      $display("decode time: engine %0d, %0d cycles (target %0d)", env.decode_times.engine[i],
               env.decode_times.cycles[i], target);
      if (env.decode_times.cycles[i] > worst) worst = env.decode_times.cycles[i];
    end
    if (env.decode_times.cycles.size() < decode_slots.size())
      fail($sformatf(
           "%0d decode times for %0d decodes", env.decode_times.cycles.size(), decode_slots.size()));
    if (worst > target) fail($sformatf("decode time %0d cycles, target %0d", worst, target));
    full_slot_decode_times(target, full_worst);
    result_note = $sformatf("worst decode time %0d cycles alone and %0d cycles in a full slot, target %0d",
                            worst, full_worst, target);
  endtask

  // a decode in a full slot waits for the decode stage with its llrs held back, so it is
  // timed again there
  task automatic full_slot_decode_times(input int unsigned target, output int unsigned worst);
    umt_perf_tests perf = new(env);
    umt_slot_txn txn = perf.load_slot();
    umt_slot_timing timing;
    int unsigned pbch_worst;
    int unsigned pbch_count;
    worst = 0;
    if (perf.failed) begin
      fail(perf.reason);
      return;
    end
    perf.run_throughput_slot(txn, timing);
    if (perf.failed) fail(perf.reason);
    worst = timing.worst();
    timing.print_levels("decode time in a full slot", target);
    $display("decode time in a full slot: %0d decodes, worst %0d cycles (target %0d)",
             timing.decode_time.size(), worst, target);
    if (timing.jobs != perf.slot_decodes())
      fail($sformatf("%0d jobs dispatched in the full slot of %0d decodes", timing.jobs,
                     perf.slot_decodes()));
    if (timing.unmatched != 0 || timing.decode_time.size() != timing.jobs)
      fail($sformatf("%0d of %0d decodes of the full slot reported no decode time",
                     timing.jobs - timing.decode_time.size(), timing.jobs));
    if (worst > target) fail($sformatf("decode time %0d cycles in a full slot, target %0d", worst, target));

    // the full slot with eight PBCH decodes, each timed from its first recovered LLR
    txn = perf.pbch_slot();
    perf.run_throughput_slot(txn, timing);
    perf.judge_slot("decode time in a full slot with PBCH", timing, perf.slot_decodes() + umt_pkg::NUM_V,
                    0);
    if (perf.failed) fail(perf.reason);
    pbch_worst = timing.worst_pbch(pbch_count);
    if (pbch_count != umt_pkg::NUM_V)
      fail($sformatf("%0d PBCH decode times in the full slot, %0d PBCH decodes", pbch_count, umt_pkg::NUM_V));
    if (timing.worst() > worst) worst = timing.worst();
  endtask

  // first-cycle accesses after a reset ends
  task automatic first_access();
    logic [31:0] value;
    logic [1:0] resp;
    int unsigned saved_delay = env.axil.max_valid_delay;
    env.axil.max_valid_delay = 0;
    fork
      begin
        env.axil.read(umt_pkg::REG_ID, value, resp);
        if (resp !== umt_pkg::AXI_RESP_OKAY || value !== umt_pkg::ID_VALUE)
          fail($sformatf("ID read in the first cycle after reset gave %h, resp %0d", value, resp));
      end
      begin
        env.axil.write(umt_pkg::REG_SCREEN_THRESH, 32'd77, resp);
        if (resp !== umt_pkg::AXI_RESP_OKAY)
          fail($sformatf("write in the first cycle after reset answered %0d", resp));
      end
    join
    if (env.axis.vif.tready !== 1'b0) fail("stream port ready after reset with ENABLE low");
    env.axil.max_valid_delay = saved_delay;
    env.axil.read(umt_pkg::REG_SCREEN_THRESH, value, resp);
    if (value[umt_pkg::THRESH_W-1:0] != 77)
      fail($sformatf("SCREEN_THRESH read back %0d after a first-cycle write", value));
    env.axil.read(umt_pkg::REG_SLOT, value, resp);
    if (value != 0) fail($sformatf("SLOT is %0d after reset", value));
    env.axil.read(umt_pkg::REG_RING_WR_IDX, value, resp);
    if (value != 0) fail($sformatf("RING_WR_IDX is %0d after reset", value));
    env.axil.read(umt_pkg::REG_ERR_STATUS, value, resp);
    if (value != 0) fail($sformatf("ERR_STATUS is %h after reset", value));
  endtask

  task automatic reset_alone();
    umt_slot_txn slots[$];
    load_cases('{"css_uss_css"}, slots);
    if (failed) return;
    randomize_traffic(1'b0);
    env.seq.screen.dtx_enable = 1'b1;
    bring_up();
    run_slots(slots);
    env.reset($urandom_range(40, 1));
    first_access();
    env.seq.configure();
    env.ring_configured();
    run_slots(slots);
  endtask

  // the forked sequence works on members, because Verilator 5.052 destroyed a local queue
  // of slot handles that a forked process had used a second time when the task returned
  umt_slot_txn reset_first[$];
  umt_slot_txn reset_again[$];
  bit runner_done;

  // port conditions that reset_mid_traffic aims its reset at, one per seed
  typedef enum int {
    AIM_RECORDS_IN_FLIGHT,
    AIM_STREAM_BEAT,
    AIM_SLOT_CLOSING
  } reset_aim_e;

  localparam longint unsigned AIM_BOUND = 60000;
  localparam int unsigned AIM_SLOT_CYCLES = 20000;

  // state of watch_reset_aim, kept in members for the forked process
  reset_aim_e aim;
  bit aim_armed;
  bit aim_stop;
  bit aim_missed;
  bit aim_reset_done;
  bit aim_held;
  int unsigned aim_delay;
  int unsigned aim_edges;
  int unsigned aim_slot;
  bit aim_deadline_seen;
  int unsigned bursts_open;
  int unsigned beats_seen;
  bit [1:0] in_flight_history;
  bit [1:0] beat_history;
  bit slot_end_seen[int unsigned];

  static function string aim_name(reset_aim_e which);
    case (which)
      AIM_RECORDS_IN_FLIGHT: return "a record burst in flight";
      AIM_STREAM_BEAT: return "a stream beat offered";
      default: return "a slot closing at its deadline";
    endcase
  endfunction

  // a burst or a beat must hold at two clocks in a row, because the reset cover points
  // sample the cycle before the reset falls
  function bit aim_condition();
    case (aim)
      AIM_RECORDS_IN_FLIGHT: return in_flight_history == 2'b11;
      AIM_STREAM_BEAT: return beat_history == 2'b11;
      default: return aim_deadline_seen && !slot_end_seen.exists(aim_slot);
    endcase
  endfunction

  // samples the ports at every clock and resets the block at the aimed clock, so the reset
  // falls before the next one
  task automatic watch_reset_aim();
    virtual umt_axi_if axi = env.mem.vif;
    virtual umt_axis_if axis = env.axis.vif;
    bursts_open = 0;
    beats_seen = 0;
    in_flight_history = '0;
    beat_history = '0;
    while (!aim_stop) begin
      bit held;
      @(posedge env.sif.clk);
      if (!env.sif.rst_n) continue;

      // bursts between the address handshake and the response, slot ends by their header
      if (axi.awvalid && axi.awready) bursts_open++;
      if (axi.bvalid && axi.bready && bursts_open != 0) bursts_open--;
      if (axi.wvalid && axi.wready) begin
        if (beats_seen % 2 == 0) begin
          umt_pkg::rec_hdr_t hdr = axi.wdata[$bits(umt_pkg::rec_hdr_t)-1:0];
          if (hdr.rec_type == umt_pkg::REC_SLOT_END) slot_end_seen[int'(hdr.slot)] = 1'b1;
        end
        beats_seen++;
      end
      in_flight_history = {in_flight_history[0], bursts_open != 0};
      beat_history = {beat_history[0], axis.tvalid === 1'b1};
      if (aim_armed && aim == AIM_SLOT_CLOSING && env.sif.slot_tick) aim_deadline_seen = 1'b1;
      if (!aim_armed) continue;

      held = aim_condition();
      if (aim == AIM_SLOT_CLOSING) begin
        if (!aim_deadline_seen) continue;
        if (aim_edges < aim_delay) begin
          aim_edges++;
          continue;
        end
        if (!held) begin
          aim_missed = 1'b1;
          break;
        end
      end else begin
        if (aim_edges == 0 && !held) continue;
        if (aim_edges < aim_delay || !held) begin
          aim_edges++;
          continue;
        end
      end

      aim_held = held;
      env.seq.cancel = 1'b1;
      env.reset($urandom_range(40, 1));
      aim_reset_done = 1'b1;
      break;
    end
  endtask

  task automatic reset_mid_traffic();
    int unsigned saved_slot_cycles = env.seq.slot_cycles;
    longint unsigned waited;
    load_cases('{"css_uss_uss", "css_uss_css"}, reset_first);
    if (failed) return;
    randomize_traffic(1'b1);
    env.seq.screen.dtx_enable = 1'b1;
    aim = reset_aim_e'(seed % 3);
    if (aim == AIM_SLOT_CLOSING) env.seq.slot_cycles = AIM_SLOT_CYCLES;
    bring_up();
    expect_enable_slot();
    runner_done = 1'b0;
    aim_armed = 1'b0;
    aim_stop = 1'b0;
    aim_missed = 1'b0;
    aim_reset_done = 1'b0;
    aim_held = 1'b0;
    aim_edges = 0;
    aim_deadline_seen = 1'b0;
    slot_end_seen.delete();
    fork
      begin
        env.seq.run(reset_first);
        runner_done = 1'b1;
      end
      watch_reset_aim();
    join_none

    // the last slot of the sequence is cut by a deadline of the test's own while its
    // decodes run, so a closing slot is found in both builds
    case (aim)
      AIM_RECORDS_IN_FLIGHT: begin
        wait (env.seq.hw_slot == 2);
        repeat ($urandom_range(1000, 10)) @(posedge env.sif.clk);
        aim_delay = $urandom_range(7, 0);
      end
      AIM_STREAM_BEAT: begin
        wait (env.seq.hw_slot == 2);
        aim_delay = $urandom_range(60, 0);
      end
      default: begin
        waited = 0;
        while (!runner_done && waited < 5 * AIM_SLOT_CYCLES) begin
          @(posedge env.sif.clk);
          waited++;
        end
        if (!runner_done) begin
          aim_stop = 1'b1;
          fail($sformatf("the slot sequence did not end within %0d cycles", waited));
          return;
        end
        aim_slot = (env.seq.hw_slot + (1 << umt_pkg::SLOT_W) - 1) % (1 << umt_pkg::SLOT_W);
        repeat ($urandom_range(600, 200)) @(posedge env.sif.clk);
        if (slot_end_seen.exists(aim_slot)) begin
          aim_stop = 1'b1;
          fail($sformatf("slot %0d closed before its deadline", aim_slot));
          return;
        end
        aim_delay = $urandom_range(14, 8);
      end
    endcase
    $display("reset_mid_traffic: aiming at %s, %0d cycles after it", aim_name(aim), aim_delay);
    aim_armed = 1'b1;
    if (aim == AIM_SLOT_CLOSING) env.seq.tick();

    waited = 0;
    while (!aim_reset_done && !aim_missed && waited < AIM_BOUND) begin
      @(posedge env.sif.clk);
      waited++;
    end
    if (!aim_reset_done) begin
      aim_stop = 1'b1;
      if (aim_missed) fail($sformatf("slot %0d closed within %0d cycles of its deadline", aim_slot, aim_delay));
      else fail($sformatf("%s not reached within %0d cycles", aim_name(aim), AIM_BOUND));
      return;
    end
    if (!aim_held) fail($sformatf("the reset fell without %s", aim_name(aim)));
    result_note = $sformatf("reset with %s", aim_name(aim));
    env.seq.slot_cycles = saved_slot_cycles;

    for (int i = 0; i < 100 && !runner_done; i++) @(posedge env.sif.clk);
    if (!runner_done) begin
      fail("the slot sequence did not stop at the reset");
      return;
    end
    env.seq.cancel = 1'b0;
    env.axil.init();
    env.axis.init();
    env.seq.sif.slot_tick <= 1'b0;
    first_access();

    load_cases('{"css_uss_css"}, reset_again);
    env.seq.configure();
    env.ring_configured();
    run_slots(reset_again);
  endtask

  // verdict, one line
  function void report(int unsigned reset_violations);
    umt_slot_txn left_over;
    while (env.seq.issued.try_get(left_over)) env.scoreboard.add_slot(left_over);
    if (!failed && env.scoreboard.pending() != 0)
      fail($sformatf("%0d issued slots never closed", env.scoreboard.pending()));
    if (!failed && env.errors() != 0) fail(env.first_error());
    if (!failed && reset_violations != 0) fail("a ready or valid output was high in reset");
    $display("result: %s", env.scoreboard.summary());
    if (result_note != "") $display("result: %s", result_note);
    if (failed) $display("TEST %s FAILED: %s", name, reason);
    else $display("TEST %s PASSED", name);
    $fflush();
  endfunction
endclass

`endif
