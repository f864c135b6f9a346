`ifndef UMT_ACC_TESTS_SVH
`define UMT_ACC_TESTS_SVH

`include "umt_perf_tests.svh"

// one es/n0 point of one aggregation level
class umt_bler_point;
  real esn0;
  int unsigned al;
  int unsigned dci_size;
  int unsigned ref_frames;
  int unsigned ref_errors;
  int unsigned frames;
  int unsigned errors;
  int unsigned wrong_payload;
  int unsigned aborted;

  function real ref_bler();
    return real'(ref_errors) / real'(ref_frames);
  endfunction

  function real bler();
    return (frames == 0) ? 1.0 : real'(errors) / real'(frames);
  endfunction
endclass

class umt_acc_tests;
  umt_env env;
  int seed;
  string cases_dir;
  string frames_dir;
  bit model_only;
  int unsigned decode_limit;
  int unsigned frame_limit;
  string only_esn0;
  int unsigned shard;
  int unsigned shards;
  string merge_file;
  bit short_run;
  bit accuracy_test;

  bit failed;
  string reason;
  string note;

  // the specification's accuracy and false-alarm limits
  localparam int unsigned NOISE_DECODES = 20000;
  localparam int unsigned MAX_FALSE_DCI = 2;
  localparam int unsigned BLER_FRAMES = 2000;
  localparam real TARGET_BLER = 0.01;
  localparam real MAX_LOSS_DB = 0.25;

  // ci runs: a few hundred noise decodes, one slot of frames at one point per level
  localparam int unsigned SHORT_DECODES = 320;
  localparam string SHORT_POINTS[3] = '{"2 -1", "4 -3", "8 -4.5"};

  localparam int unsigned SLOT_CYCLES = 71875;
  localparam longint unsigned DRAIN_CYCLES = 4 * SLOT_CYCLES;
  localparam int unsigned RING_LOG2 = umt_pkg::RING_LOG2_MAX;

  // noise slots: every cell holds 24 cces in groups of at most 16, one descriptor and one
  // kind of input per group, so a candidate never spans two kinds
  localparam int unsigned NOISE_CCES = 24;
  localparam int unsigned GROUP_CCES = 16;
  localparam int unsigned GROUPS_PER_CELL = 2;
  localparam int unsigned NOISE_GROUPS = umt_pkg::NUM_CELLS * GROUPS_PER_CELL;
  localparam int unsigned DECODES_PER_GROUP = 40 * umt_pkg::NUM_ENGINES / NOISE_GROUPS;
  localparam int unsigned NUM_SIGMAS = 8;
  localparam int unsigned NOISE_SIGMA[NUM_SIGMAS] = '{3, 6, 10, 16, 28, 51, 90, 160};

  typedef enum int unsigned {
    KIND_GAUSS,
    KIND_ZERO,
    KIND_SAT_RANDOM,
    KIND_PLUS,
    KIND_MINUS
  } noise_kind_e;

  // input kind and sigma of every group of every noise slot, in slot order
  local int unsigned group_kind[$][NOISE_GROUPS];
  local int unsigned group_sigma[$][NOISE_GROUPS];
  local int unsigned noise_seed;

  local umt_model model;
  local int unsigned model_slot;
  local int unsigned scan_index;

  function new(umt_env environment);
    env = environment;
    if (!$value$plusargs("UMT_SEED=%d", seed)) seed = 1;
    if (!$value$plusargs("UMT_CASES=%s", cases_dir)) cases_dir = "dv/tests/cases";
    if (!$value$plusargs("UMT_FRAMES=%s", frames_dir)) frames_dir = "";
    model_only = $test$plusargs("UMT_MODEL_ONLY");
    if (!$value$plusargs("UMT_ACC_DECODES=%d", decode_limit)) decode_limit = NOISE_DECODES;
    if (!$value$plusargs("UMT_ACC_FRAMES=%d", frame_limit)) frame_limit = BLER_FRAMES;
    if (!$value$plusargs("UMT_ACC_ESN0=%s", only_esn0)) only_esn0 = "";
    if (!$value$plusargs("UMT_SHARDS=%d", shards)) shards = 1;
    if (!$value$plusargs("UMT_SHARD=%d", shard)) shard = 0;
    if (!$value$plusargs("UMT_MERGE=%s", merge_file)) merge_file = "";
    noise_seed = seed;
  endfunction

  local function void fail(string text);
    if (!failed) reason = text;
    failed = 1'b1;
  endfunction

  task automatic run(input string name, output bit known, output bit failed_o,
                     output string reason_o);
    umt_perf_tests perf = new(env);
    known = 1'b1;
    failed = 1'b0;
    reason = "";
    note = "";
    short_run = 1'b0;
    accuracy_test = 1'b0;
    if (shards == 0 || shard >= shards) fail($sformatf("shard %0d of %0d", shard, shards));
    case (name)
      "noise_only": if (accuracy_start()) noise_only();
      "bler_awgn": if (accuracy_start()) bler_awgn();
      "noise_only_short": begin
        short_run = 1'b1;
        decode_limit = SHORT_DECODES;
        if (accuracy_start()) noise_only();
      end
      "bler_awgn_short": begin
        short_run = 1'b1;
        if (accuracy_start()) bler_awgn();
      end
      default: if (!failed) perf.run(name, known, failed, reason);
    endcase
    if (note != "") $display("result: %s", note);
    failed_o = failed;
    reason_o = reason;
  endtask

  function bit sharded();
    return shards > 1;
  endfunction

  // running slots

  task automatic bring_up();
    env.seq.ring_log2 = RING_LOG2;
    env.seq.screen.dtx_enable = 1'b1;
    env.fw_min_delay = 10;
    env.fw_max_delay = 100;
    if (model_only) return;
    env.reset($urandom_range(20, 2));
    env.seq.configure();
    env.ring_configured();
    scan_index = 0;
  endtask

  // decodes the slots through the block, or through the model alone, and returns the
  // records written; records carry the slot number that each txn is given here
  task automatic execute(umt_slot_txn slots[$], ref umt_pkg::rec_t records[$]);
    records.delete();
    if (model_only) begin
      if (model == null) model = new();
      foreach (slots[i]) begin
        umt_model_slot outcome;
        int unsigned none[$];
        slots[i].slot = model_slot++;
        slots[i].screen = env.seq.screen;
        slots[i].tables_applied = 1'b1;
        slots[i].late_commit = 1'b0;
        outcome = model.predict(slots[i]);
        foreach (outcome.decodes[k]) foreach (outcome.decodes[k].records[j])
          records.push_back(outcome.decodes[k].records[j]);
        foreach (outcome.skips[j]) records.push_back(outcome.skips[j]);
        records.push_back(outcome.slot_end_record(none, 0));
      end
      return;
    end
    run_slots(slots);
    read_ring(records);
  endtask

  // the slot in which ENABLE was set, or the last run ended, is closed by the first
  // tick and has no tables
  task automatic run_slots(umt_slot_txn slots[$]);
    umt_slot_txn idle = new();
    idle.name = "idle";
    idle.slot = env.seq.hw_slot;
    idle.screen = env.seq.screen;
    env.scoreboard.add_slot(idle);
    if (slots.size() != 0) begin
      env.seq.start(slots[0]);
      foreach (slots[i]) run_slot(slots[i], (i + 1 < slots.size()) ? slots[i+1] : null);
    end

    // the last slot reaches the scoreboard a little after the sequencer returns
    while (env.seq.issued.num() != 0) @(posedge env.sif.clk);
    @(posedge env.sif.clk);
    env.drain(DRAIN_CYCLES);
    if (env.scoreboard.pending() != 0)
      fail($sformatf("%0d slots never closed", env.scoreboard.pending()));
  endtask

  // as the sequencer's slot, but the tick comes as soon as the slot's llrs are in and every
  // earlier slot has written its SLOT_END, and at the latest a full slot after the last
  // tick. Every decode of the slot before has then reached its verdict, so no deadline
  // falls on a decode and the run takes a fraction of the slots' real time.
  task automatic run_slot(umt_slot_txn txn, umt_slot_txn next);
    logic [1:0] resp;
    env.seq.check_slot();
    txn.slot = env.seq.hw_slot;
    txn.screen = env.seq.screen;
    if (next != null && umt_slot_seq::coresets_differ(txn, next)) begin
      env.seq.write_coresets(next);
      env.seq.commit_coresets(env.seq.hw_slot + 1, resp);
      if (resp !== umt_pkg::AXI_RESP_OKAY)
        fail($sformatf("coreset commit for slot %0d refused", env.seq.hw_slot + 1));
    end
    env.seq.write_tables(txn);
    env.seq.commit(env.seq.hw_slot, resp);
    txn.tables_applied = (resp === umt_pkg::AXI_RESP_OKAY);
    txn.late_commit = !txn.tables_applied;
    env.seq.stream(txn);
    while (env.seq.cycles_since_tick + 1 < longint'(env.seq.slot_cycles) &&
           (env.scoreboard.pending() != 0 || env.seq.issued.num() != 0))
      @(posedge env.sif.clk);
    env.seq.tick();
    env.seq.issue(txn);
  endtask

  // the ring holds 2^16 records and is never reused within a test, so every record the
  // firmware model consumed can still be read where it was written
  function void read_ring(ref umt_pkg::rec_t records[$]);
    int unsigned size = 1 << RING_LOG2;
    if (env.records_read > size) begin
      fail($sformatf("%0d records overran the %0d-record ring", env.records_read, size));
      return;
    end
    for (; scan_index < env.records_read; scan_index++) begin
      logic [umt_pkg::AXI_ADDR_W-1:0] address;
      address = env.seq.ring_base + umt_pkg::AXI_ADDR_W'(umt_pkg::REC_BYTES * scan_index);
      records.push_back(env.mem.read_record(address));
    end
  endfunction

  static function umt_pkg::rec_type_e type_of(umt_pkg::rec_t rec);
    umt_pkg::rec_hdr_t hdr = rec[$bits(umt_pkg::rec_hdr_t)-1:0];
    return hdr.rec_type;
  endfunction

  // the testbench watchdog must outlast the whole run, so a short limit fails at once
  function bit watchdog_allows(int unsigned slots);
    longint unsigned limit;
    longint unsigned needed;
    if (model_only) return 1'b1;
    if (!$value$plusargs("UMT_MAX_CYCLES=%d", limit)) limit = 3_000_000;
    needed = (longint'(slots) + 2) * SLOT_CYCLES + DRAIN_CYCLES;
    if (limit >= needed) return 1'b1;
    fail($sformatf("%0d slots need about %0d cycles, the watchdog allows %0d (+UMT_MAX_CYCLES)",
                   slots, needed, limit));
    return 1'b0;
  endfunction

  // a plusarg that shortened the run is named in the verdict by umt_tests, so only a
  // count that fell short without one fails here
  function void note_shortened(string what);
    if (shortening() == "") fail($sformatf("%s, not the specification's count", what));
  endfunction

  // umt_tests puts any shortening plusarg at the head of a marked run's verdict
  local function bit accuracy_start();
    accuracy_test = 1'b1;
    return !failed;
  endfunction

  // the plusargs given that shorten an accuracy run or leave the block out
  static function string shortening();
    string given[$];
    string value;
    string text = "";
    if ($test$plusargs("UMT_MODEL_ONLY")) given.push_back("+UMT_MODEL_ONLY");
    if ($value$plusargs("UMT_ACC_DECODES=%s", value)) given.push_back({"+UMT_ACC_DECODES=", value});
    if ($value$plusargs("UMT_ACC_FRAMES=%s", value)) given.push_back({"+UMT_ACC_FRAMES=", value});
    if ($value$plusargs("UMT_ACC_ESN0=%s", value)) given.push_back({"+UMT_ACC_ESN0=", value});
    foreach (given[i]) text = (i == 0) ? given[i] : {text, " and ", given[i]};
    return text;
  endfunction

  // noise only

  function int noise_value(int unsigned kind, int unsigned sigma);
    int value;
    case (kind)
      KIND_ZERO: return 0;
      KIND_PLUS: return 127;
      KIND_MINUS: return -127;
      KIND_SAT_RANDOM: begin
        case ($urandom_range(2, 0))
          0: return 127;
          1: return -127;
          default: return -128;
        endcase
      end
      default: begin
        value = $dist_normal(noise_seed, 0, int'(sigma));
        if (value > 127) value = 127;
        if (value < -128) value = -128;
        return value;
      end
    endcase
  endfunction

  static function string kind_name(int unsigned kind, int unsigned sigma);
    case (kind)
      KIND_ZERO: return "all zero";
      KIND_PLUS: return "all +127";
      KIND_MINUS: return "all -127";
      KIND_SAT_RANDOM: return "saturated, random sign";
      default: return $sformatf("gaussian, sigma %0d", sigma);
    endcase
  endfunction

  // table row of an input: one per gaussian level, then the special inputs
  static function int unsigned kind_row(int unsigned kind, int unsigned sigma_index);
    return (kind == KIND_GAUSS) ? sigma_index : NUM_SIGMAS + kind - 1;
  endfunction

  static function string row_name(int unsigned row);
    if (row < NUM_SIGMAS) return kind_name(KIND_GAUSS, NOISE_SIGMA[row]);
    return kind_name(row - NUM_SIGMAS + 1, 0);
  endfunction

  // 24 cces of 1 to 3 symbols fit every interleaver shape that the coreset registers allow
  function umt_pkg::coreset_t noise_coreset(int unsigned base16);
    umt_pkg::coreset_t cs;
    int unsigned il_sizes[3] = '{2, 3, 6};
    cs = '0;
    cs.base16 = 4'(base16);
    cs.num_cce = umt_pkg::CCE_CNT_W'(NOISE_CCES);
    cs.duration = 2'($urandom_range(3, 1));
    cs.interleaved = 1'($urandom);
    cs.bundle_size = 3'd6;
    cs.il_size = 3'd2;
    if (cs.interleaved) begin
      if ($urandom_range(1, 0) == 0) cs.bundle_size = (cs.duration == 1) ? 3'd2 : 3'(cs.duration);
      cs.il_size = 3'(il_sizes[$urandom_range(2, 0)]);
      cs.shift_index = 9'($urandom_range(274, 0));
    end
    return cs;
  endfunction

  // candidates of one group, balanced over the aggregation levels that fit every size
  function void pick_candidates(int unsigned first, int unsigned last, int unsigned min_al_log2,
                                int unsigned count, ref umt_pkg::cand_t picked[$]);
    int unsigned free[5][$];
    for (int unsigned al = min_al_log2; al <= 4; al++) begin
      for (int unsigned cce = first; cce + (1 << al) <= last; cce += (1 << al)) free[al].push_back(cce);
    end
    picked.delete();
    while (picked.size() < count) begin
      int unsigned levels[$];
      int unsigned al;
      int unsigned slot;
      umt_pkg::cand_t cand;
      for (int unsigned level = 0; level <= 4; level++) if (free[level].size() != 0) levels.push_back(level);
      if (levels.size() == 0) break;
      al = levels[$urandom_range(levels.size() - 1, 0)];
      slot = $urandom_range(free[al].size() - 1, 0);
      cand.al = umt_pkg::al_e'(al);
      cand.first_cce = umt_pkg::CCE_W'(free[al][slot]);
      free[al].delete(slot);
      picked.push_back(cand);
    end
  endfunction

  static function int unsigned min_al_for(int unsigned size);
    int unsigned k = ((size > 12) ? size : 12) + umt_pkg::CRC_W;
    for (int unsigned al = 0; al <= 4; al++) if (k <= (umt_pkg::LLRS_PER_CCE << al)) return al;
    return 5;
  endfunction

  // a noise slot and its decode count; every pair is valid and unique, so each one
  // is one decode
  function umt_slot_txn noise_slot(int unsigned index, output int unsigned decodes);
    umt_slot_txn txn = new();
    int unsigned kinds[NOISE_GROUPS];
    int unsigned sigmas[NOISE_GROUPS];
    int unsigned next_cand = 0;
    decodes = 0;
    txn.name = $sformatf("noise_%0d", index);

    // rnti pool and the set that holds all of it
    for (int r = 0; r < umt_pkg::NUM_RNTI; r++) begin
      bit unique_value;
      txn.pool[r].valid = 1'b1;
      do begin
        unique_value = 1'b1;
        txn.pool[r].value = umt_pkg::RNTI_W'($urandom_range(16'hFFEF, 1));
        for (int q = 0; q < r; q++) if (txn.pool[q].value == txn.pool[r].value) unique_value = 1'b0;
      end while (!unique_value);
    end
    txn.rnti_set[0] = '1;

    for (int unsigned c = 0; c < umt_pkg::NUM_CELLS; c++) begin
      byte values[$];
      txn.coreset[c] = noise_coreset(2 * c);
      for (int unsigned g = 0; g < GROUPS_PER_CELL; g++) begin
        int unsigned group = c * GROUPS_PER_CELL + g;
        int unsigned first = g * GROUP_CCES;
        int unsigned last = (first + GROUP_CCES < NOISE_CCES) ? first + GROUP_CCES : NOISE_CCES;
        int unsigned sizes[$];
        int unsigned min_al = 0;
        umt_pkg::cand_t picked[$];
        int unsigned draw = $urandom_range(99, 0);
        umt_pkg::desc_t desc;

        // input kind of the group
        if (draw < 60) kinds[group] = KIND_GAUSS;
        else if (draw < 70) kinds[group] = KIND_ZERO;
        else if (draw < 80) kinds[group] = KIND_SAT_RANDOM;
        else if (draw < 90) kinds[group] = KIND_PLUS;
        else kinds[group] = KIND_MINUS;
        sigmas[group] = $urandom_range(NUM_SIGMAS - 1, 0);

        // the first slot of a short run holds every special input, because its few groups
        // could otherwise miss one
        if (short_run && index == 0 && group < 4) kinds[group] = KIND_ZERO + group;
        for (int unsigned cce = first; cce < last; cce++) begin
          for (int i = 0; i < umt_pkg::LLRS_PER_CCE; i++)
            values.push_back(byte'(noise_value(kinds[group], NOISE_SIGMA[sigmas[group]])));
        end

        // one or two distinct sizes, candidates at every level that carries them
        sizes.push_back($urandom_range(umt_pkg::MAX_A, umt_pkg::MIN_A));
        if ($urandom_range(1, 0) != 0) begin
          int unsigned other;
          do other = $urandom_range(umt_pkg::MAX_A, umt_pkg::MIN_A); while (other == sizes[0]);
          sizes.push_back(other);
        end
        foreach (sizes[s]) if (min_al_for(sizes[s]) > min_al) min_al = min_al_for(sizes[s]);
        pick_candidates(first, last, min_al, (DECODES_PER_GROUP + sizes.size() - 1) / sizes.size(),
                        picked);
        foreach (picked[i]) txn.cand[next_cand+i] = picked[i];

        desc = '0;
        desc.valid = 1'b1;
        desc.two_sizes = sizes.size() == 2;
        desc.cell_id = umt_pkg::CELL_W'(c);
        desc.rnti_set = '0;
        desc.dci_size0 = umt_pkg::A_W'(sizes[0]);
        desc.dci_size1 = (sizes.size() == 2) ? umt_pkg::A_W'(sizes[1]) : '0;
        desc.cinit = umt_pkg::CINIT_W'($urandom);
        desc.cand_first = umt_pkg::CAND_W'(next_cand);
        desc.cand_count = umt_pkg::CAND_CNT_W'(picked.size());
        txn.desc[group] = desc;
        next_cand += picked.size();
        decodes += picked.size() * sizes.size();
      end
      txn.set_cell_llrs(c, values);
    end
    group_kind.push_back(kinds);
    group_sigma.push_back(sigmas);
    return txn;
  endfunction

  // counts of a noise run, of one shard or merged from all of them
  local int unsigned noise_planned;
  local int unsigned noise_verdicts;
  local int unsigned noise_aborts;
  local int unsigned noise_dtx;
  local int unsigned noise_dtx_crc;
  local int unsigned noise_special;
  local int unsigned row_decodes[NUM_SIGMAS+4];
  local int unsigned row_false[NUM_SIGMAS+4];
  local string false_lines[$];

  function void clear_noise();
    noise_planned = 0;
    noise_verdicts = 0;
    noise_aborts = 0;
    noise_dtx = 0;
    noise_dtx_crc = 0;
    noise_special = 0;
    foreach (row_decodes[k]) begin
      row_decodes[k] = 0;
      row_false[k] = 0;
    end
    false_lines.delete();
  endfunction

  task automatic noise_only();
    umt_slot_txn slots[$];
    umt_pkg::rec_t records[$];
    int unsigned slot_index[int unsigned];
    int unsigned limit = decode_limit;
    string mode = model_only ? "model only" : "block and model";

    if (merge_file != "") begin
      merge_noise();
      return;
    end
    if (umt_pkg::NUM_DECODES < 40 * umt_pkg::NUM_ENGINES) begin
      fail("noise slots need more decodes than the build's list holds");
      return;
    end
    clear_noise();
    group_kind.delete();
    group_sigma.delete();

    // a shard plans its share with its own seed
    if (sharded()) limit = (decode_limit + shards - 1) / shards;
    while (noise_planned < limit) begin
      int unsigned decodes;
      slots.push_back(noise_slot(slots.size(), decodes));
      noise_planned += decodes;
    end
    $display("noise_only: %0d slots, %0d decodes planned, %0d RNTIs per decode, %s, shard %0d of %0d",
             slots.size(), noise_planned, umt_pkg::NUM_RNTI, mode, shard, shards);

    if (!watchdog_allows(slots.size())) return;
    bring_up();
    execute(slots, records);
    foreach (slots[i]) slot_index[slots[i].slot] = i;

    // decodes of each kind of input, counted from the candidates
    foreach (slots[i]) begin
      foreach (slots[i].desc[d]) begin
        if (!slots[i].desc[d].valid) continue;
        row_decodes[kind_row(group_kind[i][d], group_sigma[i][d])] +=
            int'(slots[i].desc[d].cand_count) * (slots[i].desc[d].two_sizes ? 2 : 1);
      end
    end

    foreach (records[i]) begin
      umt_pkg::rec_t rec = records[i];
      case (type_of(rec))
        umt_pkg::REC_DCI: begin
          umt_pkg::rec_dci_t dci = umt_pkg::rec_dci_t'(rec);
          int unsigned group;
          int unsigned kind;
          int unsigned sigma;
          if (!slot_index.exists(int'(dci.hdr.slot))) begin
            fail($sformatf("DCI record of slot %0d, which carried no noise", dci.hdr.slot));
            continue;
          end
          group = int'(dci.cand.cell_id) * GROUPS_PER_CELL + int'(dci.cand.first_cce) / GROUP_CCES;
          kind = group_kind[slot_index[int'(dci.hdr.slot)]][group];
          sigma = group_sigma[slot_index[int'(dci.hdr.slot)]][group];
          row_false[kind_row(kind, sigma)]++;
          if (kind != KIND_GAUSS) noise_special++;
          false_lines.push_back($sformatf(
              "shard %0d seed %0d slot %0d cell %0d cce %0d al %0d size %0d rnti %0d=%04h metric %0d reliability %0d input %s",
              shard, seed, dci.hdr.slot, dci.cand.cell_id, dci.cand.first_cce,
              1 << int'(dci.cand.al), dci.cand.dci_size, dci.rnti_idx, dci.rnti, dci.metric,
              dci.reliability, kind_name(kind, NOISE_SIGMA[sigma])));
        end
        umt_pkg::REC_DTX: begin
          umt_pkg::rec_dtx_t record = umt_pkg::rec_dtx_t'(rec);
          noise_dtx++;
          if (record.crc_match) noise_dtx_crc++;
        end
        umt_pkg::REC_SLOT_END: begin
          umt_pkg::rec_slot_end_t slot_end = umt_pkg::rec_slot_end_t'(rec);
          if (!slot_index.exists(int'(slot_end.hdr.slot))) continue;
          noise_verdicts += int'(slot_end.decodes) - int'(slot_end.aborts);
          noise_aborts += int'(slot_end.aborts);
        end
        umt_pkg::REC_SKIP:
        fail($sformatf("noise pair skipped: %s", umt_scoreboard::describe(rec)));
        default: ;
      endcase
    end

    if (noise_verdicts != noise_planned)
      fail($sformatf("%0d decodes gave a verdict, %0d planned", noise_verdicts, noise_planned));
    if (sharded()) begin
      print_noise_shard();
      return;
    end
    judge_noise();
  endtask

  // a shard hands its counts to the merge, which judges the whole run
  function void print_noise_shard();
    foreach (false_lines[i]) $display("ACC noise false %s", false_lines[i]);
    foreach (row_decodes[k]) $display("ACC noise row %0d %0d %0d", k, row_decodes[k], row_false[k]);
    $display("ACC noise total %0d %0d %0d %0d %0d %0d", noise_planned, noise_verdicts, noise_aborts,
             noise_dtx, noise_dtx_crc, noise_special);
    note = $sformatf("shard %0d of %0d, %0d decodes, judged by the merge", shard, shards,
                     noise_verdicts);
  endfunction

  function void merge_noise();
    int file = $fopen(merge_file, "r");
    int unsigned totals = 0;
    clear_noise();
    if (file == 0) begin
      fail($sformatf("cannot open the shard results %s", merge_file));
      return;
    end
    while ($feof(file) == 0) begin
      string text;
      string word;
      int unsigned field[6];
      if ($fgets(text, file) == 0) break;
      if ($sscanf(text, "ACC noise %s", word) != 1) begin
        fail($sformatf("%s: unparsed line '%s'", merge_file, text));
        continue;
      end
      if (word == "false") begin
        false_lines.push_back(text.substr(16, text.len() - 2));
      end else if (word == "row" && $sscanf(text, "ACC noise row %d %d %d", field[0], field[1],
                                             field[2]) == 3 && field[0] < NUM_SIGMAS + 4) begin
        row_decodes[field[0]] += field[1];
        row_false[field[0]] += field[2];
      end else if (word == "total" && $sscanf(text, "ACC noise total %d %d %d %d %d %d", field[0],
                                               field[1], field[2], field[3], field[4], field[5]) == 6) begin
        noise_planned += field[0];
        noise_verdicts += field[1];
        noise_aborts += field[2];
        noise_dtx += field[3];
        noise_dtx_crc += field[4];
        noise_special += field[5];
        totals++;
      end else begin
        fail($sformatf("%s: unparsed line '%s'", merge_file, text));
      end
    end
    $fclose(file);
    if (totals != shards) fail($sformatf("%0d shard results for %0d shards", totals, shards));
    if (noise_verdicts != noise_planned)
      fail($sformatf("%0d decodes gave a verdict, %0d planned", noise_verdicts, noise_planned));
    $display("noise_only: merged %0d shards", totals);
    judge_noise();
  endfunction

  function void judge_noise();
    int unsigned false_dci = false_lines.size();
    foreach (false_lines[i]) $display("false DCI: %s", false_lines[i]);
    $display("noise_only:   input                     decodes  false DCIs");
    foreach (row_decodes[k])
      $display("noise_only:   %-24s %8d  %10d", row_name(k), row_decodes[k], row_false[k]);
    $display(
        "noise_only: %0d decodes with a verdict, %0d aborted, %0d DTX, %0d with a CRC match that the screen rejected, %0d false DCIs",
        noise_verdicts, noise_aborts, noise_dtx, noise_dtx_crc, false_dci);

    if (noise_special != 0)
      fail($sformatf("%0d false DCIs from all-zero or fully saturated input", noise_special));
    for (int unsigned kind = KIND_ZERO; kind <= KIND_MINUS; kind++)
      if (row_decodes[kind_row(kind, 0)] == 0) fail($sformatf("no decode of %s input", kind_name(kind, 0)));
    if (false_dci > MAX_FALSE_DCI)
      fail($sformatf("%0d false DCIs in %0d decodes, limit %0d", false_dci, noise_verdicts,
                     MAX_FALSE_DCI));
    if (short_run)
      note = $sformatf("short run of %0d noise decodes, not the specification's count of %0d",
                       noise_verdicts, NOISE_DECODES);
    else if (noise_verdicts < NOISE_DECODES)
      note_shortened($sformatf("%0d noise decodes", noise_verdicts));
  endfunction

  // bler

  // Es/N0 points are read from the summaries named like the generator's, at 0.5 dB steps
  function void load_reference(ref umt_bler_point points[$]);
    for (int step = -40; step <= 40; step++) begin
      real esn0 = 0.5 * step;
      string path = $sformatf("%s/bler_esn0_%0g.ref", cases_dir, esn0);
      int file = $fopen(path, "r");
      if (file == 0) continue;
      if (only_esn0 != "" && only_esn0 != $sformatf("%0g", esn0)) begin
        $fclose(file);
        continue;
      end
      while ($feof(file) == 0) begin
        string text;
        string word;
        int unsigned field[5];
        real value;
        if ($fgets(text, file) == 0) break;
        if ($sscanf(text, "%s", word) != 1 || word != "point") continue;
        if ($sscanf(text, "point %d %d %d %d %f", field[0], field[1], field[2], field[3], value) != 5
            || field[2] == 0) begin
          fail($sformatf("%s: unparsed line '%s'", path, text));
          continue;
        end
        if (short_run && !($sformatf("%0d %0g", field[0], esn0) inside {SHORT_POINTS})) continue;
        begin
          umt_bler_point point = new();
          point.esn0 = esn0;
          point.al = field[0];
          point.dci_size = field[1];
          point.ref_frames = field[2];
          point.ref_errors = field[3];
          points.push_back(point);
        end
      end
      $fclose(file);
    end
  endfunction

  // the point's frame slots, cut to the frame limit at a slot boundary
  function void load_frames(umt_bler_point point, ref umt_slot_txn slots[$]);
    umt_case_reader reader = new();
    string path = $sformatf("%s/bler_esn0_%0g_al%0d.case", frames_dir, point.esn0, point.al);
    int unsigned frames = 0;
    int unsigned index = 0;
    slots.delete();
    if (!reader.open(path)) begin
      fail($sformatf("%s; the frames come from gen_vectors.py bler --frames-only", reader.error));
      return;
    end
    while (frames < frame_limit && !(short_run && index == 1)) begin
      umt_slot_txn txn = new();
      if (!reader.next(txn)) break;
      foreach (txn.tx[t]) begin
        if ((1 << int'(txn.tx[t].al)) != point.al || txn.tx[t].dci_size != point.dci_size)
          fail($sformatf("%s: frame of AL %0d size %0d in the point of AL %0d size %0d", path,
                         1 << int'(txn.tx[t].al), txn.tx[t].dci_size, point.al, point.dci_size));
      end
      frames += txn.tx.size();
      if (index % shards == shard) slots.push_back(txn);
      index++;
    end
    if (reader.error != "") fail(reader.error);
    reader.close();
    if (!short_run && frames < frame_limit && frames != point.ref_frames)
      fail($sformatf("%s holds %0d frames, the summary %0d", path, frames, point.ref_frames));
  endfunction

  // a frame counts as decoded when a DCI record carries its RNTI and payload
  function void score_point(umt_bler_point point, umt_slot_txn slots[$], umt_pkg::rec_t records[$]);
    bit decoded[string];
    bit known_slot[int unsigned];
    foreach (slots[i]) known_slot[slots[i].slot] = 1'b1;
    foreach (records[i]) begin
      umt_pkg::rec_dci_t dci = umt_pkg::rec_dci_t'(records[i]);
      if (!known_slot.exists(int'(dci.hdr.slot))) continue;
      if (dci.hdr.rec_type == umt_pkg::REC_ABORT) point.aborted++;
      if (dci.hdr.rec_type != umt_pkg::REC_DCI) continue;
      foreach (slots[s]) begin
        if (slots[s].slot != int'(dci.hdr.slot)) continue;
        foreach (slots[s].tx[t]) begin
          umt_dci_tx tx = slots[s].tx[t];
          logic [umt_pkg::MAX_A-1:0] payload = '0;
          if (tx.cell_id != int'(dci.cand.cell_id) || tx.first_cce != int'(dci.cand.first_cce) ||
              tx.al != dci.cand.al || tx.dci_size != int'(dci.cand.dci_size) || tx.rnti != dci.rnti)
            continue;
          foreach (tx.payload[b]) payload[b] = tx.payload[b];
          if (payload == dci.payload) decoded[$sformatf("%0d %0d", s, t)] = 1'b1;
          else begin
            point.wrong_payload++;
            $display("bler: wrong payload passed the CRC: %s", umt_scoreboard::describe(records[i]));
          end
        end
      end
    end
    point.frames = 0;
    foreach (slots[s]) point.frames += slots[s].tx.size();
    point.errors = point.frames - decoded.num();
  endfunction

  // Es/N0 at the target BLER, log-linear between the points around the last crossing;
  // a point with no error counts as half an error so the log stays finite
  function bit target_point(umt_bler_point points[$], bit reference, output real esn0,
                            output bit below);
    real bler[$];
    int crossing = -1;
    below = 1'b0;
    esn0  = 0.0;
    foreach (points[i]) begin
      real value = reference ? points[i].ref_bler() : points[i].bler();
      int unsigned frames = reference ? points[i].ref_frames : points[i].frames;
      if (value == 0.0) value = 0.5 / real'(frames);
      bler.push_back(value);
    end
    if (bler.size() == 0) return 1'b0;
    for (int i = 0; i + 1 < bler.size(); i++)
      if (bler[i] >= TARGET_BLER && bler[i+1] < TARGET_BLER) crossing = i;
    if (crossing < 0) begin
      if (bler[0] >= TARGET_BLER) return 1'b0;
      below = 1'b1;
      esn0  = points[0].esn0;
      return 1'b1;
    end
    esn0 = points[crossing].esn0 + (points[crossing+1].esn0 - points[crossing].esn0) *
        ($log10(bler[crossing]) - $log10(TARGET_BLER)) /
        ($log10(bler[crossing]) - $log10(bler[crossing+1]));
    return 1'b1;
  endfunction

  task automatic bler_awgn();
    umt_bler_point points[$];
    int unsigned total = 0;

    if (merge_file != "") begin
      merge_bler();
      return;
    end
    if (umt_case_reader::compiled_build() != "large") begin
      fail("the BLER frames are written for the large build");
      return;
    end
    if (frames_dir == "") begin
      fail("no frame directory, give +UMT_FRAMES");
      return;
    end
    load_reference(points);
    if (points.size() == 0) fail($sformatf("no BLER summary in %s", cases_dir));
    if (failed) return;
    begin
      int unsigned slots = 0;
      foreach (points[i]) begin
        int unsigned frames = (points[i].ref_frames < frame_limit) ? points[i].ref_frames : frame_limit;
        int unsigned point_slots = (frames * points[i].al + umt_pkg::BANK_CCES - 1) / umt_pkg::BANK_CCES;
        if (short_run) point_slots = 1;
        slots += (point_slots + shards - 1) / shards + 3;
      end
      if (!watchdog_allows(slots)) return;
    end

    bring_up();
    foreach (points[i]) begin
      umt_slot_txn slots[$];
      umt_pkg::rec_t records[$];
      load_frames(points[i], slots);
      if (failed) return;
      execute(slots, records);
      score_point(points[i], slots, records);
      total += points[i].frames;
      $display("bler: AL %0d Es/N0 %0g dB: %0d of %0d frames in error (reference %0d of %0d)",
               points[i].al, points[i].esn0, points[i].errors, points[i].frames,
               points[i].ref_errors, points[i].ref_frames);
      if (!model_only && env.errors() != 0) begin
        fail(env.first_error());
        return;
      end
    end

    if (sharded()) begin
      foreach (points[i]) begin
        $display("ACC bler point %0d %0d %0g %0d %0d %0d %0d %0d %0d", points[i].al,
                 points[i].dci_size, points[i].esn0, points[i].frames, points[i].errors,
                 points[i].wrong_payload, points[i].aborted, points[i].ref_frames,
                 points[i].ref_errors);
        if (points[i].wrong_payload != 0 || points[i].aborted != 0)
          fail($sformatf("AL %0d Es/N0 %0g dB: %0d wrong payloads, %0d aborted decodes",
                         points[i].al, points[i].esn0, points[i].wrong_payload, points[i].aborted));
      end
      note = $sformatf("shard %0d of %0d, %0d frames, judged by the merge", shard, shards, total);
      return;
    end
    judge_bler(points);
  endtask

  // the shards' frame and error counts summed per point
  function void merge_bler();
    umt_bler_point points[$];
    int file = $fopen(merge_file, "r");
    if (file == 0) begin
      fail($sformatf("cannot open the shard results %s", merge_file));
      return;
    end
    while ($feof(file) == 0) begin
      string text;
      int unsigned field[8];
      real esn0;
      umt_bler_point point;
      // set on every line, because Verilator 5.052 keeps a loop-local handle from the
      // previous pass, which summed every shard line into the first point
      point = null;
      if ($fgets(text, file) == 0) break;
      if ($sscanf(text, "ACC bler point %d %d %f %d %d %d %d %d %d", field[0], field[1], esn0,
                  field[2], field[3], field[4], field[5], field[6], field[7]) != 9) begin
        fail($sformatf("%s: unparsed line '%s'", merge_file, text));
        continue;
      end
      foreach (points[i])
        if (points[i].al == field[0] && points[i].esn0 == esn0) point = points[i];
      if (point == null) begin
        point = new();
        point.al = field[0];
        point.dci_size = field[1];
        point.esn0 = esn0;
        point.ref_frames = field[6];
        point.ref_errors = field[7];
        points.push_back(point);
      end
      if (point.dci_size != field[1] || point.ref_frames != field[6] || point.ref_errors != field[7])
        fail($sformatf("%s: shards disagree on the point of AL %0d at %0g dB", merge_file, field[0],
                       esn0));
      point.frames += field[2];
      point.errors += field[3];
      point.wrong_payload += field[4];
      point.aborted += field[5];
    end
    $fclose(file);
    if (points.size() == 0) begin
      fail($sformatf("%s holds no point", merge_file));
      return;
    end
    points.sort(p) with ({p.al, 16'(int'(p.esn0 * 2.0 + 100.0))});
    $display("bler: merged %0d shards", shards);
    judge_bler(points);
  endfunction

  function void judge_bler(umt_bler_point points[$]);
    int unsigned levels[$];
    int unsigned total = 0;
    bit full = !model_only && only_esn0 == "" && !short_run;
    foreach (points[i]) begin
      if (!(points[i].al inside {levels})) levels.push_back(points[i].al);
      if (points[i].frames < BLER_FRAMES || points[i].frames != points[i].ref_frames) full = 1'b0;
      total += points[i].frames;
    end
    levels.sort();

    foreach (levels[l]) begin
      umt_bler_point level[$];
      real dut_point;
      real ref_point;
      bit dut_below;
      bit ref_below;
      bit dut_found;
      bit ref_found;
      string bound;
      foreach (points[i]) if (points[i].al == levels[l]) level.push_back(points[i]);
      $display("bler: AL %0d, A = %0d", levels[l], level[0].dci_size);
      $display("bler:   Es/N0 dB  frames  errors   BLER     reference BLER");
      foreach (level[i])
        $display("bler:   %8.1f  %6d  %6d   %.5f  %.5f", level[i].esn0, level[i].frames,
                 level[i].errors, level[i].bler(), level[i].ref_bler());
      foreach (level[i])
        if (level[i].wrong_payload != 0 || level[i].aborted != 0)
          fail($sformatf("AL %0d Es/N0 %0g dB: %0d wrong payloads, %0d aborted decodes", levels[l],
                         level[i].esn0, level[i].wrong_payload, level[i].aborted));
      if (short_run) continue;
      dut_found = target_point(level, 1'b0, dut_point, dut_below);
      ref_found = target_point(level, 1'b1, ref_point, ref_below);
      if (!ref_found || ref_below) begin
        fail($sformatf("AL %0d: the reference does not cross %.0f%% BLER inside the points",
                       levels[l], 100 * TARGET_BLER));
        continue;
      end
      if (!dut_found) begin
        fail($sformatf("AL %0d: BLER stays at or above %.0f%% up to %0g dB", levels[l],
                       100 * TARGET_BLER, level[level.size()-1].esn0));
        continue;
      end
      bound = dut_below ? "or below " : "";
      $display("bler:   1%% BLER at %s%.2f dB, reference %.2f dB, loss %.2f dB (limit %.2f)",
               bound, dut_point, ref_point, dut_point - ref_point,
               MAX_LOSS_DB);
      if (dut_point - ref_point > MAX_LOSS_DB)
        fail($sformatf("AL %0d: 1%% BLER at %.2f dB, %.2f dB above the reference", levels[l],
                       dut_point, dut_point - ref_point));
    end
    if (short_run)
      note = $sformatf("short run of %0d frames at one point per level, not the specification's count",
                       total);
    else if (!full)
      note_shortened($sformatf("%0d frames in all", total));
  endfunction
endclass

`endif
