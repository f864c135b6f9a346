`ifndef UMT_PBCH_TESTS_SVH
`define UMT_PBCH_TESTS_SVH

typedef class umt_tests;

// PBCH decodes at top level
class umt_pbch_tests;
  umt_tests tests;
  umt_env env;
  bit failed;
  string reason;
  string note;
  bit accuracy_test;

  // a PBCH at 6 dB decodes every time; case slots hold a few decodes and run on short slots
  localparam real CLEAN_ESN0 = 6.0;
  localparam int unsigned CASE_SLOT_CYCLES = 30000;
  localparam int unsigned MAX_N_ID = 1007;
  localparam int unsigned DEADLINE_ROUNDS = 3;
  localparam int unsigned MIN_DEADLINE_GAP = 40;

  // a PBCH decode stays in its decode stage for about 600 cycles, so a tick at most 64
  // cycles after its start always finds it there
  localparam int unsigned AIM_WINDOW = 64;
  localparam int unsigned MAX_AIM_SKIP = 2;
  localparam longint unsigned DRAIN_CYCLES = 4 * 71875;
  localparam int unsigned FULL_SLOT_CYCLES = 71875;

  // noise runs
  localparam int unsigned NOISE_DECODES = 2000;
  localparam int unsigned NOISE_KINDS = 6;
  localparam string NOISE_KIND[NOISE_KINDS] = '{"gauss", "zero", "saturated", "plus", "minus", "min"};
  localparam string NOISE_INPUT[NOISE_KINDS] = '{
      "gaussian", "all zero", "saturated, random sign", "all +127", "all -127", "all -128"
  };

  // bler runs
  localparam int unsigned BLER_FRAMES = 2000;
  localparam real TARGET_BLER = 0.01;
  localparam real MAX_LOSS_DB = 0.25;

  // slots and handles that forked processes use live in the class, because Verilator 5.052
  // destroyed local queues of slot handles that a forked process had used
  umt_slot_txn plan[$];
  umt_slot_txn stale[$];
  umt_slot_txn runner_slots[$];
  bit runner_done;

  function new(umt_tests owner);
    tests = owner;
    env = owner.env;
  endfunction

  static task automatic dispatch(umt_tests owner, output bit known, output bit failed_o,
                                 output string reason_o);
    umt_pbch_tests pbch = new(owner);
    pbch.run(owner.name, known, failed_o, reason_o);
    if (pbch.note != "") owner.result_note = pbch.note;
    if (pbch.accuracy_test) owner.accuracy_test = 1'b1;
  endtask

  local function void fail(string text);
    if (!failed) reason = text;
    failed = 1'b1;
    $display("error: pbch: %s", text);
  endfunction

  task automatic run(input string name, output bit known, output bit failed_o,
                     output string reason_o);
    known = 1'b1;
    failed = 1'b0;
    reason = "";
    accuracy_test = 1'b0;
    case (name)
      "pbch_basic": pbch_basic();
      "pbch_two_ssb": pbch_two_ssb();
      "pbch_hypotheses": pbch_hypotheses();
      "pbch_mixed": pbch_mixed();
      "pbch_errors": pbch_errors();
      "pbch_deadline": pbch_deadline();
      "pbch_noise": if (accuracy_start(name)) pbch_noise();
      "bler_pbch": if (accuracy_start(name)) bler_pbch();
      default: known = 1'b0;
    endcase
    failed_o = failed;
    reason_o = reason;
  endtask

  // Accuracy runs are marked for the verdict of umt_tests, and they are refused in shards
  // and without the block because they have neither form.
  local function bit accuracy_start(string name);
    int unsigned shards;
    accuracy_test = 1'b1;
    if ($value$plusargs("UMT_SHARDS=%d", shards) && shards > 1)
      fail($sformatf("%s takes no shards (+UMT_SHARDS=%0d)", name, shards));
    else if ($test$plusargs("UMT_MODEL_ONLY")) fail($sformatf("%s has no model-only form", name));
    return !failed;
  endfunction

  // tables and blocks

  // the mapping fields of a PBCH cell are ignored, so they are drawn at random
  static function umt_pkg::coreset_t pbch_coreset(int unsigned base16, int unsigned num_cce);
    umt_pkg::coreset_t cs = '0;
    cs.base16 = 4'(base16);
    cs.num_cce = umt_pkg::CCE_CNT_W'(num_cce);
    cs.duration = 2'($urandom_range(3, 0));
    cs.interleaved = 1'($urandom);
    cs.bundle_size = 3'($urandom);
    cs.il_size = 3'($urandom);
    cs.shift_index = 9'($urandom_range(274, 0));
    cs.pbch = 1'b1;
    return cs;
  endfunction

  static function umt_pkg::coreset_t pdcch_coreset(int unsigned base16, int unsigned num_cce);
    umt_pkg::coreset_t cs = '0;
    cs.base16 = 4'(base16);
    cs.num_cce = umt_pkg::CCE_CNT_W'(num_cce);
    cs.duration = 2'd1;
    cs.bundle_size = 3'd6;
    cs.il_size = 3'd2;
    return cs;
  endfunction

  // RNTI_SET, the sizes and TWO_SIZES are ignored for PBCH, so they are drawn at random
  static function umt_pkg::desc_t pbch_desc(int unsigned cell_index, logic [30:0] n_id,
                                            logic [umt_pkg::V_MASK_W-1:0] v_mask,
                                            int unsigned first, int unsigned count);
    umt_pkg::desc_t desc = '0;
    desc.valid = 1'b1;
    desc.pbch = 1'b1;
    desc.cell_id = umt_pkg::CELL_W'(cell_index);
    desc.cinit = n_id;
    desc.v_mask = v_mask;
    desc.cand_first = umt_pkg::CAND_W'(first);
    desc.cand_count = umt_pkg::CAND_CNT_W'(count);
    desc.rnti_set = umt_pkg::RNTI_SET_W'($urandom);
    desc.two_sizes = 1'($urandom);
    desc.dci_size0 = umt_pkg::A_W'($urandom);
    desc.dci_size1 = umt_pkg::A_W'($urandom);
    return desc;
  endfunction

  static function umt_pkg::desc_t pdcch_desc(int unsigned cell_index, int unsigned size0,
                                             int unsigned size1, logic [30:0] cinit,
                                             int unsigned first, int unsigned count);
    umt_pkg::desc_t desc = '0;
    desc.valid = 1'b1;
    desc.cell_id = umt_pkg::CELL_W'(cell_index);
    desc.two_sizes = size1 != 0;
    desc.dci_size0 = umt_pkg::A_W'(size0);
    desc.dci_size1 = umt_pkg::A_W'(size1);
    desc.cinit = cinit;
    desc.cand_first = umt_pkg::CAND_W'(first);
    desc.cand_count = umt_pkg::CAND_CNT_W'(count);
    return desc;
  endfunction

  static function umt_pkg::cand_t pbch_cand(int unsigned first_cce);
    umt_pkg::cand_t cand;
    cand.first_cce = umt_pkg::CCE_W'(first_cce);
    cand.al = umt_pkg::al_e'($urandom_range(7, 0));
    return cand;
  endfunction

  static function umt_pbch_tx new_pbch(int unsigned cell_index, int unsigned first_cce,
                                       logic [30:0] n_id, int unsigned v);
    umt_pbch_tx tx = new();
    tx.cell_id = cell_index;
    tx.first_cce = first_cce;
    tx.n_id = n_id;
    tx.v = v;
    tx.ref_ok = 1'b1;
    repeat (umt_pkg::PBCH_A) tx.payload.push_back(1'($urandom));
    return tx;
  endfunction

  static function logic [30:0] random_n_id();
    return 31'($urandom_range(MAX_N_ID, 0));
  endfunction

  // sixteen distinct valid RNTIs, every one in set 0
  static function void random_pool(umt_slot_txn txn);
    logic [15:0] used[$];
    foreach (txn.pool[r]) begin
      logic [15:0] value;
      do value = 16'($urandom_range(16'hFFEF, 1)); while (value inside {used});
      used.push_back(value);
      txn.pool[r].valid = 1'b1;
      txn.pool[r].value = value;
    end
    txn.rnti_set[0] = '1;
  endfunction

  // noise over the block and the given PBCHs of the cell on it
  static function void pbch_block(int unsigned cell_index, int unsigned num_cce, real esn0,
                                  umt_pbch_tx sent[$], ref byte values[$]);
    real n0 = umt_encoder::esn0_to_n0(esn0);
    values.delete();
    repeat (num_cce * umt_pkg::LLRS_PER_CCE) values.push_back(umt_encoder::channel_llr(0, n0));
    foreach (sent[t])
      if (sent[t].cell_id == cell_index && sent[t].first_cce + umt_pkg::PBCH_CCES <= num_cce)
        umt_encoder::place_pbch(sent[t], n0, values);
  endfunction

  // a PDCCH cell of noise with the given DCIs on it
  static function void pdcch_block(umt_slot_txn txn, int unsigned cell_index, real esn0,
                                   ref byte values[$]);
    real n0 = umt_encoder::esn0_to_n0(esn0);
    values.delete();
    repeat (int'(txn.coreset[cell_index].num_cce) * umt_pkg::LLRS_PER_CCE)
      values.push_back(umt_encoder::channel_llr(0, n0));
    foreach (txn.tx[t]) begin
      if (txn.tx[t].cell_id != cell_index) continue;
      umt_gap2_tests::place_dci(txn.coreset[cell_index], txn.tx[t], esn0, values);
    end
  endfunction

  function void cell_llrs(umt_slot_txn txn, int unsigned cell_index, real esn0);
    byte values[$];
    if (txn.coreset[cell_index].pbch)
      pbch_block(cell_index, txn.coreset[cell_index].num_cce, esn0, txn.pbch_tx, values);
    else pdcch_block(txn, cell_index, esn0, values);
    txn.set_cell_llrs(cell_index, values);
  endfunction

  // records

  static function int lowest_desc(logic [umt_pkg::DESC_MASK_W-1:0] mask);
    for (int d = 0; d < umt_pkg::DESC_MASK_W; d++) if (mask[d]) return d;
    return -1;
  endfunction

  static function umt_pkg::rec_hdr_t header(umt_pkg::rec_t rec);
    return rec[$bits(umt_pkg::rec_hdr_t)-1:0];
  endfunction

  function bit slot_records(umt_slot_txn txn, ref umt_pkg::rec_t records[$]);
    records.delete();
    if (!env.scoreboard.kept.exists(txn.slot)) begin
      fail($sformatf("%s: slot %0d has no records", txn.name, txn.slot));
      return 1'b0;
    end
    records = env.scoreboard.kept[txn.slot];
    return 1'b1;
  endfunction

  // the PBCH record of (FIRST_CCE, N_ID, v), or a failure
  function bit find_pbch(umt_slot_txn txn, umt_pkg::rec_t records[$], int unsigned first_cce,
                         logic [30:0] n_id, int unsigned v, output umt_pkg::rec_pbch_t found);
    int unsigned seen = 0;
    found = '0;
    foreach (records[i]) begin
      umt_pkg::rec_pbch_t pbch = umt_pkg::rec_pbch_t'(records[i]);
      if (pbch.hdr.rec_type != umt_pkg::REC_PBCH || int'(pbch.cand.first_cce) != first_cce ||
          pbch.n_id != n_id || int'(pbch.v) != v)
        continue;
      found = pbch;
      seen++;
    end
    if (seen != 1) fail($sformatf("%s: %0d PBCH records of CCE %0d, N_ID %0d, v %0d", txn.name, seen,
                                  first_cce, n_id, v));
    return seen == 1;
  endfunction

  function void expect_result(umt_slot_txn txn, umt_pkg::rec_t records[$], int unsigned first_cce,
                              logic [30:0] n_id, int unsigned v, umt_pkg::pbch_result_e result);
    umt_pkg::rec_pbch_t pbch;
    if (!find_pbch(txn, records, first_cce, n_id, v, pbch)) return;
    if (pbch.result != result)
      fail($sformatf("%s: %s, expected result %0d", txn.name, umt_scoreboard::describe(pbch), result));
  endfunction

  function umt_pkg::rec_slot_end_t slot_end_of(umt_pkg::rec_t records[$]);
    return umt_pkg::rec_slot_end_t'(records[records.size()-1]);
  endfunction

  function void expect_counts(umt_slot_txn txn, umt_pkg::rec_t records[$], int unsigned pairs,
                              int unsigned decodes, int unsigned merged, int unsigned pbchs,
                              int unsigned skips);
    umt_pkg::rec_slot_end_t slot_end = slot_end_of(records);
    if (int'(slot_end.pairs) != pairs || int'(slot_end.decodes) != decodes ||
        int'(slot_end.merged) != merged || int'(slot_end.pbchs) != pbchs ||
        int'(slot_end.skips) != skips)
      fail($sformatf("%s: %s, the tables give pairs %0d decodes %0d merged %0d pbch %0d skips %0d",
                     txn.name, umt_scoreboard::describe(records[records.size()-1]), pairs, decodes,
                     merged, pbchs, skips));
  endfunction

  // every PBCH that the testbench sent decodes, and every one that the reference decoded
  function void check_reference(string what);
    if (env.scoreboard.pbch_reference_missed != 0)
      fail($sformatf("%s: %0d of the %0d PBCHs sent clean or decoded by the reference were not decoded",
                     what, env.scoreboard.pbch_reference_missed, env.scoreboard.pbch_reference_ok));
  endfunction

  // counts since the given snapshot, because earlier parts of a test miss PBCHs on purpose
  function void check_sent(string what, int unsigned total_before, int unsigned found_before,
                           int unsigned missed_before);
    int unsigned sent = env.scoreboard.pbch_total - total_before;
    int unsigned found = env.scoreboard.pbch_found - found_before;
    if (env.scoreboard.pbch_reference_missed != missed_before || found != sent)
      fail($sformatf("%s: %0d of %0d PBCHs sent were decoded", what, found, sent));
  endfunction

  // running

  // the model alone must decode every PBCH that the slots send clean, so a fault of the
  // transmitter or of the model shows before the block runs
  function void model_decodes_sent(umt_slot_txn slots[$]);
    umt_model model = new();
    foreach (slots[s]) begin
      umt_model_slot outcome;
      bit applied = slots[s].tables_applied;
      slots[s].tables_applied = 1'b1;
      slots[s].screen = env.seq.screen;
      outcome = model.predict(slots[s]);
      slots[s].tables_applied = applied;
      foreach (slots[s].pbch_tx[t]) begin
        umt_pbch_tx tx = slots[s].pbch_tx[t];
        logic [umt_pkg::PBCH_A-1:0] payload = '0;
        bit decoded = 1'b0;
        if (!tx.ref_ok) continue;
        foreach (tx.payload[b]) payload[b] = tx.payload[b];
        foreach (outcome.decodes[k])
          foreach (outcome.decodes[k].records[j]) begin
            umt_pkg::rec_pbch_t pbch = umt_pkg::rec_pbch_t'(outcome.decodes[k].records[j]);
            if (pbch.hdr.rec_type == umt_pkg::REC_PBCH && pbch.result == umt_pkg::PBCH_DECODED &&
                int'(pbch.cand.cell_id) == tx.cell_id && int'(pbch.cand.first_cce) == tx.first_cce &&
                pbch.n_id == tx.n_id && int'(pbch.v) == tx.v && pbch.payload == payload)
              decoded = 1'b1;
          end
        if (!decoded) fail($sformatf("%s: the model does not decode %s", slots[s].name, tx.convert2string()));
      end
    end
  endfunction

  task automatic run_case_slots(umt_slot_txn slots[$], bit backpressure,
                                int unsigned slot_cycles = CASE_SLOT_CYCLES);
    model_decodes_sent(slots);
    if (failed) return;
    tests.randomize_traffic(backpressure);
    env.seq.slot_cycles = slot_cycles;
    env.scoreboard.keep_records = 1'b1;
    tests.bring_up();
    tests.run_slots(slots);
    if (env.scoreboard.pending() != 0) fail($sformatf("%0d slots never closed", env.scoreboard.pending()));
  endtask

  // pbch_basic: every v on its own PBCH, one slot per N_ID

  function umt_slot_txn basic_slot(logic [30:0] n_id);
    umt_slot_txn txn = new();
    int unsigned cell_index = $urandom_range(umt_pkg::NUM_CELLS - 1, 0);
    txn.name = $sformatf("pbch_basic_%0d", n_id);
    random_pool(txn);
    txn.coreset[cell_index] = pbch_coreset($urandom_range(12, 0), 8 * umt_pkg::PBCH_CCES);
    for (int unsigned v = 0; v < umt_pkg::NUM_V; v++) begin
      txn.pbch_tx.push_back(new_pbch(cell_index, umt_pkg::PBCH_CCES * v, n_id, v));
      txn.desc[v] = pbch_desc(cell_index, n_id, umt_pkg::V_MASK_W'(1 << v), v, 1);
      txn.cand[v] = pbch_cand(umt_pkg::PBCH_CCES * v);
    end
    cell_llrs(txn, cell_index, CLEAN_ESN0);
    return txn;
  endfunction

  // an all-zero PBCH cell passes CRC-24C, which has no leading ones, so only the screen
  // keeps it from a decoded record
  function umt_slot_txn zero_slot(logic [30:0] n_id);
    umt_slot_txn txn = new();
    int unsigned cell_index = $urandom_range(umt_pkg::NUM_CELLS - 1, 0);
    byte values[$];
    txn.name = "pbch_basic_zero";
    random_pool(txn);
    txn.coreset[cell_index] = pbch_coreset($urandom_range(12, 0), umt_pkg::PBCH_CCES);
    txn.desc[0] = pbch_desc(cell_index, n_id, '1, 0, 1);
    txn.cand[0] = pbch_cand(0);
    repeat (umt_pkg::PBCH_E) values.push_back(8'sd0);
    txn.set_cell_llrs(cell_index, values);
    return txn;
  endfunction

  task automatic pbch_basic();
    logic [30:0] ids[3];
    int unsigned screened = 0;
    ids[0] = 0;
    ids[1] = 31'(MAX_N_ID);
    ids[2] = 31'($urandom_range(MAX_N_ID - 1, 1));
    plan.delete();
    foreach (ids[n]) plan.push_back(basic_slot(ids[n]));
    plan.push_back(zero_slot(ids[2]));
    tests.load_cases('{"pbch_basic"}, plan);
    if (tests.failed) return;
    run_case_slots(plan, 1'b1);
    if (failed) return;
    for (int s = 0; s < 3; s++) begin
      umt_pkg::rec_t records[$];
      if (!slot_records(plan[s], records)) continue;
      foreach (plan[s].pbch_tx[t])
        expect_result(plan[s], records, plan[s].pbch_tx[t].first_cce, plan[s].pbch_tx[t].n_id,
                      plan[s].pbch_tx[t].v, umt_pkg::PBCH_DECODED);
      expect_counts(plan[s], records, umt_pkg::NUM_V, umt_pkg::NUM_V, 0, umt_pkg::NUM_V, 0);
    end
    begin
      umt_pkg::rec_t records[$];
      if (slot_records(plan[3], records)) begin
        foreach (records[i]) begin
          umt_pkg::rec_pbch_t pbch = umt_pkg::rec_pbch_t'(records[i]);
          if (pbch.hdr.rec_type != umt_pkg::REC_PBCH) continue;
          if (pbch.result == umt_pkg::PBCH_DECODED)
            fail($sformatf("%s: a decoded PBCH from all-zero input: %s", plan[3].name,
                           umt_scoreboard::describe(records[i])));
          if (pbch.result == umt_pkg::PBCH_SCREENED_OUT) screened++;
        end
      end
    end
    check_reference("pbch_basic");
    note = $sformatf("N_ID %0d, %0d and %0d, v 0 to 7, and the generator's cases: %0d of %0d PBCHs decoded with their payloads; all-zero cell: %0d of 8 hypotheses screened out",
                     ids[0], ids[1], ids[2], env.scoreboard.pbch_found, env.scoreboard.pbch_total,
                     screened);
  endtask

  // pbch_two_ssb: two SSBs of one cell in one block, and a second block over the first

  int unsigned ssb_cell;
  int unsigned ssb_first_v;
  logic [30:0] ssb_n_id;

  function void ssb_tables(umt_slot_txn txn);
    int unsigned a = ssb_first_v;
    int unsigned b = ssb_first_v + 1;
    random_pool(txn);
    txn.coreset[ssb_cell] = pbch_coreset($urandom_range(15, 0), 2 * umt_pkg::PBCH_CCES);
    txn.desc[0] = pbch_desc(ssb_cell, ssb_n_id, umt_pkg::V_MASK_W'((1 << a) | (1 << b)), 0, 2);
    txn.cand[0] = pbch_cand(0);
    txn.cand[1] = pbch_cand(umt_pkg::PBCH_CCES);
    txn.desc[1] = pbch_desc(ssb_cell, ssb_n_id, umt_pkg::V_MASK_W'(1 << b), 2, 1);
    txn.cand[2] = pbch_cand(umt_pkg::PBCH_CCES);
  endfunction

  // kind 0: both SSBs in one block; kind 1: a second block of the first SSB only; kind 2: a
  // second block of both
  function umt_slot_txn ssb_slot(int unsigned kind);
    umt_slot_txn txn = new();
    umt_slot_txn old = new();
    umt_pbch_tx sent[$];
    byte first[$];
    byte second[$];
    txn.name = $sformatf("pbch_two_ssb_%0d", kind);
    ssb_tables(txn);
    txn.pbch_tx.push_back(new_pbch(ssb_cell, 0, ssb_n_id, ssb_first_v));
    txn.pbch_tx.push_back(new_pbch(ssb_cell, umt_pkg::PBCH_CCES, ssb_n_id, ssb_first_v + 1));
    if (kind == 0) begin
      cell_llrs(txn, ssb_cell, CLEAN_ESN0);
      stale.push_back(old);
      return txn;
    end

    // the first block carries other payloads; what it keeps past the second block is sent
    old.pbch_tx.push_back(new_pbch(ssb_cell, 0, ssb_n_id, ssb_first_v));
    old.pbch_tx.push_back(new_pbch(ssb_cell, umt_pkg::PBCH_CCES, ssb_n_id, ssb_first_v + 1));
    pbch_block(ssb_cell, 2 * umt_pkg::PBCH_CCES, CLEAN_ESN0, old.pbch_tx, first);
    if (kind == 1) begin
      sent.push_back(txn.pbch_tx[0]);
      pbch_block(ssb_cell, umt_pkg::PBCH_CCES, CLEAN_ESN0, sent, second);
      txn.pbch_tx[1] = old.pbch_tx[1];
      void'(old.pbch_tx.pop_back());
    end else begin
      pbch_block(ssb_cell, 2 * umt_pkg::PBCH_CCES, CLEAN_ESN0, txn.pbch_tx, second);
    end
    txn.set_cell_blocks(ssb_cell, first, second);
    stale.push_back(old);
    return txn;
  endfunction

  // the generator's first case alone, then its second block over the first in one slot
  function void generator_two_ssb();
    umt_slot_txn cases[$];
    umt_slot_txn both;
    umt_pbch_tx sent[$];
    tests.load_cases('{"pbch_two_ssb"}, cases);
    if (tests.failed) begin
      fail(tests.reason);
      return;
    end
    if (cases.size() != 2) begin
      fail($sformatf("%0d pbch_two_ssb cases, expected the first and the overwriting one", cases.size()));
      return;
    end
    plan.push_back(cases[0]);
    both = cases[1];
    sent = both.pbch_tx;
    foreach (both.cell_streamed[c])
      if (both.cell_streamed[c] && cases[0].cell_streamed[c])
        both.set_cell_blocks(c, cases[0].stream_llr[c], cases[1].stream_llr[c]);
    both.pbch_tx = sent;
    both.name = {cases[1].name, "_over_first"};
    plan.push_back(both);
  endfunction

  task automatic pbch_two_ssb();
    ssb_cell = $urandom_range(umt_pkg::NUM_CELLS - 1, 0);
    ssb_first_v = 2 * $urandom_range(3, 0);
    ssb_n_id = random_n_id();
    plan.delete();
    stale.delete();
    for (int unsigned kind = 0; kind < 3; kind++) plan.push_back(ssb_slot(kind));
    generator_two_ssb();
    if (failed) return;
    run_case_slots(plan, 1'b1);
    if (failed) return;
    for (int s = 0; s < 3; s++) begin
      umt_pkg::rec_t records[$];
      int unsigned a = ssb_first_v;
      int unsigned b = ssb_first_v + 1;
      if (!slot_records(plan[s], records)) continue;
      expect_result(plan[s], records, 0, ssb_n_id, a, umt_pkg::PBCH_DECODED);
      expect_result(plan[s], records, umt_pkg::PBCH_CCES, ssb_n_id, b, umt_pkg::PBCH_DECODED);
      expect_result(plan[s], records, 0, ssb_n_id, b, umt_pkg::PBCH_CRC_FAILED);
      expect_result(plan[s], records, umt_pkg::PBCH_CCES, ssb_n_id, a, umt_pkg::PBCH_CRC_FAILED);
      expect_counts(plan[s], records, 5, 4, 1, 4, 0);

      // no decoded payload of an overwritten PBCH
      foreach (records[i]) begin
        umt_pkg::rec_pbch_t pbch = umt_pkg::rec_pbch_t'(records[i]);
        if (pbch.hdr.rec_type != umt_pkg::REC_PBCH || pbch.result != umt_pkg::PBCH_DECODED) continue;
        foreach (stale[s].pbch_tx[t]) begin
          logic [umt_pkg::PBCH_A-1:0] payload = '0;
          foreach (stale[s].pbch_tx[t].payload[k]) payload[k] = stale[s].pbch_tx[t].payload[k];
          if (int'(pbch.cand.first_cce) == stale[s].pbch_tx[t].first_cce && pbch.payload == payload)
            fail($sformatf("%s: the overwritten block decoded: %s", plan[s].name,
                           umt_scoreboard::describe(records[i])));
        end
      end
    end
    check_reference("pbch_two_ssb");
    note = $sformatf("SSBs with v %0d and %0d on cell %0d, N_ID %0d, one block, a shorter second block and a full one",
                     ssb_first_v, ssb_first_v + 1, ssb_cell, ssb_n_id);
  endtask

  // pbch_hypotheses: every v asked for one PBCH, then hypotheses shared by descriptors

  function umt_slot_txn all_hypotheses_slot(int unsigned cell_index, logic [30:0] n_id, int unsigned v);
    umt_slot_txn txn = new();
    txn.name = "pbch_hypotheses_all";
    random_pool(txn);
    txn.coreset[cell_index] = pbch_coreset($urandom_range(14, 0), 2 * umt_pkg::PBCH_CCES);
    txn.pbch_tx.push_back(new_pbch(cell_index, umt_pkg::PBCH_CCES, n_id, v));
    txn.desc[0] = pbch_desc(cell_index, n_id, '1, 0, 1);
    txn.cand[0] = pbch_cand(umt_pkg::PBCH_CCES);
    cell_llrs(txn, cell_index, CLEAN_ESN0);
    return txn;
  endfunction

  // descriptors 0 and 1 share some hypotheses of one N_ID, descriptor 2 asks for others of
  // another N_ID on the same PBCH, and descriptor 3 repeats one of 0 through its own entry
  logic [umt_pkg::V_MASK_W-1:0] share_mask[4];
  logic [30:0] share_id[4];

  function umt_slot_txn shared_slot(int unsigned cell_index, logic [30:0] n_id, int unsigned v);
    umt_slot_txn txn = new();
    logic [umt_pkg::V_MASK_W-1:0] first_half;
    logic [30:0] other_id;
    do other_id = random_n_id(); while (other_id == n_id);
    txn.name = "pbch_hypotheses_shared";
    random_pool(txn);
    txn.coreset[cell_index] = pbch_coreset($urandom_range(14, 0), 2 * umt_pkg::PBCH_CCES);
    txn.pbch_tx.push_back(new_pbch(cell_index, 0, n_id, v));

    // at most eight classes in the cell: the first N_ID keeps to the v of first_half
    do first_half = umt_pkg::V_MASK_W'($urandom); while (!first_half[v] || first_half == '1 ||
                                                      $countones(first_half) < 2);
    do share_mask[0] = first_half & umt_pkg::V_MASK_W'($urandom); while (share_mask[0] == 0);
    do share_mask[1] = first_half & umt_pkg::V_MASK_W'($urandom);
    while (share_mask[1] == 0 || (share_mask[0] & share_mask[1]) == 0);
    share_mask[0][v] = 1'b1;
    do share_mask[2] = ~first_half & umt_pkg::V_MASK_W'($urandom); while (share_mask[2] == 0);
    share_mask[3] = share_mask[0] & ~(share_mask[0] - 1);
    share_id = '{n_id, n_id, other_id, n_id};
    foreach (share_mask[d]) txn.desc[d] = pbch_desc(cell_index, share_id[d], share_mask[d], d, 1);
    for (int d = 0; d < 4; d++) txn.cand[d] = pbch_cand(0);
    cell_llrs(txn, cell_index, CLEAN_ESN0);
    return txn;
  endfunction

  task automatic pbch_hypotheses();
    int unsigned cell_index = $urandom_range(umt_pkg::NUM_CELLS - 1, 0);
    logic [30:0] n_id = random_n_id();
    int unsigned v = $urandom_range(umt_pkg::NUM_V - 1, 0);
    umt_pkg::rec_t records[$];
    bit keys[string];
    int unsigned pairs = 0;
    plan.delete();
    plan.push_back(all_hypotheses_slot(cell_index, n_id, v));
    plan.push_back(shared_slot(cell_index, n_id, v));
    tests.load_cases('{"pbch_hypotheses"}, plan);
    if (tests.failed) return;
    run_case_slots(plan, 1'b1);
    if (failed) return;

    // one right hypothesis and seven CRC failures
    if (slot_records(plan[0], records)) begin
      for (int unsigned w = 0; w < umt_pkg::NUM_V; w++)
        expect_result(plan[0], records, umt_pkg::PBCH_CCES, n_id, w,
                      (w == v) ? umt_pkg::PBCH_DECODED : umt_pkg::PBCH_CRC_FAILED);
      expect_counts(plan[0], records, umt_pkg::NUM_V, umt_pkg::NUM_V, 0, umt_pkg::NUM_V, 0);
    end

    // one decode per (N_ID, v), with every descriptor that asked for it in DESC_MASK
    if (slot_records(plan[1], records)) begin
      foreach (share_mask[d])
        for (int unsigned w = 0; w < umt_pkg::NUM_V; w++) begin
          if (!share_mask[d][w]) continue;
          keys[$sformatf("%0d/%0d", share_id[d], w)] = 1'b1;
          pairs++;
        end
      expect_counts(plan[1], records, pairs, keys.num(), pairs - keys.num(), keys.num(), 0);
      foreach (share_mask[d])
        for (int unsigned w = 0; w < umt_pkg::NUM_V; w++) begin
          umt_pkg::rec_pbch_t pbch;
          logic [umt_pkg::DESC_MASK_W-1:0] askers = '0;
          if (!share_mask[d][w] || !find_pbch(plan[1], records, 0, share_id[d], w, pbch)) continue;
          foreach (share_mask[e]) if (share_mask[e][w] && share_id[e] == share_id[d]) askers[e] = 1'b1;
          if (pbch.desc_mask != askers || int'(pbch.cand.desc) != lowest_desc(askers))
            fail($sformatf("%s: %s, descriptors asking %08h", plan[1].name,
                           umt_scoreboard::describe(pbch), askers));
        end
      expect_result(plan[1], records, 0, n_id, v, umt_pkg::PBCH_DECODED);
    end
    check_reference("pbch_hypotheses");
    note = $sformatf("v %0d of eight decoded; masks %02h %02h %02h %02h gave %0d decodes of %0d pairs",
                     v, share_mask[0], share_mask[1], share_mask[2], share_mask[3], keys.num(), pairs);
  endtask

  // pbch_mixed: random slots with PBCH cells and PDCCH descriptors with V_MASK bits

  localparam int unsigned MIXED_SLOTS = 6;

  function int unsigned predicted_pdcch_merges(umt_slot_txn txn);
    umt_model model = new();
    umt_model_slot outcome;
    bit applied = txn.tables_applied;
    txn.tables_applied = 1'b1;
    model.fill_bank(txn);
    outcome = model.enumerate(txn);
    txn.tables_applied = applied;
    return outcome.merged - outcome.merged_pbch;
  endfunction

  task automatic pbch_mixed();
    umt_rand_slot_builder builder = new();
    int unsigned clean = 0;
    int unsigned pbch_clean = 0;
    int unsigned pbch_descs = 0;
    int unsigned pdcch_masked = 0;
    int unsigned shared_slot = $urandom_range(MIXED_SLOTS - 1, 0);
    int unsigned pbch_slot = (shared_slot + $urandom_range(MIXED_SLOTS - 1, 1)) % MIXED_SLOTS;
    builder.pbch_percent = 50;
    builder.pdcch_v_mask = 1'b1;
    plan.delete();
    for (int i = 0; i < MIXED_SLOTS; i++) begin
      umt_slot_txn txn;
      builder.shared_pdcch = (i == shared_slot);
      builder.clean_pbch = (i == pbch_slot);
      txn = builder.build();
      if (builder.error != "") begin
        fail(builder.error);
        return;
      end
      $display("pbch_mixed: %s", builder.summary(txn));
      txn.print();
      if (builder.shared_pdcch && predicted_pdcch_merges(txn) == 0) begin
        fail($sformatf("%s: the model merges no PDCCH pair of the shared candidate", txn.name));
        return;
      end
      clean += builder.must_decode;
      pbch_clean += builder.pbch_must_decode;
      foreach (txn.desc[d]) begin
        if (!txn.desc[d].valid) continue;
        if (txn.desc[d].pbch) pbch_descs++;
        else if (txn.desc[d].v_mask != 0) pdcch_masked++;
      end
      plan.push_back(txn);
    end
    if (pbch_descs == 0 || pbch_clean == 0) begin
      fail($sformatf("the random slots hold %0d PBCH descriptors and %0d clean PBCHs", pbch_descs,
                     pbch_clean));
      return;
    end
    model_decodes_sent(plan);
    if (failed) return;
    env.seq.screen.dtx_enable = 1'($urandom);
    env.seq.ring_log2 = $urandom_range(8, 2);
    tests.run_random_slots(plan);
    if (tests.failed) return;
    if (env.scoreboard.tx_reference_missed != 0)
      fail($sformatf("%0d of %0d clean DCIs sent were not reported", env.scoreboard.tx_reference_missed,
                     clean));
    if (env.scoreboard.pbch_reference_missed != 0)
      fail($sformatf("%0d of %0d clean PBCHs sent were not decoded", env.scoreboard.pbch_reference_missed,
                     pbch_clean));
    if (env.scoreboard.pairs_merged == env.scoreboard.pbch_pairs_merged)
      fail("no PDCCH pair was merged in the random slots");
    note = $sformatf("%0d slots, %0d PBCH descriptors (%0d with a set of no valid RNTI), %0d PDCCH descriptors with V_MASK bits, %0d PDCCH and %0d PBCH merges, %0d of %0d PBCHs decoded",
                     MIXED_SLOTS, pbch_descs, builder.pbch_empty_sets, pdcch_masked,
                     env.scoreboard.pairs_merged - env.scoreboard.pbch_pairs_merged,
                     env.scoreboard.pbch_pairs_merged, env.scoreboard.pbch_found,
                     env.scoreboard.pbch_total);
  endtask

  // pbch_errors: every PBCH skip reason

  bit expect_reason[string];

  // a PDCCH cell and a PBCH cell that runs past the bank's end; CELL_MODE both ways, on a
  // cell past the build's cells, CCE_RANGE past the bank, ALIGN, and a V_MASK of 0
  function umt_slot_txn mode_slot();
    umt_slot_txn txn = new();
    logic [30:0] n_id = random_n_id();
    int unsigned v = $urandom_range(umt_pkg::NUM_V - 1, 0);
    logic [umt_pkg::V_MASK_W-1:0] mask = umt_pkg::V_MASK_W'($urandom) | umt_pkg::V_MASK_W'(1 << v);
    int unsigned outside = (umt_pkg::NUM_CELLS < 8) ? umt_pkg::NUM_CELLS + 1 : 7;
    byte values[$];
    txn.name = "pbch_errors_mode";
    random_pool(txn);
    txn.coreset[0] = pdcch_coreset(0, 16);
    txn.coreset[1] = pbch_coreset(15, 24);
    txn.pbch_tx.push_back(new_pbch(1, 8, n_id, v));
    txn.desc[0] = pbch_desc(0, n_id, mask, 0, 1);
    txn.cand[0] = pbch_cand(0);
    txn.desc[1] = pdcch_desc(1, 20, 0, n_id, 1, 1);
    txn.cand[1] = '{first_cce: 8'd0, al: umt_pkg::AL2};
    txn.desc[2] = pbch_desc(1, n_id, mask, 2, 3);
    txn.cand[2] = pbch_cand(8);
    txn.cand[3] = pbch_cand(16);
    txn.cand[4] = pbch_cand(4);
    txn.desc[3] = pbch_desc(1, n_id, '0, 2, 1);
    txn.desc[4] = pbch_desc(outside, n_id, umt_pkg::V_MASK_W'(1 << v), 5, 1);
    txn.cand[5] = pbch_cand(0);
    txn.desc[5] = pdcch_desc(0, 20, 0, n_id, 6, 1);
    txn.cand[6] = '{first_cce: 8'd8, al: umt_pkg::AL8};
    cell_llrs(txn, 0, CLEAN_ESN0);

    // the cell's first 16 CCEs fill the bank to its end
    pbch_block(1, 16, CLEAN_ESN0, txn.pbch_tx, values);
    txn.set_cell_llrs(1, values);
    expect_reason["CELL_MODE 1"] = 1'b1;
    expect_reason["CELL_MODE 0"] = 1'b1;
    expect_reason["CCE_RANGE 1"] = 1'b1;
    expect_reason["ALIGN 1"] = 1'b1;
    return txn;
  endfunction

  // a PBCH cell of seven CCEs, and one of 32 CCEs that receives 16; on the large build a
  // PBCH cell with no CCEs
  function umt_slot_txn range_slot();
    umt_slot_txn txn = new();
    logic [30:0] n_id = random_n_id();
    int unsigned v = $urandom_range(umt_pkg::NUM_V - 1, 0);
    byte values[$];
    txn.name = "pbch_errors_range";
    random_pool(txn);
    txn.coreset[0] = pbch_coreset(0, 7);
    txn.coreset[1] = pbch_coreset(1, 32);
    txn.pbch_tx.push_back(new_pbch(1, 8, n_id, v));
    txn.desc[0] = pbch_desc(0, n_id, umt_pkg::V_MASK_W'(1 << v), 0, 1);
    txn.cand[0] = pbch_cand(0);
    txn.desc[1] = pbch_desc(1, n_id, umt_pkg::V_MASK_W'(1 << v), 1, 3);
    txn.cand[1] = pbch_cand(8);
    txn.cand[2] = pbch_cand(16);
    txn.cand[3] = pbch_cand(24);
    if (umt_pkg::NUM_CELLS > 2) begin
      int unsigned empty_cell = 2;
      txn.coreset[empty_cell] = pbch_coreset(3, 0);
      txn.desc[2] = pbch_desc(empty_cell, n_id, umt_pkg::V_MASK_W'(1 << v), 0, 1);
    end
    pbch_block(0, 7, CLEAN_ESN0, txn.pbch_tx, values);
    txn.set_cell_llrs(0, values);
    pbch_block(1, 16, CLEAN_ESN0, txn.pbch_tx, values);
    txn.set_cell_llrs(1, values);
    expect_reason["CCE_MISSING 1"] = 1'b1;
    return txn;
  endfunction

  // nine (N_ID, v) classes asked for on one PBCH cell; the ninth is skipped, and a pair of
  // an existing class on the other PBCH of the cell is decoded
  function umt_slot_txn class_slot();
    umt_slot_txn txn = new();
    logic [30:0] n_id = random_n_id();
    logic [30:0] other_id;
    int unsigned v = $urandom_range(umt_pkg::NUM_V - 1, 0);
    do other_id = random_n_id(); while (other_id == n_id);
    txn.name = "pbch_errors_class";
    random_pool(txn);
    txn.coreset[0] = pbch_coreset(0, 16);
    txn.coreset[1] = pdcch_coreset(1, 16);
    txn.pbch_tx.push_back(new_pbch(0, 0, n_id, v));
    txn.pbch_tx.push_back(new_pbch(0, 8, n_id, (v + 3) % umt_pkg::NUM_V));
    txn.desc[0] = pbch_desc(0, n_id, '1, 0, 1);
    txn.cand[0] = pbch_cand(0);
    txn.desc[1] = pbch_desc(0, other_id, umt_pkg::V_MASK_W'(1 << $urandom_range(7, 0)), 1, 1);
    txn.cand[1] = pbch_cand(0);
    txn.desc[2] = pbch_desc(0, n_id, umt_pkg::V_MASK_W'(1 << ((v + 3) % umt_pkg::NUM_V)), 2, 1);
    txn.cand[2] = pbch_cand(8);
    txn.desc[3] = pdcch_desc(1, 30, 40, other_id, 3, 2);
    txn.cand[3] = '{first_cce: 8'd0, al: umt_pkg::AL8};
    txn.cand[4] = '{first_cce: 8'd8, al: umt_pkg::AL4};
    txn.desc[3].rnti_set = 0;
    cell_llrs(txn, 0, CLEAN_ESN0);
    cell_llrs(txn, 1, CLEAN_ESN0);
    expect_reason["CLASS_BUDGET 1"] = 1'b1;
    return txn;
  endfunction

  // PDCCH decodes that leave the list two short; four PBCH hypotheses then fill it, and a
  // repeated one merges
  function umt_slot_txn list_slot();
    umt_slot_txn txn = new();
    int unsigned count = (umt_pkg::NUM_DECODES - 2) / 2;
    int unsigned pbch_base16 = (count + 15) / 16;
    logic [30:0] n_id = random_n_id();
    txn.name = "pbch_errors_list";
    random_pool(txn);
    txn.coreset[0] = pdcch_coreset(0, count);
    txn.coreset[1] = pbch_coreset(pbch_base16, 16);
    txn.desc[0] = pdcch_desc(0, 20, 30, 31'($urandom), 0, count);
    for (int unsigned i = 0; i < count; i++) txn.cand[i] = '{first_cce: 8'(i), al: umt_pkg::AL1};
    txn.desc[1] = pbch_desc(1, n_id, 8'h0F, count, 1);
    txn.cand[count] = pbch_cand(0);
    txn.desc[2] = pbch_desc(1, n_id, 8'h01, count + 1, 1);
    txn.cand[count+1] = pbch_cand(0);
    txn.pbch_tx.push_back(new_pbch(1, 0, n_id, 0));
    cell_llrs(txn, 0, 0.0);
    cell_llrs(txn, 1, CLEAN_ESN0);
    expect_reason["LIST_FULL 1"] = 1'b1;
    return txn;
  endfunction

  // PBCH pairs up to 2 x NUM_CAND and one more
  function umt_slot_txn budget_slot();
    umt_slot_txn txn = new();
    int unsigned count = umt_pkg::NUM_CAND / 4;
    logic [30:0] n_id = random_n_id();
    txn.name = "pbch_errors_budget";
    random_pool(txn);
    txn.coreset[0] = pbch_coreset(0, 16);
    txn.desc[0] = pbch_desc(0, n_id, '1, 0, count);
    for (int unsigned i = 0; i < count; i++) txn.cand[i] = pbch_cand(umt_pkg::PBCH_CCES * (i % 2));
    txn.desc[1] = pbch_desc(0, n_id, 8'h01, count, 1);
    txn.cand[count] = pbch_cand(0);
    txn.pbch_tx.push_back(new_pbch(0, 0, n_id, $urandom_range(umt_pkg::NUM_V - 1, 0)));
    txn.pbch_tx.push_back(new_pbch(0, 8, n_id, $urandom_range(umt_pkg::NUM_V - 1, 0)));
    cell_llrs(txn, 0, CLEAN_ESN0);
    return txn;
  endfunction

  // a PBCH cell over a PDCCH cell of lower index is dropped
  function umt_slot_txn overlap_slot();
    umt_slot_txn txn = new();
    logic [30:0] n_id = random_n_id();
    txn.name = "pbch_errors_overlap";
    random_pool(txn);
    txn.coreset[0] = pdcch_coreset(0, 32);
    txn.coreset[1] = pbch_coreset(1, 16);
    txn.desc[0] = pbch_desc(1, n_id, umt_pkg::V_MASK_W'($urandom_range(255, 1)), 0, 2);
    txn.cand[0] = pbch_cand(0);
    txn.cand[1] = pbch_cand(8);
    txn.desc[1] = pdcch_desc(0, 50, 0, 31'($urandom), 2, 1);
    txn.cand[2] = '{first_cce: 8'd16, al: umt_pkg::AL16};
    txn.pbch_tx.push_back(new_pbch(1, 0, n_id, 0));
    txn.pbch_tx[0].ref_ok = 1'b0;
    cell_llrs(txn, 0, 0.0);
    cell_llrs(txn, 1, CLEAN_ESN0);
    expect_reason["CELL_OVERLAP 1"] = 1'b1;
    return txn;
  endfunction

  static function string reason_name(umt_pkg::skip_e reason);
    case (reason)
      umt_pkg::SKIP_CELL_OVERLAP: return "CELL_OVERLAP";
      umt_pkg::SKIP_CELL_MODE: return "CELL_MODE";
      umt_pkg::SKIP_CCE_RANGE: return "CCE_RANGE";
      umt_pkg::SKIP_ALIGN: return "ALIGN";
      umt_pkg::SKIP_CCE_MISSING: return "CCE_MISSING";
      umt_pkg::SKIP_CLASS_BUDGET: return "CLASS_BUDGET";
      umt_pkg::SKIP_LIST_FULL: return "LIST_FULL";
      default: return $sformatf("reason %0d", reason);
    endcase
  endfunction

  task automatic pbch_errors();
    logic [31:0] status;
    bit seen[string];
    umt_pkg::rec_t records[$];
    expect_reason.delete();
    plan.delete();
    plan.push_back(mode_slot());
    plan.push_back(range_slot());
    plan.push_back(class_slot());
    plan.push_back(list_slot());
    plan.push_back(budget_slot());
    plan.push_back(overlap_slot());
    foreach (plan[s]) plan[s].print();
    env.seq.screen.dtx_enable = 1'b1;

    // the list slot fills the decode list on the small build's one engine, which takes
    // longer than the short case slot, and its PBCH decodes are dispatched last
    run_case_slots(plan, 1'b1, FULL_SLOT_CYCLES);
    if (failed) return;

    foreach (plan[s]) begin
      if (!slot_records(plan[s], records)) continue;
      foreach (records[i]) begin
        umt_pkg::rec_skip_t skip = umt_pkg::rec_skip_t'(records[i]);
        if (skip.hdr.rec_type == umt_pkg::REC_SKIP)
          seen[$sformatf("%s %0d", reason_name(skip.reason), skip.pbch)] = 1'b1;
        if (plan[s].name == "pbch_errors_mode" && skip.hdr.rec_type != umt_pkg::REC_SLOT_END &&
            skip.cand.desc == 3)
          fail($sformatf("%s: a record of the descriptor with V_MASK 0: %s", plan[s].name,
                         umt_scoreboard::describe(records[i])));
      end
      if (plan[s].name == "pbch_errors_budget") begin
        umt_pkg::rec_slot_end_t slot_end = slot_end_of(records);
        if (!slot_end.flags[umt_pkg::SE_ENUM_BUDGET] || int'(slot_end.pairs) != 2 * umt_pkg::NUM_CAND)
          fail($sformatf("%s: %s", plan[s].name, umt_scoreboard::describe(records[records.size()-1])));
      end
    end
    foreach (expect_reason[key]) if (!seen.exists(key)) fail($sformatf("no SKIP record %s", key));

    env.axil.read_ok(umt_pkg::REG_ERR_STATUS, status);
    if (!status[umt_pkg::ERR_DESC_INVALID] || !status[umt_pkg::ERR_LIST_FULL] ||
        !status[umt_pkg::ERR_ENUM_BUDGET])
      fail($sformatf("ERR_STATUS %08h without DESC_INVALID, LIST_FULL or ENUM_BUDGET", status));
    check_reference("pbch_errors");
    note = $sformatf("%0d kinds of SKIP record, ERR_STATUS %08h", seen.num(), status);
  endtask

  // pbch_deadline

  // PDCCH decodes of A = 140 at AL8 on cell 0 and two PBCHs with every hypothesis on cell 1
  function umt_slot_txn deadline_slot(string name, int unsigned pdcch_descs);
    umt_slot_txn txn = new();
    logic [30:0] n_id = random_n_id();
    int unsigned next = 0;
    txn.name = name;
    random_pool(txn);
    txn.coreset[0] = pdcch_coreset(0, 32);
    txn.coreset[1] = pbch_coreset(2, 16);
    for (int unsigned d = 0; d < pdcch_descs; d++) begin
      txn.desc[d] = pdcch_desc(0, umt_pkg::MAX_A, 0, 31'($urandom), next, 4);
      for (int unsigned i = 0; i < 4; i++) txn.cand[next++] = '{first_cce: 8'(8 * i), al: umt_pkg::AL8};
    end
    txn.desc[pdcch_descs] = pbch_desc(1, n_id, '1, next, 2);
    txn.cand[next++] = pbch_cand(0);
    txn.cand[next++] = pbch_cand(8);
    txn.pbch_tx.push_back(new_pbch(1, 0, n_id, $urandom_range(umt_pkg::NUM_V - 1, 0)));
    txn.pbch_tx.push_back(new_pbch(1, 8, n_id, $urandom_range(umt_pkg::NUM_V - 1, 0)));
    cell_llrs(txn, 0, 0.0);
    cell_llrs(txn, 1, CLEAN_ESN0);
    return txn;
  endfunction

  // PDCCH decodes that the model dispatches ahead of the first PBCH decode, and the PBCH
  // decodes
  function void dispatch_counts(umt_slot_txn txn, output int unsigned ahead,
                                output int unsigned pbch_decodes);
    umt_model model = new();
    umt_model_slot outcome;
    int unsigned order[$];
    bit pbch_of[int unsigned];
    bit applied = txn.tables_applied;
    txn.tables_applied = 1'b1;
    model.fill_bank(txn);
    outcome = model.enumerate(txn);
    txn.tables_applied = applied;
    foreach (outcome.decodes[k]) pbch_of[outcome.decodes[k].index] = outcome.decodes[k].pbch;
    outcome.dispatch_order(order);
    ahead = 0;
    pbch_decodes = 0;
    foreach (order[i]) begin
      if (pbch_of[order[i]]) pbch_decodes++;
      else if (pbch_decodes == 0) ahead++;
    end
  endfunction

  // An engine accepts a job only after the job before it has moved to the decode stage and
  // its transfer has ended. The next job accepted on an engine behind a PBCH job of the slot
  // therefore marks a PBCH decode that has just started. Returns the job and the cycle of
  // the (skip + 1)-th such start from now on, or a cycle of 0 when the slot has none left.
  task automatic next_pbch_decode(umt_slot_txn txn, int unsigned pbch_decodes, int unsigned skip,
                                  output umt_pkg::job_t job, output longint unsigned started);
    umt_pkg::slot_t slot = umt_pkg::SLOT_W'(txn.slot);
    int unsigned next = umt_job_log::entries.size();
    int unsigned accepted = 0;
    int unsigned found = 0;
    longint unsigned waited = 0;
    job = '0;
    started = 0;
    foreach (umt_job_log::entries[i])
      if (umt_job_log::entries[i].job.slot == slot && umt_job_log::entries[i].job.pbch) accepted++;
    while (waited < FULL_SLOT_CYCLES) begin
      while (next < umt_job_log::entries.size()) begin
        umt_job_entry_t entry = umt_job_log::entries[next];
        if (entry.job.slot == slot && entry.job.pbch) accepted++;
        for (int i = int'(next) - 1; i >= 0; i--) begin
          umt_job_entry_t previous = umt_job_log::entries[i];
          if (previous.engine != entry.engine) continue;
          if (previous.job.slot == slot && previous.job.pbch) begin
            if (found == skip) begin
              job = previous.job;
              started = entry.cycle;
              return;
            end
            found++;
          end
          break;
        end
        next++;
      end

      // the last PBCH job of each engine is followed by no job of this slot
      if (accepted >= pbch_decodes) return;
      @(posedge env.sif.clk);
      waited++;
    end
  endtask

  // the PBCH decode that the deadline was aimed at must be aborted in its decode stage
  function bit aborted_in_decode(umt_pkg::rec_t records[$], umt_pkg::job_t job);
    foreach (records[i]) begin
      umt_pkg::rec_abort_t abort_rec = umt_pkg::rec_abort_t'(records[i]);
      if (abort_rec.hdr.rec_type == umt_pkg::REC_ABORT && abort_rec.pbch &&
          abort_rec.stage == umt_pkg::ABORT_DECODE && abort_rec.cand.cell_id == job.cell_id &&
          abort_rec.cand.first_cce == job.first_cce && abort_rec.v == job.v)
        return 1'b1;
    end
    return 1'b0;
  endfunction

  // tick of the slot's start, and the verdict starts of its PDCCH and PBCH decodes
  function void verdict_starts(int unsigned slot, output longint unsigned tick,
                               ref longint unsigned pdcch[$], ref longint unsigned pbch[$]);
    umt_verdict_entry_t found[$];
    umt_job_entry_t jobs[$];
    pdcch.delete();
    pbch.delete();
    tick = 0;
    umt_job_log::select(slot, jobs);
    umt_job_log::select_verdicts(slot, found);
    foreach (umt_perf_log::tick_cycle[t])
      if (jobs.size() != 0 && umt_perf_log::tick_cycle[t] < jobs[0].cycle) tick = umt_perf_log::tick_cycle[t];
    foreach (found[i]) begin
      if (found[i].job.pbch) pbch.push_back(found[i].start - tick);
      else pdcch.push_back(found[i].start - tick);
    end
    pdcch.sort();
    pbch.sort();
  endfunction

  // the learned slot again, with its deadline between the last PDCCH verdict and a later
  // PBCH verdict
  task automatic aimed_deadline(umt_slot_txn txn, longint unsigned offset, output int unsigned pdcch_aborts,
                                output int unsigned pbch_aborts);
    umt_slot_txn after = new();
    umt_pkg::rec_t records[$];
    longint unsigned start;
    int unsigned saved = env.seq.slot_cycles;
    after.name = "after_aimed";
    after.coreset = txn.coreset;
    pdcch_aborts = 0;
    pbch_aborts = 0;
    env.seq.fill_slot(txn, after);
    env.seq.end_slot(txn);
    start = umt_job_log::now;

    // the next slot's tables go in first, then the tick falls at the aimed cycle
    env.seq.slot_cycles = 1;
    env.seq.fill_slot(after);
    env.seq.slot_cycles = saved;
    if (umt_job_log::now > start + offset) begin
      fail($sformatf("the next slot's tables took %0d cycles, the aimed deadline is %0d cycles after the tick",
                     umt_job_log::now - start, offset));
      return;
    end
    while (umt_job_log::now + 2 < start + offset) @(posedge env.sif.clk);
    env.seq.end_slot(after);
    env.drain(DRAIN_CYCLES);
    if (!slot_records(txn, records)) return;
    foreach (records[i]) begin
      umt_pkg::rec_abort_t abort_rec = umt_pkg::rec_abort_t'(records[i]);
      if (abort_rec.hdr.rec_type != umt_pkg::REC_ABORT) continue;
      if (abort_rec.pbch) pbch_aborts++;
      else pdcch_aborts++;
    end
  endtask

  task automatic pbch_deadline();
    int unsigned pdcch_descs = (umt_pkg::NUM_ENGINES == 4) ? 3 : 1;
    int unsigned decode_aborts = 0;
    int unsigned pdcch_aborts;
    int unsigned pbch_aborts;
    longint unsigned tick;
    longint unsigned pdcch_starts[$];
    longint unsigned pbch_starts[$];
    longint unsigned offset = 0;
    umt_pkg::job_t aimed[DEADLINE_ROUNDS];
    umt_slot_txn closing;
    umt_slot_txn learned;

    // Deadlines in the middle of PBCH decodes, under backpressure. The PDCCH decodes go first,
    // so the engines reach the PBCH decodes only after the next slot's tables are written,
    // and each tick is aimed from the job port a few cycles after a PBCH decode has started.
    plan.delete();
    for (int r = 0; r < DEADLINE_ROUNDS; r++)
      plan.push_back(deadline_slot($sformatf("pbch_deadline_%0d", r), pdcch_descs));
    closing = new();
    closing.name = "pbch_deadline_close";
    closing.coreset = plan[DEADLINE_ROUNDS-1].coreset;
    plan.push_back(closing);
    tests.randomize_traffic(1'b1);
    env.seq.screen.dtx_enable = 1'b1;
    env.scoreboard.keep_records = 1'b1;

    // The aimed ticks come about 5,000 cycles apart, less than two of the longest firmware
    // poll delays, so a small ring could keep a slot closing until the next tick and overrun
    // it. The ring is made large enough for several slots' records instead.
    env.seq.ring_log2 = $urandom_range(umt_pkg::RING_LOG2_MAX, 7);
    tests.bring_up();
    tests.expect_enable_slot();
    env.seq.slot_cycles = 1;
    env.seq.start(plan[0]);
    env.seq.run_slot(plan[0], plan[1]);
    for (int r = 0; r < DEADLINE_ROUNDS; r++) begin
      int unsigned ahead;
      int unsigned pbch_decodes;
      int unsigned skip = $urandom_range(MAX_AIM_SKIP, 0);
      int unsigned delay = $urandom_range(AIM_WINDOW, 0);
      longint unsigned started;
      dispatch_counts(plan[r], ahead, pbch_decodes);
      env.seq.fill_slot(plan[r+1], (r + 2 < plan.size()) ? plan[r+2] : null);
      next_pbch_decode(plan[r], pbch_decodes, skip, aimed[r], started);
      if (started == 0) begin
        fail($sformatf("%s: no PBCH decode started after the next slot's tables (%0d PDCCH decodes ahead of %0d PBCH decodes)",
                       plan[r].name, ahead, pbch_decodes));
        return;
      end
      while (umt_job_log::now < started + delay) @(posedge env.sif.clk);
      $display("pbch_deadline: slot %0d, %0d PDCCH decodes ahead of %0d PBCH decodes, tick at cycle %0d, %0d cycles after PBCH decode v %0d at CCE %0d started",
               plan[r].slot, ahead, pbch_decodes, umt_job_log::now, umt_job_log::now - started,
               aimed[r].v, aimed[r].first_cce);
      env.seq.end_slot(plan[r+1]);
    end
    env.seq.slot_cycles = CASE_SLOT_CYCLES;
    env.drain(DRAIN_CYCLES);
    for (int r = 0; r < DEADLINE_ROUNDS; r++) begin
      umt_pkg::rec_t records[$];
      if (!slot_records(plan[r], records)) continue;
      if (aborted_in_decode(records, aimed[r])) decode_aborts++;
      else
        fail($sformatf("%s: the deadline did not abort PBCH decode v %0d at CCE %0d in its decode stage",
                       plan[r].name, aimed[r].v, aimed[r].first_cce));
    end
    if (failed) return;

    // the PDCCH decodes complete and the deadline aborts PBCH decodes: the slot is learned
    // with a full slot, then run again with an aimed deadline
    env.mem.aw_ready_percent = 100;
    env.mem.w_ready_percent = 100;
    env.mem.max_resp_delay = 2;
    env.fw_min_delay = 10;
    env.fw_max_delay = 100;
    env.seq.ring_log2 = umt_pkg::RING_LOG2_MAX;
    learned = deadline_slot("pbch_deadline_learn", pdcch_descs);
    plan.delete();
    plan.push_back(learned);
    tests.bring_up();
    umt_perf_log::clear();
    tests.run_slots(plan);
    verdict_starts(learned.slot, tick, pdcch_starts, pbch_starts);
    if (pdcch_starts.size() == 0 || pbch_starts.size() == 0) begin
      fail($sformatf("learning slot: %0d PDCCH and %0d PBCH verdicts", pdcch_starts.size(),
                     pbch_starts.size()));
      return;
    end
    foreach (pbch_starts[i]) begin
      longint unsigned earlier = pdcch_starts[pdcch_starts.size()-1];
      if (i > 0 && pbch_starts[i-1] > earlier) earlier = pbch_starts[i-1];
      if (pbch_starts[i] > earlier + MIN_DEADLINE_GAP) begin
        offset = (earlier + pbch_starts[i]) / 2;
        break;
      end
    end
    if (offset == 0) begin
      fail("learning slot: no PBCH verdict starts well after the last PDCCH verdict");
      return;
    end
    $display("pbch_deadline: last PDCCH verdict at %0d, PBCH verdicts from %0d to %0d, deadline aimed at %0d",
             pdcch_starts[pdcch_starts.size()-1], pbch_starts[0], pbch_starts[pbch_starts.size()-1],
             offset);

    plan.delete();
    plan.push_back(deadline_slot("pbch_deadline_aimed", pdcch_descs));
    plan[0].coreset = learned.coreset;
    plan[0].desc = learned.desc;
    plan[0].cand = learned.cand;
    plan[0].pool = learned.pool;
    plan[0].rnti_set = learned.rnti_set;
    plan[0].pbch_tx = learned.pbch_tx;
    plan[0].tx = learned.tx;
    foreach (learned.stream_llr[c]) if (learned.cell_streamed[c]) plan[0].set_cell_llrs(c, learned.stream_llr[c]);
    tests.bring_up();
    tests.expect_enable_slot();
    env.seq.start(plan[0]);
    aimed_deadline(plan[0], offset, pdcch_aborts, pbch_aborts);
    if (pdcch_aborts != 0 || pbch_aborts == 0)
      fail($sformatf("aimed deadline: %0d PDCCH and %0d PBCH decodes aborted", pdcch_aborts, pbch_aborts));
    if (failed) return;

    pbch_reset_traffic();
    if (failed) return;
    pbch_tables_drain();
    note = $sformatf("%0d PBCH decodes aborted in decode; aimed deadline aborted %0d PBCH decodes and no PDCCH decode",
                     decode_aborts, pbch_aborts);
  endtask

  // reset while PBCH decodes run, an access in the first cycle after, then a slot decoded
  task automatic pbch_reset_traffic();
    longint unsigned waited = 0;
    int unsigned reset_cycles;
    int unsigned sent_before;
    int unsigned found_before;
    int unsigned missed_before;
    runner_slots.delete();
    for (int r = 0; r < 3; r++) runner_slots.push_back(deadline_slot($sformatf("pbch_reset_%0d", r), 0));
    tests.randomize_traffic(1'b1);
    tests.bring_up();
    tests.expect_enable_slot();
    runner_done = 1'b0;
    fork
      begin
        env.seq.run(runner_slots);
        runner_done = 1'b1;
      end
    join_none
    wait (env.seq.hw_slot >= 2 || runner_done);
    repeat ($urandom_range(6000, 200)) @(posedge env.sif.clk);
    env.seq.cancel = 1'b1;
    reset_cycles = $urandom_range(40, 1);
    $display("pbch_deadline: reset at cycle %0d for %0d cycles", umt_job_log::now, reset_cycles);
    env.reset(reset_cycles);
    while (!runner_done && waited < 1000) begin
      @(posedge env.sif.clk);
      waited++;
    end
    if (!runner_done) begin
      fail("the slot sequence did not stop at the reset");
      return;
    end
    env.seq.cancel = 1'b0;
    env.axil.init();
    env.axis.init();
    env.seq.sif.slot_tick <= 1'b0;
    tests.first_access();
    if (tests.failed) return;
    plan.delete();
    plan.push_back(deadline_slot("pbch_after_reset", 0));
    env.seq.configure();
    env.ring_configured();
    env.seq.slot_cycles = CASE_SLOT_CYCLES;
    sent_before = env.scoreboard.pbch_total;
    found_before = env.scoreboard.pbch_found;
    missed_before = env.scoreboard.pbch_reference_missed;
    tests.run_slots(plan);
    check_sent("pbch_deadline after the reset", sent_before, found_before, missed_before);
  endtask

  // the next slot's PBCH and PDCCH cells swap roles and its tables are written while the
  // slot before still decodes; every record must follow its own slot's tables
  task automatic pbch_tables_drain();
    umt_slot_txn swapped;
    tests.randomize_traffic(1'b1);
    plan.delete();
    plan.push_back(deadline_slot("pbch_drain_first", 1));
    swapped = new();
    swapped.name = "pbch_drain_swapped";
    random_pool(swapped);
    swapped.coreset[0] = pbch_coreset(0, 16);
    swapped.coreset[1] = pdcch_coreset(2, 16);
    swapped.desc[0] = pbch_desc(0, random_n_id(), '1, 0, 2);
    swapped.cand[0] = pbch_cand(0);
    swapped.cand[1] = pbch_cand(8);
    swapped.desc[1] = pdcch_desc(1, 40, 0, 31'($urandom), 2, 2);
    swapped.cand[2] = '{first_cce: 8'd0, al: umt_pkg::AL8};
    swapped.cand[3] = '{first_cce: 8'd8, al: umt_pkg::AL8};
    swapped.pbch_tx.push_back(new_pbch(0, 8, swapped.desc[0].cinit, $urandom_range(7, 0)));
    cell_llrs(swapped, 0, CLEAN_ESN0);
    cell_llrs(swapped, 1, 0.0);
    plan.push_back(swapped);
    tests.run_slots(plan);
  endtask

  // pbch_noise: the generator's noise-only PBCH cells, every hypothesis

  // groups of the noise summary, in the order in which the frame file holds them
  string group_kind[$];
  int unsigned group_pbchs[$];
  int unsigned group_n_id[$];
  int unsigned group_false[$];

  function void load_noise_summary(string path, output int unsigned decodes,
                                   output int unsigned false_total);
    int file = $fopen(path, "r");
    bit ended = 1'b0;
    int unsigned pbchs = 0;
    decodes = 0;
    false_total = 0;
    group_kind.delete();
    group_pbchs.delete();
    group_n_id.delete();
    group_false.delete();
    if (file == 0) begin
      fail($sformatf("cannot open %s", path));
      return;
    end
    while ($feof(file) == 0) begin
      string text;
      string word;
      string kind;
      int unsigned field[5];
      real esn0;
      if ($fgets(text, file) == 0) break;
      if ($sscanf(text, "%s", word) != 1 || word[0] == "#" || word == "seed" || word == "scale") continue;
      if (word == "group" && $sscanf(text, "group %d %s %f %d %d %d", field[0], kind, esn0, field[1],
                                     field[2], field[3]) == 6 && field[0] == group_kind.size() &&
          kind_index(kind) >= 0) begin
        group_kind.push_back(kind);
        group_pbchs.push_back(field[1]);
        group_n_id.push_back(field[2]);
        group_false.push_back(field[3]);
      end else if (word == "noise" && $sscanf(text, "noise %d %d %d", field[0], decodes,
                                              false_total) == 3) begin
        ended = 1'b1;
      end else begin
        fail($sformatf("%s: unparsed line '%s'", path, text));
      end
    end
    $fclose(file);
    if (!ended) fail($sformatf("%s has no noise line", path));
    foreach (group_pbchs[g]) pbchs += group_pbchs[g];
    if (ended && pbchs * umt_pkg::NUM_V != decodes)
      fail($sformatf("%s: its groups hold %0d PBCHs, its noise line %0d decodes", path, pbchs, decodes));
  endfunction

  static function int kind_index(string kind);
    foreach (NOISE_KIND[k]) if (NOISE_KIND[k] == kind) return k;
    return -1;
  endfunction

  task automatic pbch_noise();
    umt_acc_tests accuracy = new(env);
    string frames_dir;
    string path;
    umt_case_reader reader = new();
    int unsigned planned;
    int unsigned reference_false;
    int unsigned group_of[string];
    int unsigned next_group = 0;
    int unsigned results[3] = '{0, 0, 0};
    int unsigned kind_decodes[NOISE_KINDS];
    int unsigned kind_reference[NOISE_KINDS];
    int unsigned kind_passes[NOISE_KINDS];
    int unsigned kind_decoded[NOISE_KINDS];
    int unsigned verdicts = 0;
    int unsigned special = 0;

    if (!$value$plusargs("UMT_FRAMES=%s", frames_dir)) begin
      fail("no frame directory, give +UMT_FRAMES");
      return;
    end
    load_noise_summary($sformatf("%s/pbch_noise.ref", tests.cases_dir), planned, reference_false);
    if (failed) return;
    foreach (kind_decodes[k]) begin
      kind_decodes[k] = 0;
      kind_reference[k] = 0;
      kind_passes[k] = 0;
      kind_decoded[k] = 0;
    end

    // every PBCH descriptor of a slot is the next group of the summary
    path = $sformatf("%s/pbch_noise.case", frames_dir);
    plan.delete();
    if (!reader.open(path)) begin
      fail($sformatf("%s; the frames come from gen_vectors.py pbch-noise --frames-only", reader.error));
      return;
    end
    forever begin
      umt_slot_txn txn = new();
      if (!reader.next(txn)) break;
      foreach (txn.desc[d]) begin
        umt_pkg::desc_t desc = txn.desc[d];
        int kind;
        if (!desc.valid) continue;
        if (next_group >= group_kind.size() || !desc.pbch || desc.v_mask != '1 ||
            int'(desc.cinit) != group_n_id[next_group] ||
            int'(desc.cand_count) != group_pbchs[next_group]) begin
          fail($sformatf("%s: descriptor %0d of %s does not match group %0d of the summary", path, d,
                         txn.name, next_group));
          break;
        end
        kind = kind_index(group_kind[next_group]);
        group_of[$sformatf("%0d/%0d", plan.size(), desc.cell_id)] = next_group;
        kind_decodes[kind] += group_pbchs[next_group] * umt_pkg::NUM_V;
        kind_reference[kind] += group_false[next_group];
        next_group++;
      end
      plan.push_back(txn);
    end
    if (reader.error != "") fail(reader.error);
    reader.close();
    if (next_group != group_kind.size())
      fail($sformatf("%s holds %0d groups, the summary %0d", path, next_group, group_kind.size()));
    if (failed) return;
    $display("pbch_noise: %0d slots, %0d PBCH decodes with every hypothesis", plan.size(), planned);

    env.scoreboard.keep_records = 1'b1;
    if (!accuracy.watchdog_allows(plan.size())) begin
      fail(accuracy.reason);
      return;
    end
    accuracy.bring_up();
    accuracy.run_slots(plan);
    if (accuracy.failed) fail(accuracy.reason);

    foreach (plan[s]) begin
      umt_pkg::rec_t records[$];
      if (!slot_records(plan[s], records)) continue;
      foreach (records[i]) begin
        umt_pkg::rec_pbch_t pbch = umt_pkg::rec_pbch_t'(records[i]);
        string key;
        int kind;
        if (pbch.hdr.rec_type != umt_pkg::REC_PBCH) continue;
        verdicts++;
        key = $sformatf("%0d/%0d", s, pbch.cand.cell_id);
        if (!group_of.exists(key) || int'(pbch.result) > 2) begin
          fail($sformatf("PBCH record of no noise group: %s", umt_scoreboard::describe(records[i])));
          continue;
        end
        kind = kind_index(group_kind[group_of[key]]);
        results[pbch.result]++;
        if (pbch.result != umt_pkg::PBCH_CRC_FAILED) kind_passes[kind]++;
        if (pbch.result == umt_pkg::PBCH_DECODED) begin
          $display("false PBCH: %s, group %0d, input %s", umt_scoreboard::describe(records[i]),
                   group_of[key], NOISE_INPUT[kind]);
          kind_decoded[kind]++;
          if (kind != 0) special++;
        end
      end
    end

    $display("pbch_noise: %0d PBCH records: %0d decoded, %0d CRC failed, %0d screened out", verdicts,
             results[umt_pkg::PBCH_DECODED], results[umt_pkg::PBCH_CRC_FAILED],
             results[umt_pkg::PBCH_SCREENED_OUT]);
    $display("pbch_noise:   input                    decodes  reference CRC passes  CRC passes  decoded");
    foreach (kind_decodes[k])
      $display("pbch_noise:   %-24s %7d  %20d  %10d  %7d", NOISE_INPUT[k], kind_decodes[k],
               kind_reference[k], kind_passes[k], kind_decoded[k]);
    if (verdicts != planned)
      fail($sformatf("%0d PBCH records, %0d noise decodes planned", verdicts, planned));
    if (kind_decodes[0] < NOISE_DECODES)
      fail($sformatf("%0d Gaussian noise decodes, the specification's count is %0d", kind_decodes[0],
                     NOISE_DECODES));
    if (results[umt_pkg::PBCH_DECODED] != 0)
      fail($sformatf("%0d decoded PBCH records from noise, %0d of them from all-zero or saturated input",
                     results[umt_pkg::PBCH_DECODED], special));
    foreach (kind_decodes[k]) if (kind_decodes[k] == 0) fail($sformatf("no decode of %s input", NOISE_INPUT[k]));
    note = $sformatf("%0d noise PBCH decodes, %0d decoded, %0d screened out", verdicts,
                     results[umt_pkg::PBCH_DECODED], results[umt_pkg::PBCH_SCREENED_OUT]);
  endtask

  // bler_pbch: PBCH frames of the generator beside its floating-point reference, one
  // summary and one frame file per Es/N0 point

  task automatic bler_pbch();
    umt_acc_tests accuracy = new(env);
    umt_bler_point points[$];
    string frames_dir;
    real dut_point;
    real ref_point;
    bit dut_below;
    bit ref_below;
    int unsigned total = 0;
    if (!$value$plusargs("UMT_FRAMES=%s", frames_dir)) begin
      fail("no frame directory, give +UMT_FRAMES");
      return;
    end
    for (int step = -40; step <= 40; step++) begin
      real esn0 = 0.5 * step;
      string path = $sformatf("%s/pbch_bler_esn0_%0g.ref", tests.cases_dir, esn0);
      int file = $fopen(path, "r");
      if (file == 0) continue;
      while ($feof(file) == 0) begin
        string text;
        int unsigned field[4];
        real value;
        if ($fgets(text, file) == 0) break;
        if (text.len() < 6 || text.substr(0, 5) != "point ") continue;
        if ($sscanf(text, "point %d %d %d %d %f", field[0], field[1], field[2], field[3], value) != 5 ||
            field[0] != umt_pkg::PBCH_CCES || field[1] != umt_pkg::PBCH_A || field[2] == 0) begin
          fail($sformatf("%s: unparsed line '%s'", path, text));
          continue;
        end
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
    if (points.size() == 0) fail($sformatf("no PBCH BLER summary in %s", tests.cases_dir));
    if (failed) return;

    accuracy.bring_up();
    foreach (points[i]) begin
      umt_case_reader reader = new();
      string path = $sformatf("%s/pbch_bler_esn0_%0g.case", frames_dir, points[i].esn0);
      plan.delete();
      if (!reader.open(path)) begin
        fail($sformatf("%s; the frames come from gen_vectors.py", reader.error));
        return;
      end
      forever begin
        umt_slot_txn txn = new();
        if (!reader.next(txn)) break;
        plan.push_back(txn);
      end
      if (reader.error != "") fail(reader.error);
      reader.close();
      if (failed) return;
      env.scoreboard.keep_records = 1'b1;
      accuracy.run_slots(plan);
      if (accuracy.failed) begin
        fail(accuracy.reason);
        return;
      end
      score_pbch(points[i], plan);
      total += points[i].frames;
      $display("bler_pbch: Es/N0 %0g dB: %0d of %0d frames in error (reference %0d of %0d)",
               points[i].esn0, points[i].errors, points[i].frames, points[i].ref_errors,
               points[i].ref_frames);
      if (points[i].frames != points[i].ref_frames)
        fail($sformatf("%s holds %0d frames, the summary %0d", path, points[i].frames,
                       points[i].ref_frames));
      if (points[i].wrong_payload != 0 || points[i].aborted != 0)
        fail($sformatf("Es/N0 %0g dB: %0d wrong payloads, %0d aborted decodes", points[i].esn0,
                       points[i].wrong_payload, points[i].aborted));
    end

    $display("bler_pbch:   Es/N0 dB  frames  errors   BLER     reference BLER");
    foreach (points[i])
      $display("bler_pbch:   %8.1f  %6d  %6d   %.5f  %.5f", points[i].esn0, points[i].frames,
               points[i].errors, points[i].bler(), points[i].ref_bler());
    if (!accuracy.target_point(points, 1'b1, ref_point, ref_below) || ref_below) begin
      fail($sformatf("the reference does not cross %.0f%% BLER inside the points", 100 * TARGET_BLER));
      return;
    end
    if (!accuracy.target_point(points, 1'b0, dut_point, dut_below)) begin
      fail($sformatf("BLER stays at or above %.0f%%", 100 * TARGET_BLER));
      return;
    end
    $display("bler_pbch:   1%% BLER at %s%.2f dB, reference %.2f dB, loss %.2f dB (limit %.2f)",
             dut_below ? "or below " : "", dut_point, ref_point, dut_point - ref_point, MAX_LOSS_DB);
    if (dut_point - ref_point > MAX_LOSS_DB)
      fail($sformatf("1%% BLER at %.2f dB, %.2f dB above the reference", dut_point, dut_point - ref_point));
    foreach (points[i])
      if (points[i].frames < BLER_FRAMES)
        fail($sformatf("Es/N0 %0g dB: %0d frames, the specification's count is %0d", points[i].esn0,
                       points[i].frames, BLER_FRAMES));
    note = $sformatf("%0d PBCH frames over %0d points, loss %.2f dB at 1%% BLER", total, points.size(),
                     dut_point - ref_point);
  endtask

  // a frame counts as decoded when a decoded PBCH record of its candidate, N_ID and v
  // carries its payload
  function void score_pbch(umt_bler_point point, umt_slot_txn slots[$]);
    point.frames = 0;
    point.errors = 0;
    foreach (slots[s]) begin
      umt_pkg::rec_t records[$];
      if (!slot_records(slots[s], records)) return;
      foreach (records[i]) if (header(records[i]).rec_type == umt_pkg::REC_ABORT) point.aborted++;
      foreach (slots[s].pbch_tx[t]) begin
        umt_pbch_tx tx = slots[s].pbch_tx[t];
        logic [umt_pkg::PBCH_A-1:0] payload = '0;
        bit decoded = 1'b0;
        foreach (tx.payload[b]) payload[b] = tx.payload[b];
        foreach (records[i]) begin
          umt_pkg::rec_pbch_t pbch = umt_pkg::rec_pbch_t'(records[i]);
          if (pbch.hdr.rec_type != umt_pkg::REC_PBCH || pbch.result != umt_pkg::PBCH_DECODED ||
              int'(pbch.cand.cell_id) != tx.cell_id || int'(pbch.cand.first_cce) != tx.first_cce ||
              pbch.n_id != tx.n_id || int'(pbch.v) != tx.v)
            continue;
          if (pbch.payload == payload) decoded = 1'b1;
          else point.wrong_payload++;
        end
        point.frames++;
        if (!decoded) point.errors++;
      end
    end
  endfunction
endclass

`endif
