`include "umt_scl_model.svh"

module umt_screen_tb;
  import umt_pkg::*;

  localparam int unsigned NUM_JOBS = 10000;
  localparam int unsigned JOBS_PER_PHASE = 40;
  localparam int unsigned JOB_TIMEOUT = 5000;
  localparam longint unsigned MAX_CYCLES = 2000000;
  localparam int unsigned MAX_ERRORS = 20;
  localparam longint unsigned DCI_OFFER_CYCLES = 10;
  localparam longint unsigned DTX_OFFER_CYCLES = 8;
  localparam longint unsigned EMPTY_DONE_CYCLES = 8;
  localparam longint unsigned RECORD_SPACING = 2;
  localparam int unsigned RESET_PERCENT = 2;
  localparam longint REC_METRIC_MAX = (longint'(1) << PM_W) - 1;
  localparam longint METRIC_LIMIT_MAX = (longint'(1) << METRIC_W) - 1;
  localparam int unsigned NUM_TESTS = 4;
  localparam int unsigned PBCH_EVERY = 5;

  typedef enum int {
    READY_HIGH,
    READY_RANDOM,
    READY_LOW
  } ready_phase_e;

  // where a value lies against the bound of its screen test
  typedef enum int {
    KIND_PASS,
    KIND_FAIL,
    KIND_AT,
    KIND_PAST,
    KIND_LOW,
    KIND_HIGH
  } kind_e;

  // coverage bins per screen test
  typedef enum int {
    BIN_PASS,
    BIN_FAIL,
    BIN_AT,
    BIN_PAST
  } bin_e;

  class screen_job;
    int unsigned index;
    bit is_pbch;
    logic [V_W-1:0] v;
    logic [CINIT_W-1:0] n_id;
    screen_cfg_t cfg;
    al_e al;
    logic [ABS_SUM_W-1:0] abs_sum;
    logic [LLR_CNT_W-1:0] zero_count;
    logic [LLR_CNT_W-1:0] neg_count;
    logic [LLR_CNT_W-1:0] sat_count;
    logic [NUM_RNTI-1:0] match;
    logic [NUM_RNTI-1:0][PATH_W-1:0] best_path;
    metric_t [NUM_RNTI-1:0] best_metric;
    metric_t min_metric;
    logic [LIST_SIZE-1:0][MAX_A-1:0] payload;
    slot_t slot;
    logic [CELL_W-1:0] cell_id;
    logic [CCE_W-1:0] first_cce;
    logic [A_W-1:0] dci_size;
    logic [DESC_W-1:0] desc;
    logic [DESC_MASK_W-1:0] desc_mask;
    logic [NUM_RNTI-1:0][DESC_W-1:0] rnti_owner;
    logic [NUM_RNTI-1:0] rnti_multi;
    rnti_t [NUM_RNTI-1:0] rnti_value;
    logic cce_zero_any;
    logic cce_sat_any;
    ready_phase_e phase;
    int unsigned ready_low_cycles;
    int unsigned ready_percent;
    int unsigned reset_after;
    int unsigned reset_cycles;
    logic [NUM_RNTI-1:0] passed;
    bit dtx;
    rec_t expected[$];
  endclass

  logic clk = 1'b0;
  logic rst_n = 1'b1;
  longint unsigned cycle = 0;

  always #1 clk = ~clk;

  logic start;
  screen_cfg_t cfg;
  al_e al;
  logic pbch;
  logic [V_W-1:0] v;
  logic [CINIT_W-1:0] n_id;
  logic [ABS_SUM_W-1:0] abs_sum;
  logic [LLR_CNT_W-1:0] zero_count;
  logic [LLR_CNT_W-1:0] neg_count;
  logic [LLR_CNT_W-1:0] sat_count;
  logic [NUM_RNTI-1:0] match;
  logic [NUM_RNTI-1:0][PATH_W-1:0] best_path;
  metric_t [NUM_RNTI-1:0] best_metric;
  metric_t min_metric;
  logic [PATH_W-1:0] payload_path;
  logic [MAX_A-1:0] payload;
  slot_t slot;
  logic [CELL_W-1:0] cell_id;
  logic [CCE_W-1:0] first_cce;
  logic [A_W-1:0] dci_size;
  logic [DESC_W-1:0] desc;
  logic [DESC_MASK_W-1:0] desc_mask;
  logic [NUM_RNTI-1:0][DESC_W-1:0] rnti_owner;
  logic [NUM_RNTI-1:0] rnti_multi;
  rnti_t [NUM_RNTI-1:0] rnti_value;
  logic cce_zero_any;
  logic cce_sat_any;
  logic rec_valid;
  logic rec_ready;
  rec_t rec;
  logic busy;
  logic done;

  umt_screen dut (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .start_i       (start),
      .cfg_i         (cfg),
      .al_i          (al),
      .pbch_i        (pbch),
      .abs_sum_i     (abs_sum),
      .zero_count_i  (zero_count),
      .neg_count_i   (neg_count),
      .sat_count_i   (sat_count),
      .match_i       (match),
      .best_path_i   (best_path),
      .best_metric_i (best_metric),
      .min_metric_i  (min_metric),
      .payload_path_o(payload_path),
      .payload_i     (payload),
      .slot_i        (slot),
      .cell_i        (cell_id),
      .first_cce_i   (first_cce),
      .dci_size_i    (dci_size),
      .v_i           (v),
      .n_id_i        (n_id),
      .desc_i        (desc),
      .desc_mask_i   (desc_mask),
      .rnti_owner_i  (rnti_owner),
      .rnti_multi_i  (rnti_multi),
      .rnti_value_i  (rnti_value),
      .cce_zero_any_i(cce_zero_any),
      .cce_sat_any_i (cce_sat_any),
      .rec_valid_o   (rec_valid),
      .rec_ready_i   (rec_ready),
      .rec_o         (rec),
      .busy_o        (busy),
      .done_o        (done)
  );

  // umt_crc payload port
  logic [LIST_SIZE-1:0][MAX_A-1:0] payload_table;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      payload <= '0;
    end else begin
      payload <= payload_table[payload_path];
    end
  end

  // results

  int unsigned errors = 0;
  string first_error = "";
  bit finished = 1'b0;
  int unsigned jobs_started = 0;
  int unsigned jobs_done = 0;
  int unsigned dci_records = 0;
  int unsigned dtx_records = 0;
  int unsigned pbch_records = 0;
  int unsigned pbch_results[3];
  int unsigned pbch_reliable = 0;
  int unsigned pbch_other_lanes = 0;
  int unsigned empty_jobs = 0;
  int unsigned resets = 0;
  int unsigned held_offers = 0;
  int unsigned offers_with_ready_low = 0;
  int unsigned full_jobs = 0;
  int unsigned saturated_metrics = 0;
  int unsigned reliability_top = 0;
  int unsigned reliability_zero = 0;
  int unsigned sat_frac_top = 0;
  int unsigned al_jobs[5];
  int unsigned match_classes[4];
  int unsigned phase_jobs[3];
  int unsigned test_bins[NUM_TESTS][4];
  int unsigned dtx_fail_set[NUM_TESTS];
  int unsigned dtx_fail_clear[NUM_TESTS];
  longint unsigned shortest_spacing = 0;
  longint unsigned longest_spacing = 0;

  function automatic void fail(string reason);
    errors++;
    if (first_error == "") first_error = reason;
    if (errors <= 10) $display("ERROR: cycle %0d: %s", cycle, reason);
  endfunction

  task automatic finish_run(string cause);
    string missing;
    if (finished) return;
    finished = 1'b1;

    // coverage goals
    missing  = "";
    foreach (al_jobs[i]) if (al_jobs[i] == 0) missing = $sformatf("%s AL%0d", missing, 1 << i);
    foreach (match_classes[i]) begin
      if (match_classes[i] == 0) missing = $sformatf("%s match class %0d", missing, i);
    end
    foreach (phase_jobs[i]) if (phase_jobs[i] == 0) missing = $sformatf("%s phase %0d", missing, i);
    foreach (test_bins[t, b]) begin
      if (test_bins[t][b] == 0) missing = $sformatf("%s test %0d bin %0d", missing, t, b);
    end
    foreach (dtx_fail_set[t]) begin
      if (dtx_fail_set[t] == 0 || dtx_fail_clear[t] == 0) begin
        missing = $sformatf("%s DTX fail bit %0d", missing, t);
      end
    end
    if (dtx_records == 0) missing = {missing, " DTX record"};
    foreach (pbch_results[i]) begin
      if (pbch_results[i] == 0) missing = $sformatf("%s PBCH result %0d", missing, i);
    end
    if (pbch_reliable == 0) missing = {missing, " decoded PBCH with reliability above 0"};
    if (pbch_other_lanes == 0) missing = {missing, " PBCH job with other match lanes set"};
    if (empty_jobs == 0) missing = {missing, " job without record"};
    if (full_jobs == 0) missing = {missing, " 16 DCI records"};
    if (saturated_metrics == 0) missing = {missing, " saturated record metric"};
    if (reliability_top == 0) missing = {missing, " reliability 255"};
    if (reliability_zero == 0) missing = {missing, " reliability 0"};
    if (sat_frac_top == 0) missing = {missing, " saturated fraction 63"};
    if (held_offers == 0) missing = {missing, " held record"};
    if (resets == 0) missing = {missing, " reset in a job"};

    $display(
        "screen: %0d jobs started, %0d done, %0d DCI and %0d DTX records, %0d jobs without record",
        jobs_started, jobs_done, dci_records, dtx_records, empty_jobs);
    $display("screen: %0d PBCH records, %0d decoded, %0d CRC failed, %0d screened out",
             pbch_records, pbch_results[PBCH_DECODED], pbch_results[PBCH_CRC_FAILED],
             pbch_results[PBCH_SCREENED_OUT]);
    $display(
        "screen: jobs per AL %0d %0d %0d %0d %0d, per match class (none, one, several, all) %0d %0d %0d %0d",
        al_jobs[0], al_jobs[1], al_jobs[2], al_jobs[3], al_jobs[4], match_classes[0],
        match_classes[1], match_classes[2], match_classes[3]);
    foreach (test_bins[t]) begin
      $display("screen: test %0d pass %0d, fail %0d, at the bound %0d, one past it %0d", t,
               test_bins[t][BIN_PASS], test_bins[t][BIN_FAIL], test_bins[t][BIN_AT],
               test_bins[t][BIN_PAST]);
    end
    $display(
        "screen: %0d resets in a job, %0d cycles with a record held, %0d records offered with rec_ready_i low",
        resets, held_offers, offers_with_ready_low);
    $display("screen: unstalled DCI records offered %0d to %0d cycles apart", shortest_spacing,
             longest_spacing);

    if (missing != "") $display("screen: not reached:%s", missing);
    if (cause != "") begin
      $display("TEST screen FAILED: %s", cause);
    end else if (errors != 0) begin
      $display("TEST screen FAILED: %0d errors, first: %s", errors, first_error);
    end else if (missing != "") begin
      $display("TEST screen FAILED: not reached:%s", missing);
    end else begin
      $display("TEST screen PASSED");
    end
    $finish;
  endtask

  // stimulus helpers

  function automatic longint between(longint low, longint high);
    if (high <= low) return low;
    return low + longint'($urandom_range(0, 32'(high - low)));
  endfunction

  function automatic longint clip(longint value, longint low, longint high);
    if (value < low) return low;
    if (value > high) return high;
    return value;
  endfunction

  function automatic kind_e pick_kind(int unsigned pass_percent);
    int unsigned draw = $urandom_range(0, 99);
    if (draw < pass_percent) return KIND_PASS;
    draw = $urandom_range(0, 19);
    if (draw < 7) return KIND_FAIL;
    if (draw < 12) return KIND_AT;
    if (draw < 17) return KIND_PAST;
    if (draw < 18) return KIND_LOW;
    return KIND_HIGH;
  endfunction

  // a value in [low, high] on the chosen side of bound, the last passing value
  function automatic longint pick_value(longint low, longint high, longint bound, bit upper_passes,
                                        kind_e kind);
    longint value;
    case (kind)
      KIND_PASS: value = upper_passes ? between(bound, high) : between(low, bound);
      KIND_FAIL: value = upper_passes ? between(low, bound - 1) : between(bound + 1, high);
      KIND_AT:   value = bound;
      KIND_PAST: value = upper_passes ? bound - 1 : bound + 1;
      KIND_LOW:  value = low;
      default:   value = high;
    endcase
    return clip(value, low, high);
  endfunction

  function automatic logic [MAX_A-1:0] random_payload(int unsigned size);
    logic [MAX_A-1:0] bits;
    for (int unsigned i = 0; i < MAX_A; i += 32) bits[i+:32] = $urandom;
    for (int unsigned i = size; i < MAX_A; i++) bits[i] = 1'b0;
    return bits;
  endfunction

  function automatic logic [7:0] pick_setting(logic [7:0] reset_value);
    int unsigned draw = $urandom_range(0, 9);
    case (draw)
      0: return 8'd0;
      1: return 8'd255;
      2: return reset_value;
      default: return 8'($urandom);
    endcase
  endfunction

  // screen bounds of a job, as the decoding algorithm chapter gives them

  function automatic longint llrs(screen_job job);
    return longint'(LLRS_PER_CCE) << int'(job.al);
  endfunction

  function automatic longint last_passing_metric(screen_job job);
    return (longint'(job.cfg.thresh) * llrs(job)) / 16;
  endfunction

  function automatic longint first_passing_sum(screen_job job);
    return (longint'(job.cfg.min_mean) * llrs(job) + 3) / 4;
  endfunction

  function automatic longint last_passing_zeros(screen_job job);
    return (longint'(job.cfg.zero_max) * llrs(job)) / 256;
  endfunction

  // imbalance 2 neg_count - E is even, so the bounds are even values
  function automatic longint last_passing_imbalance(screen_job job);
    longint band = (longint'(job.cfg.bal_band) * llrs(job)) / 256;
    return band - (band % 2);
  endfunction

  function automatic longint imbalance_of(screen_job job);
    longint value = 2 * longint'(job.neg_count) - llrs(job);
    return (value < 0) ? -value : value;
  endfunction

  function automatic metric_t pick_metric(screen_job job, int unsigned pass_percent);
    longint limit = last_passing_metric(job);
    longint margin_top = longint'(255) << int'(job.al);
    int unsigned draw = $urandom_range(0, 9);
    case (draw)
      0: begin
        if (limit > REC_METRIC_MAX) return metric_t'(between(REC_METRIC_MAX + 1, limit));
        return metric_t'(between(REC_METRIC_MAX + 1, METRIC_LIMIT_MAX));
      end
      1: begin
        if (limit >= margin_top) return metric_t'(limit - margin_top + between(-1, 1));
        return metric_t'(between(0, limit));
      end
      default:
      return metric_t'(pick_value(0, METRIC_LIMIT_MAX, limit, 1'b0, pick_kind(pass_percent)));
    endcase
  endfunction

  function automatic screen_job make_job(int unsigned index);
    screen_job job = new();
    longint e;
    longint nonzero;
    longint imbalance;
    longint sat_top;
    longint sum_low;
    longint sum_high;
    int unsigned metric_pass;
    int unsigned draw;
    kind_e kind;

    job.index = index;
    job.al = (index % PBCH_EVERY == PBCH_EVERY - 1) ? AL8 : al_e'($urandom_range(0, 4));
    e = llrs(job);

    // settings
    draw = $urandom_range(0, 9);
    case (draw)
      0: job.cfg.thresh = '0;
      1: job.cfg.thresh = '1;
      2: job.cfg.thresh = THRESH_W'(48);
      3, 4, 5: job.cfg.thresh = THRESH_W'($urandom_range(1, 200));
      default: job.cfg.thresh = THRESH_W'($urandom);
    endcase
    job.cfg.min_mean = pick_setting(8'd8);
    job.cfg.zero_max = pick_setting(8'd64);
    job.cfg.bal_band = pick_setting(8'd128);
    job.cfg.dtx_enable = ($urandom_range(0, 9) < 6);

    // quality sums that a real set of E LLRs can give
    job.zero_count = LLR_CNT_W'(pick_value(0, e, last_passing_zeros(job), 1'b0, pick_kind(70)));
    nonzero = e - longint'(job.zero_count);
    kind = pick_kind(70);
    imbalance = pick_value(0, e, last_passing_imbalance(job), 1'b0, kind);
    if (imbalance % 2 != 0) imbalance += (kind == KIND_PASS) ? -1 : 1;
    job.neg_count =
        LLR_CNT_W'(($urandom_range(0, 1) != 0) ? (e + imbalance) / 2 : (e - imbalance) / 2);
    if (longint'(job.neg_count) > nonzero) job.neg_count = LLR_CNT_W'((e - imbalance) / 2);
    if (longint'(job.neg_count) > nonzero) job.neg_count = LLR_CNT_W'(nonzero);
    sat_top = ((longint'(63) << (10 + int'(job.al))) + 606) / 607;
    draw = $urandom_range(0, 5);
    case (draw)
      0: job.sat_count = '0;
      1: job.sat_count = LLR_CNT_W'(nonzero);
      2: job.sat_count = LLR_CNT_W'(clip(sat_top, 0, nonzero));
      3: job.sat_count = LLR_CNT_W'(clip(sat_top - 1, 0, nonzero));
      default: job.sat_count = LLR_CNT_W'(between(0, nonzero));
    endcase
    sum_low = 127 * longint'(job.sat_count) + nonzero - longint'(job.sat_count);
    sum_high = 127 * nonzero;
    job.abs_sum =
        ABS_SUM_W'(pick_value(sum_low, sum_high, first_passing_sum(job), 1'b1, pick_kind(70)));

    // crc results
    draw = $urandom_range(0, 99);
    if (draw < 15) job.match = '0;
    else if (draw < 40) job.match = NUM_RNTI'(1) << $urandom_range(0, NUM_RNTI - 1);
    else if (draw < 85) job.match = NUM_RNTI'($urandom);
    else job.match = '1;
    draw = $urandom_range(0, 3);
    case (draw)
      0: metric_pass = 97;
      1: metric_pass = 5;
      default: metric_pass = 60;
    endcase
    for (int unsigned r = 0; r < NUM_RNTI; r++) begin
      job.best_path[r]   = PATH_W'($urandom);
      job.best_metric[r] = pick_metric(job, metric_pass);
    end
    if (job.match != '0) begin
      longint smallest = METRIC_LIMIT_MAX;
      for (int unsigned r = 0; r < NUM_RNTI; r++) begin
        if (job.match[r] && longint'(job.best_metric[r]) < smallest) begin
          smallest = longint'(job.best_metric[r]);
        end
      end
      job.min_metric = metric_t'(($urandom_range(0, 1) != 0) ? smallest : between(0, smallest));
    end else begin
      job.min_metric = pick_metric(job, 50);
    end

    // record fields
    job.dci_size = (index % PBCH_EVERY == PBCH_EVERY - 1) ? A_W'(PBCH_A) :
        A_W'($urandom_range(MIN_A, MAX_A));
    for (int unsigned l = 0; l < LIST_SIZE; l++) begin
      job.payload[l] = random_payload(int'(job.dci_size));
    end
    job.slot = slot_t'($urandom);
    job.cell_id = CELL_W'($urandom);
    job.first_cce = CCE_W'($urandom);
    job.desc = DESC_W'($urandom);
    job.desc_mask = DESC_MASK_W'($urandom);
    for (int unsigned r = 0; r < NUM_RNTI; r++) begin
      job.rnti_owner[r] = DESC_W'($urandom);
      job.rnti_value[r] = rnti_t'($urandom);
    end
    job.rnti_multi = NUM_RNTI'($urandom);
    job.cce_zero_any = 1'($urandom);
    job.cce_sat_any = 1'($urandom);

    // a pbch job is AL8 with A = 32 and reads match lane 0 alone
    job.is_pbch = (index % PBCH_EVERY == PBCH_EVERY - 1);
    job.v = V_W'($urandom);
    job.n_id = ($urandom_range(0, 3) == 0) ? CINIT_W'($urandom) : CINIT_W'($urandom_range(0, 1007));

    // output side
    job.phase = ready_phase_e'((index / JOBS_PER_PHASE) % 3);
    job.ready_low_cycles = $urandom_range(12, 80);
    job.ready_percent = $urandom_range(10, 90);
    if (job.phase == READY_RANDOM && $urandom_range(0, 3) != 0) job.ready_low_cycles = 0;
    job.reset_after  = ($urandom_range(0, 99) < RESET_PERCENT) ? $urandom_range(1, 30) : 0;
    job.reset_cycles = $urandom_range(1, 3);
    return job;
  endfunction

  // expected records from the reference model

  function automatic umt_scl_model::quality_t quality_of(screen_job job);
    umt_scl_model::quality_t quality;
    quality.abs_sum = int'(job.abs_sum);
    quality.zero_count = int'(job.zero_count);
    quality.neg_count = int'(job.neg_count);
    quality.sat_count = int'(job.sat_count);
    return quality;
  endfunction

  function automatic rec_cand_t candidate_of(screen_job job, logic [DESC_W-1:0] owner);
    rec_cand_t cand;
    cand.cell_id = job.cell_id;
    cand.al = job.al;
    cand.first_cce = job.first_cce;
    cand.dci_size = job.dci_size;
    cand.desc = owner;
    return cand;
  endfunction

  function automatic void predict(screen_job job);
    umt_scl_model::screen_result_t result;
    rec_dci_t dci;
    rec_dtx_t dtx;

    job.expected.delete();
    job.passed = '0;
    job.dtx = 1'b0;
    if (job.is_pbch) begin
      predict_pbch(job);
      return;
    end
    for (int unsigned r = 0; r < NUM_RNTI; r++) begin
      if (!job.match[r]) continue;
      result = umt_scl_model::screen(job.cfg, job.al, int'(job.best_metric[r]), quality_of(job));
      if (result.fail != '0) continue;
      job.passed[r] = 1'b1;
      dci = '0;
      dci.hdr.rec_type = REC_DCI;
      dci.hdr.flag = job.rnti_multi[r];
      dci.hdr.slot = job.slot;
      dci.cand = candidate_of(job, job.rnti_owner[r]);
      dci.rnti_idx = RNTI_IDX_W'(r);
      dci.rnti = job.rnti_value[r];
      dci.metric = (longint'(job.best_metric[r]) > REC_METRIC_MAX) ? '1 : PM_W'(job.best_metric[r]);
      dci.reliability = RELIAB_W'(result.reliability);
      dci.sat_frac = SATFRAC_W'(result.sat_frac);
      dci.cce_zero_any = job.cce_zero_any;
      dci.cce_sat_any = job.cce_sat_any;
      dci.payload = job.payload[job.best_path[r]];
      job.expected.push_back(rec_t'(dci));
    end

    if (job.expected.size() == 0 && job.cfg.dtx_enable) begin
      result = umt_scl_model::screen(job.cfg, job.al, int'(job.min_metric), quality_of(job));
      job.dtx = 1'b1;
      dtx = '0;
      dtx.hdr.rec_type = REC_DTX;
      dtx.hdr.slot = job.slot;
      dtx.cand = candidate_of(job, job.desc);
      dtx.metric = job.min_metric;
      dtx.abs_sum = job.abs_sum;
      dtx.zero_count = job.zero_count;
      dtx.neg_count = job.neg_count;
      dtx.crc_match = |job.match;
      dtx.fail = result.fail;
      dtx.desc_mask = job.desc_mask;
      job.expected.push_back(rec_t'(dtx));
    end
  endfunction

  // one pbch record, screened with the winner's metric or the smallest one
  function automatic metric_t pbch_metric(screen_job job);
    return job.match[0] ? job.best_metric[0] : job.min_metric;
  endfunction

  function automatic void predict_pbch(screen_job job);
    umt_scl_model::screen_result_t result;
    rec_pbch_t want;
    metric_t metric = pbch_metric(job);
    result = umt_scl_model::screen(job.cfg, job.al, int'(metric), quality_of(job));
    want = '0;
    want.hdr.rec_type = REC_PBCH;
    want.hdr.slot = job.slot;
    want.cand = candidate_of(job, job.desc);
    want.metric = metric;
    want.abs_sum = job.abs_sum;
    want.zero_count = job.zero_count;
    want.neg_count = job.neg_count;
    want.fail = result.fail;
    want.desc_mask = job.desc_mask;
    want.v = job.v;
    want.sat_frac = SATFRAC_W'(result.sat_frac);
    want.cce_zero_any = job.cce_zero_any;
    want.cce_sat_any = job.cce_sat_any;
    want.n_id = job.n_id;
    if (!job.match[0]) begin
      want.result = PBCH_CRC_FAILED;
    end else if (result.fail != '0) begin
      want.result = PBCH_SCREENED_OUT;
    end else begin
      want.result = PBCH_DECODED;
      want.reliability = RELIAB_W'(result.reliability);
      want.payload = job.payload[job.best_path[0]][PBCH_A-1:0];
      job.passed[0] = 1'b1;
    end
    job.expected.push_back(rec_t'(want));
  endfunction

  // coverage of the stimulus against the bounds

  // bound is the last passing value and past the first failing one next to it
  function automatic void count_bin(int unsigned test, longint value, longint bound, longint past);
    bit passes = (past < bound) ? (value >= bound) : (value <= bound);
    if (passes) test_bins[test][BIN_PASS]++;
    else test_bins[test][BIN_FAIL]++;
    if (value == bound) test_bins[test][BIN_AT]++;
    if (value == past) test_bins[test][BIN_PAST]++;
  endfunction

  function automatic void count_job(screen_job job);
    int unsigned matched = $countones(job.match);
    longint metric_limit = last_passing_metric(job);
    umt_scl_model::screen_result_t result;

    al_jobs[job.al]++;
    phase_jobs[job.phase]++;
    if (job.is_pbch) begin
      rec_pbch_t want = rec_pbch_t'(job.expected[0]);
      pbch_results[want.result]++;
      if (want.result == PBCH_DECODED && want.reliability != '0) pbch_reliable++;
      if (job.match[NUM_RNTI-1:1] != '0) pbch_other_lanes++;
      count_bin(0, longint'(pbch_metric(job)), metric_limit, metric_limit + 1);
      return;
    end
    if (matched == 0) match_classes[0]++;
    else if (matched == 1) match_classes[1]++;
    else if (matched == NUM_RNTI) match_classes[3]++;
    else match_classes[2]++;
    count_bin(1, longint'(job.abs_sum), first_passing_sum(job), first_passing_sum(job) - 1);
    count_bin(2, longint'(job.zero_count), last_passing_zeros(job), last_passing_zeros(job) + 1);
    count_bin(3, imbalance_of(job), last_passing_imbalance(job), last_passing_imbalance(job) + 2);
    for (int unsigned r = 0; r < NUM_RNTI; r++) begin
      if (!job.match[r]) continue;
      count_bin(0, longint'(job.best_metric[r]), metric_limit, metric_limit + 1);
      if (!job.passed[r]) continue;
      result = umt_scl_model::screen(job.cfg, job.al, int'(job.best_metric[r]), quality_of(job));
      if (longint'(job.best_metric[r]) > REC_METRIC_MAX) saturated_metrics++;
      if (result.reliability == 255) reliability_top++;
      if (result.reliability == 0) reliability_zero++;
      if (result.sat_frac == 63) sat_frac_top++;
    end
    if (job.dtx) begin
      result = umt_scl_model::screen(job.cfg, job.al, int'(job.min_metric), quality_of(job));
      for (int unsigned t = 0; t < NUM_TESTS; t++) begin
        if (result.fail[t]) dtx_fail_set[t]++;
        else dtx_fail_clear[t]++;
      end
    end
    if (job.passed == '1) full_jobs++;
    if (job.expected.size() == 0) empty_jobs++;
  endfunction

  // record compare, first differing field

  `define UMT_TB_FIELD(label, field) \
    if (seen.field !== want.field) begin \
      return $sformatf("%s %0h, expected %0h", label, seen.field, want.field); \
    end

  function automatic string dci_difference(rec_t seen_bits, rec_t want_bits, screen_job job);
    rec_dci_t seen = rec_dci_t'(seen_bits);
    rec_dci_t want = rec_dci_t'(want_bits);
    `UMT_TB_FIELD("type", hdr.rec_type)
    `UMT_TB_FIELD("RNTI index", rnti_idx)
    `UMT_TB_FIELD("flag", hdr.flag)
    `UMT_TB_FIELD("sequence", hdr.seq)
    `UMT_TB_FIELD("slot", hdr.slot)
    `UMT_TB_FIELD("descriptor", cand.desc)
    `UMT_TB_FIELD("size", cand.dci_size)
    `UMT_TB_FIELD("first CCE", cand.first_cce)
    `UMT_TB_FIELD("AL", cand.al)
    `UMT_TB_FIELD("cell", cand.cell_id)
    `UMT_TB_FIELD("RNTI value", rnti)
    `UMT_TB_FIELD("metric", metric)
    `UMT_TB_FIELD("reliability", reliability)
    `UMT_TB_FIELD("saturated fraction", sat_frac)
    `UMT_TB_FIELD("all-zero flag", cce_zero_any)
    `UMT_TB_FIELD("saturated flag", cce_sat_any)
    `UMT_TB_FIELD("reserved bit", reserved)
    if (seen.payload !== want.payload) begin
      for (int unsigned l = 0; l < LIST_SIZE; l++) begin
        if (seen.payload === job.payload[l]) begin
          return
              $sformatf("payload of path %0d, expected path %0d", l, job.best_path[want.rnti_idx]);
        end
      end
      return $sformatf("payload differs in %0d bits", $countones(seen.payload ^ want.payload));
    end
    return "";
  endfunction

  function automatic string dtx_difference(rec_t seen_bits, rec_t want_bits);
    rec_dtx_t seen = rec_dtx_t'(seen_bits);
    rec_dtx_t want = rec_dtx_t'(want_bits);
    `UMT_TB_FIELD("type", hdr.rec_type)
    `UMT_TB_FIELD("flag", hdr.flag)
    `UMT_TB_FIELD("sequence", hdr.seq)
    `UMT_TB_FIELD("slot", hdr.slot)
    `UMT_TB_FIELD("descriptor", cand.desc)
    `UMT_TB_FIELD("size", cand.dci_size)
    `UMT_TB_FIELD("first CCE", cand.first_cce)
    `UMT_TB_FIELD("AL", cand.al)
    `UMT_TB_FIELD("cell", cand.cell_id)
    `UMT_TB_FIELD("metric", metric)
    `UMT_TB_FIELD("abs_sum", abs_sum)
    `UMT_TB_FIELD("zero_count", zero_count)
    `UMT_TB_FIELD("neg_count", neg_count)
    `UMT_TB_FIELD("CRC match", crc_match)
    `UMT_TB_FIELD("fail bits", fail)
    `UMT_TB_FIELD("descriptor mask", desc_mask)
    `UMT_TB_FIELD("reserved bits", reserved)
    return "";
  endfunction

  function automatic string pbch_difference(rec_t seen_bits, rec_t want_bits, screen_job job);
    rec_pbch_t seen = rec_pbch_t'(seen_bits);
    rec_pbch_t want = rec_pbch_t'(want_bits);
    `UMT_TB_FIELD("type", hdr.rec_type)
    `UMT_TB_FIELD("flag", hdr.flag)
    `UMT_TB_FIELD("sequence", hdr.seq)
    `UMT_TB_FIELD("slot", hdr.slot)
    `UMT_TB_FIELD("descriptor", cand.desc)
    `UMT_TB_FIELD("size", cand.dci_size)
    `UMT_TB_FIELD("first CCE", cand.first_cce)
    `UMT_TB_FIELD("AL", cand.al)
    `UMT_TB_FIELD("cell", cand.cell_id)
    `UMT_TB_FIELD("result", result)
    `UMT_TB_FIELD("metric", metric)
    `UMT_TB_FIELD("abs_sum", abs_sum)
    `UMT_TB_FIELD("zero_count", zero_count)
    `UMT_TB_FIELD("neg_count", neg_count)
    `UMT_TB_FIELD("fail bits", fail)
    `UMT_TB_FIELD("descriptor mask", desc_mask)
    `UMT_TB_FIELD("v", v)
    `UMT_TB_FIELD("saturated fraction", sat_frac)
    `UMT_TB_FIELD("all-zero flag", cce_zero_any)
    `UMT_TB_FIELD("saturated flag", cce_sat_any)
    `UMT_TB_FIELD("reliability", reliability)
    `UMT_TB_FIELD("N_ID", n_id)
    `UMT_TB_FIELD("reserved bit 123", reserved_lo)
    `UMT_TB_FIELD("reserved bits 191:181", reserved_hi)
    `UMT_TB_FIELD("reserved bit 223", reserved_nid)
    if (seen.payload !== want.payload) begin
      for (int unsigned l = 0; l < LIST_SIZE; l++) begin
        if (seen.payload === job.payload[l][PBCH_A-1:0]) begin
          return $sformatf("payload of path %0d, expected path %0d", l, job.best_path[0]);
        end
      end
      return $sformatf("payload differs in %0d bits", $countones(seen.payload ^ want.payload));
    end
    return "";
  endfunction

  `undef UMT_TB_FIELD

  // monitor, every check reads the values of the cycle at its rising edge

  screen_job pending;
  screen_job current;
  bit active = 1'b0;
  bit done_seen = 1'b0;
  bit offering = 1'b0;
  rec_t offered;
  int unsigned next_record = 0;
  longint unsigned start_cycle = 0;
  longint unsigned offer_cycle = 0;
  longint unsigned last_accept = 0;
  bit last_unstalled = 1'b0;

  function automatic string job_label();
    return $sformatf(
        "job %0d (AL%0d, %0d records)",
        current.index,
        1 << int'(current.al),
        current.expected.size()
    );
  endfunction

  task automatic check_start();
    if (busy) fail($sformatf("job %0d: busy_o high in its start cycle", pending.index));
    if (active)
      fail($sformatf("job %0d: started while job %0d is open", pending.index, current.index));
    current = pending;
    active = 1'b1;
    start_cycle = cycle;
    next_record = 0;
    offering = 1'b0;
    last_unstalled = 1'b0;
  endtask

  task automatic check_records();
    longint unsigned offset = cycle - start_cycle;
    longint unsigned first_offer;
    string difference;

    if (!rec_valid) begin
      if (offering)
        fail($sformatf(
             "%s: rec_valid_o dropped before record %0d was accepted", job_label(), next_record));
      offering = 1'b0;
      if (active && next_record == 0 && current.expected.size() != 0) begin
        first_offer = current.dtx ? DTX_OFFER_CYCLES : DCI_OFFER_CYCLES;
        if (offset == first_offer) begin
          fail($sformatf("%s: no record offered %0d cycles after start_i", job_label(), first_offer
               ));
        end
      end
      return;
    end

    if (!active || next_record >= current.expected.size()) begin
      fail($sformatf(
           "record of type %0d offered with none expected%s",
           rec[2:0],
           active ? {" in ", job_label()} : ""
           ));
      return;
    end

    if (offering) begin
      held_offers++;
      if (rec !== offered) begin
        fail($sformatf("%s: record %0d changed while held", job_label(), next_record));
      end
    end else begin
      if (next_record == 0) begin
        first_offer = current.dtx ? DTX_OFFER_CYCLES : DCI_OFFER_CYCLES;
        if (offset != first_offer) begin
          fail($sformatf(
               "%s: first record offered %0d cycles after start_i, expected %0d",
               job_label(),
               offset,
               first_offer
               ));
        end
      end else begin
        if (cycle - offer_cycle < RECORD_SPACING) begin
          fail($sformatf(
               "%s: records %0d and %0d offered %0d cycle apart",
               job_label(),
               next_record - 1,
               next_record,
               cycle - offer_cycle
               ));
        end
        if (last_unstalled) begin
          if (shortest_spacing == 0 || cycle - offer_cycle < shortest_spacing) begin
            shortest_spacing = cycle - offer_cycle;
          end
          if (cycle - offer_cycle > longest_spacing) longest_spacing = cycle - offer_cycle;
        end
      end
      if (!rec_ready) offers_with_ready_low++;
      if (current.is_pbch) begin
        difference = pbch_difference(rec, current.expected[next_record], current);
      end else if (current.dtx) begin
        difference = dtx_difference(rec, current.expected[next_record]);
      end else begin
        difference = dci_difference(rec, current.expected[next_record], current);
      end
      if (difference != "") begin
        fail($sformatf(
             "%s: %s record %0d: %s",
             job_label(),
             current.is_pbch ? "PBCH" : current.dtx ? "DTX" : "DCI",
             next_record,
             difference
             ));
      end
      offering = 1'b1;
      offered = rec;
      offer_cycle = cycle;
      last_unstalled = rec_ready;
    end

    if (rec_ready) begin
      offering = 1'b0;
      last_accept = cycle;
      if (current.is_pbch) pbch_records++;
      else if (current.dtx) dtx_records++;
      else dci_records++;
      next_record++;
    end
  endtask

  task automatic check_done();
    longint unsigned offset = cycle - start_cycle;
    int unsigned records;

    if (!active) begin
      if (done) fail("done_o without an open job");
      if (busy) fail("busy_o high without an open job");
      return;
    end
    records = current.expected.size();

    if (!done) begin
      if (offset > 0 && !busy)
        fail($sformatf("%s: busy_o low %0d cycles after start_i", job_label(), offset));
      if (records == 0 && offset == EMPTY_DONE_CYCLES) begin
        fail($sformatf("%s: no done_o %0d cycles after start_i", job_label(), EMPTY_DONE_CYCLES));
      end
      if (records != 0 && next_record == records && cycle == last_accept + 1) begin
        fail($sformatf("%s: no done_o in the cycle after the last record was accepted", job_label()
             ));
      end
      return;
    end

    if (records == 0 && offset != EMPTY_DONE_CYCLES) begin
      fail($sformatf(
           "%s: done_o %0d cycles after start_i, expected %0d",
           job_label(),
           offset,
           EMPTY_DONE_CYCLES
           ));
    end
    if (records != 0 && next_record != records) begin
      fail($sformatf("%s: done_o after %0d of %0d records", job_label(), next_record, records));
    end
    if (records != 0 && next_record == records && cycle != last_accept + 1) begin
      fail($sformatf(
           "%s: done_o %0d cycles after the last record was accepted",
           job_label(),
           cycle - last_accept
           ));
    end
    active = 1'b0;
    done_seen = 1'b1;
    jobs_done++;
  endtask

  always @(posedge clk) begin
    cycle = cycle + 1;
    if (!finished) begin
      if (!rst_n) begin
        if (rec_valid || busy || done) fail("an output is high during reset");
        active   = 1'b0;
        offering = 1'b0;
      end else begin
        if (start) check_start();
        check_records();
        check_done();
      end
      if (cycle > MAX_CYCLES) finish_run($sformatf("cycle watchdog after %0d cycles", cycle));
    end
  end

  // driver, inputs change at the falling edge

  bit ready_level;
  int unsigned ready_left;

  task automatic drive_sampled_random();
    cfg.thresh = THRESH_W'($urandom);
    cfg.min_mean = 8'($urandom);
    cfg.zero_max = 8'($urandom);
    cfg.bal_band = 8'($urandom);
    cfg.dtx_enable = 1'($urandom);
    al = al_e'($urandom_range(0, 4));
    pbch = 1'($urandom);
    abs_sum = ABS_SUM_W'($urandom);
    zero_count = LLR_CNT_W'($urandom);
    neg_count = LLR_CNT_W'($urandom);
    sat_count = LLR_CNT_W'($urandom);
    match = NUM_RNTI'($urandom);
    for (int unsigned r = 0; r < NUM_RNTI; r++) best_metric[r] = metric_t'($urandom);
    min_metric = metric_t'($urandom);
  endtask

  task automatic drive_held_random();
    slot = slot_t'($urandom);
    cell_id = CELL_W'($urandom);
    first_cce = CCE_W'($urandom);
    dci_size = A_W'($urandom);
    v = V_W'($urandom);
    n_id = CINIT_W'($urandom);
    desc = DESC_W'($urandom);
    desc_mask = DESC_MASK_W'($urandom);
    for (int unsigned r = 0; r < NUM_RNTI; r++) begin
      rnti_owner[r] = DESC_W'($urandom);
      rnti_value[r] = rnti_t'($urandom);
      best_path[r]  = PATH_W'($urandom);
    end
    rnti_multi   = NUM_RNTI'($urandom);
    cce_zero_any = 1'($urandom);
    cce_sat_any  = 1'($urandom);
  endtask

  task automatic drive_sampled(screen_job job);
    cfg = job.cfg;
    al = job.al;
    pbch = job.is_pbch;
    abs_sum = job.abs_sum;
    zero_count = job.zero_count;
    neg_count = job.neg_count;
    sat_count = job.sat_count;
    match = job.match;
    best_metric = job.best_metric;
    min_metric = job.min_metric;
  endtask

  task automatic drive_held(screen_job job);
    slot = job.slot;
    cell_id = job.cell_id;
    first_cce = job.first_cce;
    dci_size = job.dci_size;
    v = job.v;
    n_id = job.n_id;
    desc = job.desc;
    desc_mask = job.desc_mask;
    rnti_owner = job.rnti_owner;
    rnti_multi = job.rnti_multi;
    rnti_value = job.rnti_value;
    best_path = job.best_path;
    cce_zero_any = job.cce_zero_any;
    cce_sat_any = job.cce_sat_any;
  endtask

  function automatic logic ready_for(screen_job job, int unsigned offset);
    if (offset == 0) begin
      ready_level = 1'b0;
      ready_left  = job.ready_low_cycles;
    end
    case (job.phase)
      READY_HIGH: return 1'b1;
      READY_RANDOM: begin
        if (offset < job.ready_low_cycles) return 1'b0;
        return $urandom_range(0, 99) < job.ready_percent;
      end
      default: begin
        if (ready_left == 0) begin
          ready_level = !ready_level;
          ready_left  = ready_level ? $urandom_range(1, 4) : $urandom_range(5, 60);
        end
        ready_left--;
        return ready_level;
      end
    endcase
  endfunction

  task automatic idle_cycle();
    start = 1'b0;
    drive_sampled_random();
    drive_held_random();
    rec_ready = 1'($urandom);
  endtask

  function automatic int unsigned pick_gap();
    int unsigned draw = $urandom_range(0, 99);
    if (draw < 50) return 0;
    if (draw < 85) return $urandom_range(1, 3);
    return $urandom_range(4, 20);
  endfunction

  initial begin
    int unsigned seed;
    bit positioned;
    bit after_reset;
    screen_job job;

    if (!$value$plusargs("UMT_SEED=%d", seed)) seed = 1;
    void'($urandom(seed));

    // the reset falls after time zero, so the asynchronous reset sees its edge
    #0.5;
    rst_n = 1'b0;
    payload_table = '0;
    idle_cycle();
    repeat (3) begin
      @(negedge clk);
      idle_cycle();
    end
    @(negedge clk);
    positioned  = 1'b1;
    after_reset = 1'b1;

    for (int unsigned index = 0; index < NUM_JOBS && errors < MAX_ERRORS; index++) begin
      job = make_job(index);
      predict(job);
      count_job(job);

      // gap, the first job after a reset starts in the first cycle out of reset
      if (!after_reset) begin
        repeat (pick_gap()) begin
          if (!positioned) @(negedge clk);
          positioned = 1'b0;
          idle_cycle();
        end
      end
      if (!positioned) @(negedge clk);
      positioned = 1'b0;
      if (after_reset) rst_n = 1'b1;
      after_reset = 1'b0;

      // start cycle
      pending = job;
      done_seen = 1'b0;
      payload_table = job.payload;
      start = 1'b1;
      drive_sampled(job);
      drive_held(job);
      rec_ready = ready_for(job, 0);
      jobs_started++;

      // until done_o, or a reset in the job
      for (int unsigned offset = 1;; offset++) begin
        @(negedge clk);
        if (done_seen || errors >= MAX_ERRORS) break;
        if (offset > JOB_TIMEOUT) begin
          finish_run($sformatf("job %0d: no done_o within %0d cycles", index, JOB_TIMEOUT));
          break;
        end
        if (offset == job.reset_after) begin
          rst_n = 1'b0;
          resets++;
          idle_cycle();
          repeat (job.reset_cycles - 1) begin
            @(negedge clk);
            idle_cycle();
          end
          @(negedge clk);
          after_reset = 1'b1;
          break;
        end
        start = 1'b0;
        drive_sampled_random();
        rec_ready = ready_for(job, offset);
      end
      positioned = 1'b1;
    end

    idle_cycle();
    repeat (4) @(negedge clk);
    finish_run("");
  end

  // time watchdog, in case the cycle monitor itself stops
  initial begin
    #(4 * MAX_CYCLES);
    finish_run("watchdog");
  end

  umt_unit_guard #(
      .NAME("screen")
  ) u_guard ();
endmodule
