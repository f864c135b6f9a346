`ifndef UMT_GAP2_TESTS_SVH
`define UMT_GAP2_TESTS_SVH

// a register write as the slave took it, stamped in job log cycles
typedef struct {
  longint unsigned cycle;
  logic [15:0] address;
  logic [31:0] data;
} umt_reg_write_t;

class umt_gap2_tests extends umt_edge_tests;
  localparam int unsigned THRESH_MAX = (1 << umt_pkg::THRESH_W) - 1;
  localparam real NOISE_ESN0 = 6.0;
  localparam real ZEROED_ESN0 = 8.0;
  localparam real CLEAN_ESN0 = 6.0;
  localparam int unsigned QUEUE_ROUNDS = 3;
  localparam int unsigned AIM_ROUNDS = 9;
  localparam int unsigned AIM_LEAD = 16;
  localparam int unsigned JOB_LIMIT = 100000;
  localparam int unsigned CLOSE_LIMIT = 200000;
  localparam longint unsigned WINDOW_FULL_OFFSET = 30000;

  // job log cycle of the last clock edge and of the last tick, and the writes taken on the
  // sequencer's bus
  longint unsigned log_now;
  longint unsigned log_tick;
  umt_reg_write_t reg_writes[$];
  local logic [15:0] write_address;
  local logic [31:0] write_data;
  local bit aw_taken;
  local bit w_taken;

  function new(umt_env environment);
    super.new(environment);
  endfunction

  task automatic run(input string name, output bit known, output bit test_failed,
                     output string test_reason);
    super.run("", known, test_failed, test_reason);
    known = 1'b1;
    failed = 1'b0;
    reason = "";
    fork
      log_monitor();
    join_none
    case (name)
      "screen_settings": screen_settings();
      "cand_window_end": cand_window_end();
      default: known = 1'b0;
    endcase
    if (known && !failed && ring_errors != 0) fail(ring_first_error);
    test_failed = failed;
    test_reason = reason;
  endtask

  // the job monitor stamps an edge in its own process, so its cycle is read a little after
  // the edge, where it is settled for every process
  local task automatic log_monitor();
    forever begin
      bit aw_now;
      bit w_now;
      bit tick_now;
      @(posedge sif.clk);
      aw_now = bus.awvalid && bus.awready;
      w_now = bus.wvalid && bus.wready;
      tick_now = sif.slot_tick;
      if (aw_now) write_address = bus.awaddr;
      if (w_now) write_data = bus.wdata;
      #0.1;
      log_now = umt_job_log::now;
      if (!sif.rst_n) begin
        aw_taken = 1'b0;
        w_taken  = 1'b0;
        continue;
      end
      if (tick_now) log_tick = log_now;
      aw_taken |= aw_now;
      w_taken |= w_now;
      if (aw_taken && w_taken) begin
        reg_writes.push_back('{log_now, write_address, write_data});
        aw_taken = 1'b0;
        w_taken  = 1'b0;
      end
    end
  endtask

  // screen settings

  static function umt_pkg::screen_cfg_t screen_value(int unsigned thresh, int unsigned min_mean,
                                                     int unsigned zero_max, int unsigned bal_band,
                                                     bit dtx_enable);
    umt_pkg::screen_cfg_t cfg;
    cfg.thresh = umt_pkg::THRESH_W'(thresh);
    cfg.min_mean = 8'(min_mean);
    cfg.zero_max = 8'(zero_max);
    cfg.bal_band = 8'(bal_band);
    cfg.dtx_enable = dtx_enable;
    return cfg;
  endfunction

  static function string screen_text(umt_pkg::screen_cfg_t cfg);
    return $sformatf("THRESH %0d MIN_MEAN %0d ZERO_MAX %0d BAL_BAND %0d DTX_EN %0b", cfg.thresh,
                     cfg.min_mean, cfg.zero_max, cfg.bal_band, cfg.dtx_enable);
  endfunction

  // every field passes except the one under test, which fails nearly every decode
  static function umt_pkg::screen_cfg_t screen_target(int test);
    umt_pkg::screen_cfg_t cfg = screen_value(THRESH_MAX, 0, 255, 255, 1'b1);
    case (test)
      0: cfg.thresh = '0;
      1: cfg.min_mean = 8'd255;
      2: cfg.zero_max = 8'd0;
      3: cfg.bal_band = 8'd0;
      default: ;
    endcase
    return cfg;
  endfunction

  // thresholds near the metrics of the cases half of the time
  static function umt_pkg::screen_cfg_t screen_random();
    int unsigned thresh = ($urandom_range(1, 0) != 0) ? $urandom_range(64, 0) :
        $urandom_range(THRESH_MAX, 0);
    return screen_value(thresh, $urandom_range(255, 0), $urandom_range(255, 0),
                        $urandom_range(255, 0), 1'($urandom));
  endfunction

  // the settings of the filling slot, written while no decode runs
  task automatic set_screen(umt_pkg::screen_cfg_t cfg);
    wr_expect(umt_pkg::REG_SCREEN_THRESH, 32'(cfg.thresh), 0, "SCREEN_THRESH");
    wr_expect(umt_pkg::REG_SCREEN_QUALITY, umt_slot_seq::quality_word(cfg), 0, "SCREEN_QUALITY");
    wr_expect(umt_pkg::REG_CTRL, umt_slot_seq::ctrl_word(1'b1, cfg.dtx_enable), 0, "CTRL");
    rd_expect(umt_pkg::REG_SCREEN_THRESH, 32'(cfg.thresh), '1, "SCREEN_THRESH read-back");
    rd_expect(umt_pkg::REG_SCREEN_QUALITY, umt_slot_seq::quality_word(cfg), '1, "SCREEN_QUALITY read-back");
    rd_expect(umt_pkg::REG_CTRL, umt_slot_seq::ctrl_word(1'b1, cfg.dtx_enable), '1, "CTRL read-back");
    env.seq.screen = cfg;
    if (filling != null) filling.screen = cfg;
  endtask

  // the settings after a write of one of the screen registers or CTRL
  static function umt_pkg::screen_cfg_t screen_after(umt_pkg::screen_cfg_t cfg, umt_reg_write_t write);
    case (write.address)
      umt_pkg::REG_SCREEN_THRESH: cfg.thresh = write.data[umt_pkg::THRESH_W-1:0];
      umt_pkg::REG_SCREEN_QUALITY: begin
        cfg.min_mean = write.data[7:0];
        cfg.zero_max = write.data[15:8];
        cfg.bal_band = write.data[23:16];
      end
      umt_pkg::REG_CTRL: cfg.dtx_enable = write.data[UMT_CTRL_DTX_EN];
      default: ;
    endcase
    return cfg;
  endfunction

  static function bit same_records(umt_pkg::rec_t a[$], umt_pkg::rec_t b[$]);
    if (a.size() != b.size()) return 1'b0;
    foreach (a[i]) if (a[i] != b[i]) return 1'b0;
    return 1'b1;
  endfunction

  static function bit screen_register(logic [15:0] address);
    return address inside {umt_pkg::REG_SCREEN_THRESH, umt_pkg::REG_SCREEN_QUALITY, umt_pkg::REG_CTRL};
  endfunction

  // LLRs of one DCI over the noise of its cell
  static function void place_dci(umt_pkg::coreset_t shape, umt_dci_tx tx, real esn0,
                                 ref byte values[$]);
    bit bits[$];
    int unsigned slots[$];
    real n0 = umt_encoder::esn0_to_n0(esn0);
    umt_encoder::encode(tx.payload, tx.rnti, tx.al, tx.cinit, bits);
    umt_encoder::candidate_slots(shape, tx.first_cce, tx.al, slots);
    foreach (bits[i]) begin
      int unsigned index = slots[i/umt_pkg::LLRS_PER_REG] * umt_pkg::LLRS_PER_REG +
          i % umt_pkg::LLRS_PER_REG;
      values[index] = umt_encoder::channel_llr(bits[i] ? -1 : 1, n0);
    end
  endfunction

  // LLR indices of a candidate's E bits in the cell's stream
  static function void dci_indices(umt_pkg::coreset_t shape, umt_dci_tx tx,
                                   ref int unsigned indices[$]);
    int unsigned slots[$];
    umt_encoder::candidate_slots(shape, tx.first_cce, tx.al, slots);
    indices.delete();
    for (int unsigned i = 0; i < slots.size() * umt_pkg::LLRS_PER_REG; i++)
      indices.push_back(slots[i/umt_pkg::LLRS_PER_REG] * umt_pkg::LLRS_PER_REG +
                        i % umt_pkg::LLRS_PER_REG);
  endfunction

  static function umt_dci_tx new_tx(int unsigned first_cce, umt_pkg::al_e al, int unsigned size,
                                    logic [15:0] rnti, logic [umt_pkg::CINIT_W-1:0] cinit);
    umt_dci_tx tx = new();
    tx.cell_id = 0;
    tx.first_cce = first_cce;
    tx.al = al;
    tx.dci_size = size;
    tx.rnti = rnti;
    tx.cinit = cinit;
    tx.ref_ok = 1'b0;
    repeat (size) tx.payload.push_back(1'($urandom));
    return tx;
  endfunction

  static function void random_pool(umt_slot_txn txn, int unsigned entries);
    logic [15:0] used[$];
    for (int unsigned r = 0; r < entries; r++) begin
      logic [15:0] value;
      do value = 16'($urandom_range(16'hFFEF, 1)); while (value inside {used});
      used.push_back(value);
      txn.pool[r] = '{valid: 1'b1, value: value};
    end
  endfunction

  // AL16 with every copy of some coded positions inverted at full scale, so the metric of
  // the true path is large; AL8 with part of its LLRs zero; a clean AL4 and an AL4 of noise
  function umt_slot_txn own_screen_slot();
    umt_slot_txn txn = new();
    umt_scl_model::code_t code;
    logic [umt_pkg::CINIT_W-1:0] cinit = umt_pkg::CINIT_W'($urandom_range(1007, 0));
    int unsigned size16 = $urandom_range(umt_pkg::MAX_A, 100);
    int unsigned size8 = $urandom_range(100, 20);
    int unsigned size4 = $urandom_range(60, 12);
    int unsigned inverted = $urandom_range(40, 8);
    int unsigned zeroed;
    int unsigned indices[$];
    bit flip[umt_pkg::MAX_N];
    bit bits[$];
    byte values[$];
    real n0 = umt_encoder::esn0_to_n0(NOISE_ESN0);
    umt_dci_tx tx;

    txn.name = "screen_own";
    txn.coreset[0] = plain_coreset(0, 32);
    random_pool(txn, 4);
    txn.rnti_set[0] = 16'h000F;
    txn.desc[0] = '{valid: 1'b1, two_sizes: 1'b0, cell_id: 0, rnti_set: 0, dci_size0: 8'(size16),
                    dci_size1: 0, cinit: cinit, cand_first: 0, cand_count: 1,
                    pbch: 1'b0, v_mask: 0};
    txn.desc[1] = '{valid: 1'b1, two_sizes: 1'b0, cell_id: 0, rnti_set: 0, dci_size0: 8'(size8),
                    dci_size1: 0, cinit: cinit, cand_first: 1, cand_count: 1,
                    pbch: 1'b0, v_mask: 0};
    txn.desc[2] = '{valid: 1'b1, two_sizes: 1'b0, cell_id: 0, rnti_set: 0, dci_size0: 8'(size4),
                    dci_size1: 0, cinit: cinit, cand_first: 2, cand_count: 2,
                    pbch: 1'b0, v_mask: 0};
    txn.cand[0] = '{first_cce: 8'd0, al: umt_pkg::AL16};
    txn.cand[1] = '{first_cce: 8'd16, al: umt_pkg::AL8};
    txn.cand[2] = '{first_cce: 8'd24, al: umt_pkg::AL4};
    txn.cand[3] = '{first_cce: 8'd28, al: umt_pkg::AL4};
    repeat (32 * umt_pkg::LLRS_PER_CCE) values.push_back(umt_encoder::channel_llr(0, n0));

    // repetition puts bit k on coded position k mod N
    tx = new_tx(0, umt_pkg::AL16, size16, txn.pool[0].value, cinit);
    txn.tx.push_back(tx);
    code = umt_scl_model::code_params(size16, umt_pkg::AL16);
    foreach (flip[i]) flip[i] = 1'b0;
    for (int unsigned n = 0; n < inverted; n++) flip[$urandom_range(code.n - 1, 0)] = 1'b1;
    umt_encoder::encode(tx.payload, tx.rnti, tx.al, tx.cinit, bits);
    dci_indices(txn.coreset[0], tx, indices);
    foreach (bits[i]) values[indices[i]] = ((bits[i] ^ flip[i % code.n]) != 0) ? -8'sd127 : 8'sd127;

    tx = new_tx(16, umt_pkg::AL8, size8, txn.pool[1].value, cinit);
    txn.tx.push_back(tx);
    place_dci(txn.coreset[0], tx, ZEROED_ESN0, values);
    dci_indices(txn.coreset[0], tx, indices);
    zeroed = indices.size() * $urandom_range(8, 2) / 100;
    indices.shuffle();
    for (int unsigned i = 0; i < zeroed; i++) values[indices[i]] = 0;

    tx = new_tx(24, umt_pkg::AL4, size4, txn.pool[2].value, cinit);
    txn.tx.push_back(tx);
    place_dci(txn.coreset[0], tx, CLEAN_ESN0, values);

    txn.set_cell_llrs(0, values);
    $display("screen_settings: own slot, AL16 DCI of A = %0d with %0d of %0d coded positions inverted, AL8 DCI with %0d LLRs zero",
             size16, inverted, code.n, zeroed);
    return txn;
  endfunction

  // slots of the case tables and of the own slot, each with its settings
  umt_slot_txn screen_plan[$];
  umt_pkg::screen_cfg_t screen_cfgs[$];
  int unsigned screen_slots[$];
  int unsigned screen_index;

  function void screen_schedule();
    string names[$] = '{"clipped", "css_uss_css", "css_uss_uss", "punct_al4", ""};
    names.shuffle();
    foreach (names[n]) begin
      umt_pkg::screen_cfg_t cfgs[$];
      umt_slot_txn base = null;
      cfgs.delete();
      if (names[n] != "") begin
        base = load_case(names[n]);
        if (base == null) return;
      end
      for (int test = 0; test < 4; test++) cfgs.push_back(screen_target(test));
      cfgs.push_back(screen_value(THRESH_MAX, 0, 255, 255, 1'b1));
      cfgs.push_back(screen_value(0, 255, 0, 0, 1'b1));
      cfgs.push_back(screen_random());
      cfgs.push_back(screen_value(0, $urandom_range(255, 0), $urandom_range(255, 0),
                                  $urandom_range(255, 0), 1'b0));
      cfgs.shuffle();
      foreach (cfgs[c]) begin
        screen_plan.push_back((base != null) ? base : own_screen_slot());
        screen_cfgs.push_back(cfgs[c]);
      end
    end
  endfunction

  // part one: settings fixed for a slot, records compared by the scoreboard
  task automatic screen_fixed();
    int unsigned rejected[4] = '{0, 0, 0, 0};
    int unsigned dcis = 0;
    int unsigned silent = 0;
    int unsigned full_reliability = 0;
    int unsigned largest_metric = 0;
    umt_slot_txn next;

    screen_schedule();
    if (failed) return;
    env.mem.aw_ready_percent = $urandom_range(100, 50);
    env.mem.w_ready_percent = $urandom_range(100, 50);
    env.mem.max_resp_delay = $urandom_range(12, 0);
    env.fw_min_delay = 10;
    env.fw_max_delay = 200;
    env.scoreboard.keep_records = 1'b1;
    bring_up(6);
    issue_slots = 1'b1;
    ring_check = 1'b1;
    write_coresets(screen_plan[0].coreset);
    commit_coresets(screen_plan[0].coreset, env.seq.hw_slot + 1);
    wait_ticks_apart(300);
    tick_slot();

    for (screen_index = 0; screen_index < screen_plan.size(); screen_index++) begin
      set_screen(screen_cfgs[screen_index]);
      late_tables(screen_plan[screen_index]);
      filling.tx = screen_plan[screen_index].tx;
      send_cell(0, screen_plan[screen_index].stream_llr[0]);
      if (screen_index + 1 < screen_plan.size()) begin
        next = screen_plan[screen_index+1];
        if (umt_slot_seq::coresets_differ(screen_plan[screen_index], next)) begin
          write_coresets(next.coreset);
          commit_coresets(next.coreset, env.seq.hw_slot + 1);
        end
      end
      screen_slots.push_back(filling.slot);
      $display("screen_settings: slot %0d, %s, %s", filling.slot, screen_plan[screen_index].name,
               screen_text(screen_cfgs[screen_index]));
      wait_ticks_apart(300);
      tick_slot();
      settle();
      if (failed) return;
    end

    // rejected matches as the DTX records show them, checked bit for bit by the scoreboard
    foreach (screen_slots[s]) begin
      umt_pkg::rec_t records[$];
      bit dtx_enable = screen_cfgs[s].dtx_enable;
      if (!env.scoreboard.kept.exists(screen_slots[s])) begin
        fail($sformatf("screen_settings: slot %0d has no records", screen_slots[s]));
        continue;
      end
      records = env.scoreboard.kept[screen_slots[s]];
      foreach (records[i]) begin
        umt_pkg::rec_hdr_t hdr = header(records[i]);
        if (hdr.rec_type == umt_pkg::REC_DCI) begin
          umt_pkg::rec_dci_t dci = umt_pkg::rec_dci_t'(records[i]);
          dcis++;
          if (dci.reliability == 8'd255) full_reliability++;
          if (int'(dci.metric) > largest_metric) largest_metric = int'(dci.metric);
        end else if (hdr.rec_type == umt_pkg::REC_DTX) begin
          umt_pkg::rec_dtx_t dtx = umt_pkg::rec_dtx_t'(records[i]);
          if (!dtx_enable) fail($sformatf("slot %0d: DTX record with DTX_EN clear", screen_slots[s]));
          for (int test = 0; test < 4; test++)
            if (dtx.crc_match && dtx.fail == 4'(1 << test)) rejected[test]++;
        end else if (hdr.rec_type == umt_pkg::REC_SLOT_END && !dtx_enable) begin
          umt_pkg::rec_slot_end_t slot_end = umt_pkg::rec_slot_end_t'(records[i]);
          silent += int'(slot_end.decodes) - int'(slot_end.dcis);
        end
      end
    end
    $display("screen_settings: %0d slots, %0d DCI records (%0d with reliability 255, largest metric %0d), CRC matches rejected by the metric, mean, zeros and balance test alone: %0d, %0d, %0d, %0d, %0d decodes silent with DTX_EN clear",
             screen_slots.size(), dcis, full_reliability, largest_metric, rejected[0], rejected[1],
             rejected[2], rejected[3], silent);
    for (int test = 0; test < 4; test++)
      if (rejected[test] == 0)
        fail($sformatf("screen_settings: no CRC match was rejected by screen test %0d alone", test));
    if (full_reliability == 0) fail("screen_settings: no DCI record with reliability 255");
    if (silent == 0) fail("screen_settings: no decode without a record while DTX_EN was clear");
    env.scoreboard.keep_records = 1'b0;
    ring_check = 1'b0;
  endtask

  // part two: settings rewritten while decodes are queued

  umt_slot_txn queue_plan;
  umt_job_entry_t round_jobs[$];
  umt_reg_write_t round_writes[$];
  umt_pkg::screen_cfg_t round_cfgs[$];
  umt_model round_model;
  umt_model_slot round_outcome[$];
  longint unsigned learned[$];
  int unsigned queue_round;
  int aim_shift = 2;
  int unsigned differing_before[3];
  int unsigned differing_after[3];
  int unsigned same_cycle_old;
  int unsigned same_cycle_new;
  bit aim_seen[int];
  int aim_offsets[$];
  int unsigned triggers[3];

  // seventeen decodes at AL16 to AL4, most of them with a DCI at a few dB
  function umt_slot_txn queue_slot();
    umt_slot_txn txn = new();
    logic [umt_pkg::CINIT_W-1:0] cinit = umt_pkg::CINIT_W'($urandom_range(1007, 0));
    int unsigned sizes[$];
    int unsigned next = 0;
    byte values[$];
    real n0 = umt_encoder::esn0_to_n0(NOISE_ESN0);

    txn.name = "screen_queue";
    txn.coreset[0] = plain_coreset(0, 64);
    random_pool(txn, 6);
    txn.rnti_set[0] = 16'h003F;
    repeat (5) begin
      int unsigned size;
      do size = $urandom_range(umt_pkg::MAX_A, 12); while (size inside {sizes});
      sizes.push_back(size);
    end
    txn.desc[0] = '{valid: 1'b1, two_sizes: 1'b1, cell_id: 0, rnti_set: 0, dci_size0: 8'(sizes[0]),
                    dci_size1: 8'(sizes[1]), cinit: cinit, cand_first: 0, cand_count: 2,
                    pbch: 1'b0, v_mask: 0};
    txn.cand[next++] = '{first_cce: 8'd0, al: umt_pkg::AL8};
    txn.cand[next++] = '{first_cce: 8'd8, al: umt_pkg::AL8};
    txn.desc[1] = '{valid: 1'b1, two_sizes: 1'b0, cell_id: 0, rnti_set: 0, dci_size0: 8'(sizes[2]),
                    dci_size1: 0, cinit: cinit, cand_first: 8'(next), cand_count: 4,
                    pbch: 1'b0, v_mask: 0};
    for (int i = 0; i < 4; i++) txn.cand[next++] = '{first_cce: 8'(16 + 4 * i), al: umt_pkg::AL4};
    txn.desc[2] = '{valid: 1'b1, two_sizes: 1'b1, cell_id: 0, rnti_set: 0, dci_size0: 8'(sizes[3]),
                    dci_size1: 8'(sizes[4]), cinit: cinit, cand_first: 8'(next), cand_count: 4,
                    pbch: 1'b0, v_mask: 0};
    for (int i = 0; i < 4; i++) txn.cand[next++] = '{first_cce: 8'(32 + 4 * i), al: umt_pkg::AL4};
    txn.desc[3] = '{valid: 1'b1, two_sizes: 1'b0, cell_id: 0, rnti_set: 0,
                    dci_size0: 8'(umt_pkg::MAX_A), dci_size1: 0, cinit: cinit,
                    cand_first: 8'(next), cand_count: 1, pbch: 1'b0, v_mask: 0};
    txn.cand[next++] = '{first_cce: 8'd48, al: umt_pkg::AL16};

    // a DCI on about three candidates of four, on one of its descriptor's sizes
    repeat (64 * umt_pkg::LLRS_PER_CCE) values.push_back(umt_encoder::channel_llr(0, n0));
    for (int d = 0; d < 4; d++) begin
      for (int i = 0; i < int'(txn.desc[d].cand_count); i++) begin
        umt_pkg::cand_t cand = txn.cand[int'(txn.desc[d].cand_first) + i];
        int unsigned size = (txn.desc[d].two_sizes && $urandom_range(1, 0) != 0) ?
            int'(txn.desc[d].dci_size1) : int'(txn.desc[d].dci_size0);
        umt_dci_tx tx;
        if ($urandom_range(3, 0) == 0) continue;
        tx = new_tx(int'(cand.first_cce), cand.al, size, txn.pool[$urandom_range(5, 0)].value, cinit);
        txn.tx.push_back(tx);
        place_dci(txn.coreset[0], tx, real'($urandom_range(90, 10)) / 10.0, values);
      end
    end
    txn.set_cell_llrs(0, values);
    return txn;
  endfunction

  function umt_slot_txn model_txn(umt_slot_txn plan, int unsigned slot, umt_pkg::screen_cfg_t cfg);
    umt_slot_txn txn = new();
    txn.slot = slot;
    txn.coreset = plan.coreset;
    copy_tables(txn, plan);
    txn.screen = cfg;
    txn.tables_applied = 1'b1;
    for (int c = 0; c < umt_pkg::NUM_CELLS; c++)
      if (plan.cell_streamed[c]) txn.set_cell_llrs(c, plan.stream_llr[c]);
    return txn;
  endfunction

  // the slot's jobs once count of them have been accepted, then one write
  task automatic write_after_jobs(int unsigned slot, int unsigned count, logic [15:0] address,
                                  logic [31:0] data);
    int unsigned waited = 0;
    do begin
      @(posedge sif.clk);
      umt_job_log::select(slot, round_jobs);
      waited++;
    end while (round_jobs.size() < count && waited < JOB_LIMIT);
    if (round_jobs.size() < count) begin
      fail($sformatf("screen_settings: slot %0d dispatched %0d decodes, waiting for %0d", slot,
                     round_jobs.size(), count));
      return;
    end
    wr_expect(address, data, 0, "screen write while decodes are queued");
  endtask

  // one write whose handshake is aimed at a job log cycle; reached is where it landed
  task automatic write_aimed(longint unsigned target, logic [15:0] address, logic [31:0] data,
                             output longint unsigned reached);
    int delay;
    logic [1:0] w_resp;
    logic [1:0] r_resp;
    logic [31:0] r_data;
    while (log_now + 1 + longint'(AIM_LEAD) < target) @(posedge sif.clk);
    delay = int'(longint'(target) - longint'(log_now + 1)) - aim_shift;
    if (delay < 0) delay = 0;
    raw_access(1'b1, address, data, 4'hF, delay, delay, 1'b0, 0, 0, w_resp, r_data, r_resp);
    wait_cycles(2);
    reached = reg_writes[$].cycle;
    aim_shift += int'(longint'(reached) - longint'(target));
    if (w_resp !== umt_pkg::AXI_RESP_OKAY)
      fail($sformatf("screen_settings: aimed write of %04h answered %0d", address, w_resp));
  endtask

  task automatic wait_slot_end(int unsigned slot);
    int unsigned waited = 0;
    while (!slot_end_read(slot) && waited < CLOSE_LIMIT) begin
      wait_cycles(200);
      waited += 200;
      fw_consume();
    end
    if (!slot_end_read(slot)) fail($sformatf("screen_settings: slot %0d did not close", slot));
  endtask

  function bit slot_end_read(int unsigned slot);
    foreach (got[i]) begin
      umt_pkg::rec_hdr_t hdr = header(got[i]);
      if (hdr.rec_type == umt_pkg::REC_SLOT_END && int'(hdr.slot) == slot) return 1'b1;
    end
    return 1'b0;
  endfunction

  // which register a write changes, as an index of the differing counts
  static function int write_kind(logic [15:0] address);
    case (address)
      umt_pkg::REG_SCREEN_THRESH: return 0;
      umt_pkg::REG_SCREEN_QUALITY: return 1;
      default: return 2;
    endcase
  endfunction

  // every decode's records under the settings in force at its job's handshake: a write
  // taken before that cycle applies, one taken after it does not, and one taken in the same
  // cycle may go either way
  function void check_round(int unsigned slot, umt_slot_txn plan, umt_pkg::screen_cfg_t start,
                            int aimed);
    umt_pkg::rec_t verdicts[$];
    umt_pkg::rec_t skips[$];
    umt_pkg::rec_t slot_end = '0;
    bit slot_end_seen = 1'b0;
    bit used[int];
    int unsigned order[$];
    umt_model_slot composite = new();
    int unsigned none[$];
    umt_pkg::rec_t expected_end;
    longint unsigned write_cycles[$];

    // settings after each write of the round
    round_writes.delete();
    foreach (reg_writes[w])
      if (reg_writes[w].cycle > log_tick && screen_register(reg_writes[w].address))
        round_writes.push_back(reg_writes[w]);
    round_cfgs.delete();
    round_cfgs.push_back(start);
    foreach (round_writes[w]) round_cfgs.push_back(screen_after(round_cfgs[w], round_writes[w]));
    round_outcome.delete();
    foreach (round_cfgs[c]) round_outcome.push_back(round_model.predict(model_txn(plan, slot, round_cfgs[c])));

    foreach (got[i]) begin
      umt_pkg::rec_hdr_t hdr = header(got[i]);
      if (int'(hdr.slot) != slot) continue;
      case (hdr.rec_type)
        umt_pkg::REC_DCI, umt_pkg::REC_DTX: verdicts.push_back(umt_scoreboard::without_seq(got[i]));
        umt_pkg::REC_SKIP: skips.push_back(umt_scoreboard::without_seq(got[i]));
        umt_pkg::REC_SLOT_END: begin
          slot_end = umt_scoreboard::without_seq(got[i]);
          slot_end_seen = 1'b1;
        end
        default: fail($sformatf("slot %0d: %s", slot, umt_scoreboard::describe(got[i])));
      endcase
    end
    if (!slot_end_seen) return;

    // skips do not depend on the settings
    if (skips.size() != round_outcome[0].skips.size())
      fail($sformatf("slot %0d: %0d SKIP records, model %0d", slot, skips.size(),
                     round_outcome[0].skips.size()));
    foreach (skips[i])
      if (i < round_outcome[0].skips.size() && skips[i] != round_outcome[0].skips[i])
        fail($sformatf("slot %0d skip %0d:\n  seen  %s\n  model %s", slot, i,
                       umt_scoreboard::describe(skips[i]),
                       umt_scoreboard::describe(round_outcome[0].skips[i])));

    umt_job_log::select(slot, round_jobs);
    round_outcome[0].dispatch_order(order);
    learned.delete();
    foreach (order[p]) learned.push_back(0);
    composite.slot = slot;
    composite.decoded = 1'b1;
    composite.skips = round_outcome[0].skips;
    composite.pairs = round_outcome[0].pairs;
    composite.merged = round_outcome[0].merged;
    composite.flags = round_outcome[0].flags;
    foreach (round_outcome[0].decodes[k]) composite.decodes.push_back(round_outcome[0].decodes[k]);

    foreach (order[p]) begin
      umt_model_decode dec = round_outcome[0].decodes[order[p]];
      int job = -1;
      int jobs_found = 0;
      int unsigned earlier = 0;
      int same = -1;
      int options[$];
      int applied = -1;
      options.delete();
      foreach (round_jobs[j])
        if (dec.same_pair(int'(round_jobs[j].job.cell_id), int'(round_jobs[j].job.first_cce),
                          round_jobs[j].job.al, int'(round_jobs[j].job.dci_size),
                          round_jobs[j].job.cinit)) begin
          job = j;
          jobs_found++;
        end
      if (jobs_found != 1) begin
        fail($sformatf("slot %0d: %s has %0d jobs", slot, dec.convert2string(), jobs_found));
        continue;
      end
      learned[p] = round_jobs[job].cycle - log_tick;
      foreach (round_writes[w]) begin
        if (round_writes[w].cycle < round_jobs[job].cycle) earlier = w + 1;
        if (round_writes[w].cycle == round_jobs[job].cycle) same = w;
      end
      options.push_back(earlier);
      if (same >= 0) options.push_back(same + 1);

      // records of the decode under each allowed setting, taken from the records seen
      foreach (options[o]) begin
        umt_model_decode candidate = round_outcome[options[o]].decodes[order[p]];
        int unsigned taken[$];
        taken.delete();
        foreach (candidate.records[r]) begin
          foreach (verdicts[v]) begin
            if (used.exists(v) || (v inside {taken}) || verdicts[v] != candidate.records[r]) continue;
            taken.push_back(v);
            break;
          end
        end
        if (taken.size() != candidate.records.size()) continue;
        foreach (taken[t]) used[taken[t]] = 1'b1;
        applied = options[o];
        composite.decodes[order[p]] = candidate;
        break;
      end
      if (applied < 0) begin
        fail($sformatf("slot %0d: %s, job in cycle %0d, gave records of none of the settings allowed (%s)",
                       slot, dec.convert2string(), round_jobs[job].cycle,
                       screen_text(round_cfgs[options[0]])));
        foreach (options[o])
          foreach (round_outcome[options[o]].decodes[order[p]].records[r])
            $display("  model %s", umt_scoreboard::describe(round_outcome[options[o]].decodes[order[p]].records[r]));
        continue;
      end
      if (same >= 0) begin
        if (applied == same) same_cycle_old++;
        else same_cycle_new++;
        $display("screen_settings: slot %0d, decode dispatched in the cycle of the write of %04h: %0s value applied, the two give %0s records",
                 slot, round_writes[same].address, (applied == same) ? "old" : "new",
                 same_records(round_outcome[same].decodes[order[p]].records,
                              round_outcome[same+1].decodes[order[p]].records) ?
                 "the same" : "different");
      end

      // writes whose old and new values give this decode different records
      foreach (round_writes[w]) begin
        if (same_records(round_outcome[w].decodes[order[p]].records,
                         round_outcome[w+1].decodes[order[p]].records))
          continue;
        if (round_writes[w].cycle < round_jobs[job].cycle) differing_after[write_kind(round_writes[w].address)]++;
        if (round_writes[w].cycle > round_jobs[job].cycle) differing_before[write_kind(round_writes[w].address)]++;
      end
      if (p == aimed && round_writes.size() == 1) begin
        int offset = int'(longint'(round_writes[0].cycle) - longint'(round_jobs[job].cycle));
        aim_seen[offset] = 1'b1;
        $display("screen_settings: slot %0d, write %0d cycles from the job of dispatch %0d, %0s value applied, records %0s",
                 slot, offset, p, (applied == 0) ? "old" : "new",
                 same_records(round_outcome[0].decodes[order[p]].records,
                              round_outcome[1].decodes[order[p]].records) ?
                 "the same" : "different");
      end
    end
    foreach (verdicts[v])
      if (!used.exists(v)) fail($sformatf("slot %0d: record of no decode:\n  seen  %s", slot,
                                          umt_scoreboard::describe(verdicts[v])));
    expected_end = composite.slot_end_record(none, 0);
    if (slot_end != expected_end)
      fail($sformatf("slot %0d end:\n  seen  %s\n  model %s", slot, umt_scoreboard::describe(slot_end),
                     umt_scoreboard::describe(expected_end)));
    $display("screen_settings: slot %0d, %0d writes while %0d decodes were queued: %0d verdict records, %0d SKIP",
             slot, round_writes.size(), order.size(), verdicts.size(), skips.size());
  endfunction

  // the queued decode that the aimed write targets: one whose records differ between the
  // two settings, and not the first dispatched
  function int aim_decode(umt_slot_txn plan, int unsigned slot, umt_pkg::screen_cfg_t start,
                          umt_pkg::screen_cfg_t changed);
    umt_model_slot old_outcome = round_model.predict(model_txn(plan, slot, start));
    umt_model_slot new_outcome = round_model.predict(model_txn(plan, slot, changed));
    int unsigned order[$];
    int choices[$];
    old_outcome.dispatch_order(order);
    foreach (order[p]) begin
      if (p == 0) continue;
      if (!same_records(old_outcome.decodes[order[p]].records, new_outcome.decodes[order[p]].records))
        choices.push_back(p);
    end
    if (choices.size() == 0) return -1;
    return choices[$urandom_range(choices.size() - 1, 0)];
  endfunction

  // one slot of the queue plan with the given settings at its start
  task automatic queue_start(umt_pkg::screen_cfg_t start, output int unsigned slot);
    set_screen(start);
    late_tables(queue_plan);
    send_cell(0, queue_plan.stream_llr[0]);
    wait_ticks_apart(300);
    slot = filling.slot;
    tick_slot();
    wait_cycles(2);
  endtask

  task automatic screen_queued();
    int unsigned slot;
    int unsigned decodes;
    umt_pkg::screen_cfg_t start;
    umt_pkg::screen_cfg_t changed;
    int target_decode;
    longint unsigned reached;
    umt_model_slot outcome;

    round_model = new();
    queue_plan = queue_slot();
    queue_plan.print();
    env.mem.aw_ready_percent = 100;
    env.mem.w_ready_percent = 100;
    env.mem.min_resp_delay = 2;
    env.mem.max_resp_delay = 2;
    env.fw_hold = 1'b1;
    env.seq.screen = screen_value(UMT_RESET_THRESH, UMT_RESET_MIN_MEAN, UMT_RESET_ZERO_MAX,
                                  UMT_RESET_BAL_BAND, 1'b1);
    bring_up(8);
    issue_slots = 1'b0;
    ring_check = 1'b1;
    got.delete();
    got_resp.delete();
    got_index.delete();
    write_coresets(queue_plan.coreset);
    commit_coresets(queue_plan.coreset, env.seq.hw_slot + 1);
    wait_ticks_apart(300);
    tick_slot();
    outcome = round_model.predict(model_txn(queue_plan, 0, env.seq.screen));
    decodes = outcome.decodes.size();

    // three writes, each after a random number of the slot's jobs
    for (queue_round = 0; queue_round < QUEUE_ROUNDS; queue_round++) begin
      triggers[0] = $urandom_range(decodes / 3, 1);
      triggers[1] = $urandom_range(2 * decodes / 3, triggers[0] + 1);
      triggers[2] = $urandom_range(decodes - 1, triggers[1] + 1);
      case (queue_round)
        0: start = screen_value(THRESH_MAX, 0, 255, 255, 1'b1);
        1: start = screen_value(0, 0, 255, 255, 1'b0);
        default: start = screen_random();
      endcase
      queue_start(start, slot);
      $display("screen_settings: slot %0d starts with %s, writes after jobs %0d, %0d and %0d",
               slot, screen_text(start), triggers[0], triggers[1], triggers[2]);
      case (queue_round)
        0: begin
          write_after_jobs(slot, triggers[0], umt_pkg::REG_SCREEN_THRESH, 0);
          write_after_jobs(slot, triggers[1], umt_pkg::REG_CTRL, umt_slot_seq::ctrl_word(1'b1, 1'b0));
          write_after_jobs(slot, triggers[2], umt_pkg::REG_SCREEN_THRESH, THRESH_MAX);
        end
        1: begin
          write_after_jobs(slot, triggers[0], umt_pkg::REG_CTRL, umt_slot_seq::ctrl_word(1'b1, 1'b1));
          write_after_jobs(slot, triggers[1], umt_pkg::REG_SCREEN_THRESH, THRESH_MAX);
          write_after_jobs(slot, triggers[2], umt_pkg::REG_SCREEN_QUALITY,
                           umt_slot_seq::quality_word(screen_value(0, 255, 0, 0, 1'b0)));
        end
        default: begin
          changed = screen_random();
          write_after_jobs(slot, triggers[0], umt_pkg::REG_SCREEN_QUALITY, umt_slot_seq::quality_word(changed));
          write_after_jobs(slot, triggers[1], umt_pkg::REG_SCREEN_THRESH, 32'(changed.thresh));
          write_after_jobs(slot, triggers[2], umt_pkg::REG_CTRL, umt_slot_seq::ctrl_word(1'b1, !start.dtx_enable));
        end
      endcase
      wait_slot_end(slot);
      if (failed) return;
      check_round(slot, queue_plan, start, -1);
    end

    // one THRESH write aimed at the handshake of a queued job, the timing of the last round
    // replayed with the same tables and LLRs
    start = screen_value(THRESH_MAX, 0, 255, 255, 1'b1);
    changed = start;
    changed.thresh = '0;
    target_decode = aim_decode(queue_plan, 0, start, changed);
    if (target_decode < 0) begin
      fail("screen_settings: no queued decode whose records depend on THRESH");
      return;
    end
    queue_start(start, slot);
    wait_slot_end(slot);
    check_round(slot, queue_plan, start, -1);
    aim_offsets = '{2, -2, 1, -1, 0};
    for (queue_round = 0; queue_round < AIM_ROUNDS; queue_round++) begin
      int offset;
      if (aim_offsets.size() == 0) begin
        if (aim_seen.exists(-1) && aim_seen.exists(0) && aim_seen.exists(1)) break;
        aim_offsets = '{-1, 0, 1};
      end
      offset = aim_offsets.pop_front();
      queue_start(start, slot);
      write_aimed(log_tick + learned[target_decode] + longint'(offset), umt_pkg::REG_SCREEN_THRESH,
                  0, reached);
      wait_slot_end(slot);
      if (failed) return;
      check_round(slot, queue_plan, start, target_decode);
    end
    $display("screen_settings: decodes on the side of a write where its value changes the records, before %0d %0d %0d, after %0d %0d %0d (THRESH, SCREEN_QUALITY, CTRL); writes in a job's cycle, old value %0d, new %0d",
             differing_before[0], differing_before[1], differing_before[2], differing_after[0],
             differing_after[1], differing_after[2], same_cycle_old, same_cycle_new);
    for (int kind = 0; kind < 3; kind++)
      if (kind != 1 && (differing_before[kind] == 0 || differing_after[kind] == 0))
        fail($sformatf("screen_settings: writes of %0s changed no decode's records on %0s side",
                       (kind == 0) ? "THRESH" : "DTX_EN",
                       (differing_before[kind] == 0) ? "the old" : "the new"));
    if (!(aim_seen.exists(-1) && aim_seen.exists(0) && aim_seen.exists(1)))
      fail($sformatf("screen_settings: aimed writes did not reach the cycles before, at and after a job (%0b %0b %0b)",
                     aim_seen.exists(-1), aim_seen.exists(0), aim_seen.exists(1)));
    fw_consume();
    env.fw_release(fw_index);
    ring_check = 1'b0;
  endtask

  task automatic screen_settings();
    screen_fixed();
    if (failed) return;
    expect_error(-1, "screen_settings, settings per slot");
    screen_queued();
    if (failed) return;
    expect_error(-1, "screen_settings, settings while decodes are queued");
  endtask

  // candidate window at the end of the table

  umt_slot_txn window_base;
  umt_slot_txn window_tables;
  longint unsigned window_offsets[$];

  // descriptor 0 runs from candidate 60 past the table's end, then a window past the end,
  // an empty one and a normal descriptor; then another clipped window of two sizes, a window
  // past the end with the largest count and a descriptor that merges into descriptor 0's
  // decodes in random order. The invalid descriptor comes last, so that a deadline can fall
  // after the last pair and before the walk ends.
  function umt_slot_txn window_slot(umt_slot_txn base, ref bit empty[umt_pkg::NUM_DESC]);
    umt_slot_txn txn = new();
    umt_pkg::desc_t css = base.desc[0];
    umt_pkg::desc_t uss = base.desc[1];
    umt_pkg::desc_t tail[$];
    int unsigned last = umt_pkg::NUM_CAND - 1;
    int invalid = 0;
    txn.coreset = base.coreset;
    txn.pool = base.pool;
    txn.rnti_set[0] = base.rnti_set[0];
    txn.rnti_set[1] = 16'($urandom);
    txn.cand[0] = '{first_cce: 8'd0, al: umt_pkg::AL4};
    txn.cand[1] = '{first_cce: 8'd8, al: umt_pkg::AL8};
    txn.cand[last-3] = '{first_cce: 8'd0, al: umt_pkg::AL4};
    txn.cand[last-2] = '{first_cce: 8'd8, al: umt_pkg::AL8};
    txn.cand[last-1] = '{first_cce: 8'd4, al: umt_pkg::AL4};
    txn.cand[last] = '{first_cce: 8'd12, al: umt_pkg::AL4};

    txn.desc[0] = css;
    txn.desc[0].cand_first = umt_pkg::CAND_W'(umt_pkg::NUM_CAND - 4);
    txn.desc[0].cand_count = 10;
    txn.desc[1] = css;
    txn.desc[1].cand_first = 8'd200;
    txn.desc[1].cand_count = umt_pkg::CAND_CNT_W'($urandom_range(8, 1));
    txn.desc[2] = css;
    txn.desc[2].cand_first = umt_pkg::CAND_W'($urandom_range(umt_pkg::NUM_CAND - 1, 0));
    txn.desc[2].cand_count = 0;
    txn.desc[3] = uss;
    txn.desc[3].cand_first = 0;
    txn.desc[3].cand_count = 2;

    tail.push_back(css);
    tail[0].two_sizes = 1'b1;
    tail[0].dci_size1 = 8'd20;
    tail[0].cand_first = umt_pkg::CAND_W'(umt_pkg::NUM_CAND - 2);
    tail[0].cand_count = '1;
    tail.push_back(css);
    tail[1].cand_first = umt_pkg::CAND_W'($urandom_range(255, (umt_pkg::NUM_CAND < 255) ? umt_pkg::NUM_CAND : 255));
    tail[1].cand_count = '1;
    tail.push_back(css);
    tail[2].valid = 1'b0;
    tail[2].cand_first = umt_pkg::CAND_W'(umt_pkg::NUM_CAND - 4);
    tail[2].cand_count = 4;
    tail.push_back(css);
    tail[3].rnti_set = 1;
    tail[3].cand_first = 0;
    tail[3].cand_count = 2;
    tail.shuffle();
    foreach (tail[t]) if (!tail[t].valid) invalid = t;
    tail.push_back(tail[invalid]);
    tail.delete(invalid);
    foreach (tail[t]) txn.desc[4+t] = tail[t];
    foreach (empty[d])
      empty[d] = !txn.desc[d].valid || int'(txn.desc[d].cand_first) >= umt_pkg::NUM_CAND ||
          txn.desc[d].cand_count == 0;
    txn.name = "cand_window_end";
    return txn;
  endfunction

  // (cell, first CCE, AL, size, c_init) of every pair the walk enumerates, with the table's
  // end clipping each window
  static function void window_pairs(umt_slot_txn txn, ref string keys[$]);
    keys.delete();
    foreach (txn.desc[d]) begin
      if (!txn.desc[d].valid) continue;
      for (int i = int'(txn.desc[d].cand_first);
           i < int'(txn.desc[d].cand_first) + int'(txn.desc[d].cand_count) && i < umt_pkg::NUM_CAND; i++)
        for (int s = 0; s <= int'(txn.desc[d].two_sizes); s++) begin
          keys.push_back($sformatf("%0d/%0d/%0d/%0d/%0h", txn.desc[d].cell_id, txn.cand[i].first_cce,
                                   txn.cand[i].al, (s != 0) ? int'(txn.desc[d].dci_size1) : int'(txn.desc[d].dci_size0),
                                   txn.desc[d].cinit));
        end
    end
  endfunction

  static function bit empty_desc(bit empty[umt_pkg::NUM_DESC], int d);
    return d < umt_pkg::NUM_DESC && empty[d];
  endfunction

  // the slot decoded in full: pairs of the clipped windows only, no record or job of an empty
  // window, and both DCIs reported by descriptor 0
  task automatic window_full(bit empty[umt_pkg::NUM_DESC]);
    int unsigned slot;
    string keys[$];
    bit unique_keys[string];
    umt_pkg::rec_t records[$];
    logic [umt_pkg::DESC_MASK_W-1:0] empty_mask = '0;
    umt_pkg::rec_slot_end_t slot_end;
    int unsigned found[$];

    foreach (empty[d]) empty_mask[d] = empty[d];
    window_pairs(window_tables, keys);
    foreach (keys[k]) unique_keys[keys[k]] = 1'b1;
    env.scoreboard.keep_records = 1'b1;
    late_tables(window_tables);
    send_case(window_base);
    wait_ticks_apart(300);
    slot = filling.slot;
    tick_slot();
    settle();
    if (!env.scoreboard.kept.exists(slot)) begin
      fail($sformatf("cand_window_end: slot %0d has no records", slot));
      return;
    end
    records = env.scoreboard.kept[slot];
    foreach (window_base.tx[t]) found.push_back(0);
    foreach (records[i]) begin
      umt_pkg::rec_hdr_t hdr = header(records[i]);
      umt_pkg::rec_dci_t dci = umt_pkg::rec_dci_t'(records[i]);
      case (hdr.rec_type)
        umt_pkg::REC_SLOT_END: slot_end = umt_pkg::rec_slot_end_t'(records[i]);
        umt_pkg::REC_DCI: begin
          if (dci.cand.desc != 0)
            fail($sformatf("cand_window_end: DCI record names descriptor %0d, not 0: %s", dci.cand.desc,
                           umt_scoreboard::describe(records[i])));
          foreach (window_base.tx[t])
            if (int'(dci.cand.first_cce) == window_base.tx[t].first_cce && dci.cand.al == window_base.tx[t].al &&
                dci.rnti == window_base.tx[t].rnti)
              found[t]++;
        end
        umt_pkg::REC_DTX: begin
          umt_pkg::rec_dtx_t dtx = umt_pkg::rec_dtx_t'(records[i]);
          if (empty_desc(empty, int'(dtx.cand.desc)) || (dtx.desc_mask & empty_mask) != 0)
            fail($sformatf("cand_window_end: DTX record of an empty window: %s",
                           umt_scoreboard::describe(records[i])));
        end
        default:
          fail($sformatf("cand_window_end: unexpected record %s", umt_scoreboard::describe(records[i])));
      endcase
    end
    $display("cand_window_end: slot %0d, %s", slot, umt_scoreboard::describe(records[records.size()-1]));
    if (int'(slot_end.pairs) != keys.size() || int'(slot_end.decodes) != unique_keys.num() ||
        int'(slot_end.merged) != keys.size() - unique_keys.num() || slot_end.skips != 0)
      fail($sformatf("cand_window_end: SLOT_END with %0d pairs, %0d decodes, %0d merged and %0d skips, expected %0d, %0d, %0d and 0",
                     slot_end.pairs, slot_end.decodes, slot_end.merged, slot_end.skips, keys.size(),
                     unique_keys.num(), keys.size() - unique_keys.num()));
    foreach (found[t])
      if (found[t] != 1)
        fail($sformatf("cand_window_end: %0d DCI records for %s", found[t], window_base.tx[t].convert2string()));
    umt_job_log::select(slot, round_jobs);
    if (round_jobs.size() != unique_keys.num())
      fail($sformatf("cand_window_end: %0d jobs for %0d decodes", round_jobs.size(), unique_keys.num()));
    foreach (round_jobs[j])
      if (empty_desc(empty, int'(round_jobs[j].job.desc)) || (round_jobs[j].job.desc_mask & empty_mask) != 0)
        fail($sformatf("cand_window_end: job of an empty window: %s",
                       umt_scoreboard::describe_job(round_jobs[j].job)));
    env.scoreboard.keep_records = 1'b0;
    expect_error(-1, "cand_window_end, slot decoded in full");
  endtask

  task automatic cand_window_end();
    bit empty[umt_pkg::NUM_DESC];
    int unsigned pair_cycles[$];
    int unsigned walk;
    int unsigned walk_pairs = 0;
    int unsigned partial = 0;
    int unsigned whole_cut = 0;
    int unsigned after = 0;
    longint unsigned measured;
    bit cut;
    int unsigned pairs_seen;
    int unsigned abort_records;

    window_base = load_case("css_uss_css");
    if (window_base == null) return;
    window_tables = window_slot(window_base, empty);
    window_tables.print();
    walk_timing(window_tables, pair_cycles, walk);
    foreach (window_tables.desc[d]) begin
      if (!window_tables.desc[d].valid || empty[d]) continue;
      if (int'(window_tables.desc[d].cand_first) + int'(window_tables.desc[d].cand_count) > umt_pkg::NUM_CAND)
        walk_pairs += (umt_pkg::NUM_CAND - int'(window_tables.desc[d].cand_first)) *
            (window_tables.desc[d].two_sizes ? 2 : 1);
      else walk_pairs += int'(window_tables.desc[d].cand_count) * (window_tables.desc[d].two_sizes ? 2 : 1);
    end
    $display("cand_window_end: %0d pairs, walk of %0d cycles", pair_cycles.size(), walk);
    if (walk_pairs != pair_cycles.size() || walk != 2 * umt_pkg::NUM_DESC + walk_pairs)
      fail($sformatf("cand_window_end: walk timing of %0d pairs and %0d cycles, the windows give %0d pairs",
                     pair_cycles.size(), walk, walk_pairs));

    env.seq.irq_enable = 3'b100;
    env.mem.aw_ready_percent = 100;
    env.mem.w_ready_percent = 100;
    env.fw_min_delay = 5;
    env.fw_max_delay = 40;
    bring_up(6);
    issue_slots = 1'b1;
    write_coresets(window_base.coreset);
    commit_coresets(window_base.coreset, env.seq.hw_slot + 1);
    wait_ticks_apart(300);
    tick_slot();
    window_full(empty);
    if (failed) return;

    // the deadline at every cycle of the walk and a few past it; the last slot decodes in full
    for (longint unsigned offset = 2; offset <= longint'(walk) + 8; offset++) window_offsets.push_back(offset);
    window_offsets.push_back(WINDOW_FULL_OFFSET);
    while (window_offsets.size() != 0) begin
      longint unsigned offset = window_offsets.pop_front();
      enum_deadline_slot(window_tables, window_base, offset, pair_cycles, walk, measured, cut,
                         pairs_seen, abort_records);
      $display("cand_window_end: deadline %0d cycles after the start, walk %0d cycles: %s, %0d of %0d pairs",
               measured, walk, cut ? "cut" : "not cut", pairs_seen, pair_cycles.size());
      if (offset == WINDOW_FULL_OFFSET && (cut || pairs_seen != pair_cycles.size() || abort_records != 0))
        fail($sformatf("cand_window_end: slot with a distant deadline: %0d of %0d pairs, %0d ABORT records",
                       pairs_seen, pair_cycles.size(), abort_records));
      if (cut && pairs_seen > 0 && pairs_seen < pair_cycles.size()) partial++;
      if (cut && pairs_seen == pair_cycles.size()) whole_cut++;
      if (!cut) after++;
      if (failed) return;
    end
    if (partial == 0) fail("cand_window_end: no deadline cut the walk between two pairs");
    if (whole_cut == 0) fail("cand_window_end: no deadline fell after the last pair and before the end of the enumeration");
    if (after == 0) fail("cand_window_end: no deadline fell after the end of the enumeration");
  endtask
endclass

`endif
