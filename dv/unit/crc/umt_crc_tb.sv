`include "umt_scl_model.svh"

module umt_crc_tb;
  import umt_pkg::*;

  localparam int unsigned NUM_JOBS = 3000;
  localparam int unsigned PBCH_EVERY = 4;
  localparam int unsigned DONE_CYCLES = 28;
  localparam int unsigned TIMEOUT_CYCLES = 1000000;
  localparam int unsigned IL_MAX_K = 164;
  localparam logic [23:0] CRC24C_TAPS = 24'hB2B117;
  localparam int unsigned METRIC_TOP = (1 << METRIC_W) - 1;

  typedef enum int {
    SLOT_CODEWORD,
    SLOT_BIT_ERROR,
    SLOT_HIGH_BYTE,
    SLOT_OTHER_RNTI,
    SLOT_RANDOM,
    SLOT_LEADING_ONES
  } slot_kind_e;

  typedef enum int {
    METRIC_SPREAD,
    METRIC_FEW,
    METRIC_SATURATED,
    METRIC_SMALL,
    METRIC_EQUAL
  } metric_kind_e;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #1 clk = ~clk;

  logic start;
  logic [K_W-1:0] k;
  logic [A_W-1:0] a;
  logic pbch;
  logic [LIST_SIZE-1:0] surv_active;
  metric_t [LIST_SIZE-1:0] surv_metric;
  logic [LIST_SIZE-1:0][MAX_K-1:0] surv_bits;
  logic [NUM_RNTI-1:0] rnti_mask;
  rnti_t [NUM_RNTI-1:0] rnti_value;
  logic busy;
  logic done;
  logic [NUM_RNTI-1:0] match;
  logic [NUM_RNTI-1:0][PATH_W-1:0] best_path;
  metric_t [NUM_RNTI-1:0] best_metric;
  metric_t best_overall_metric;
  logic [PATH_W-1:0] payload_path;
  logic [MAX_A-1:0] payload;

  umt_crc dut (
      .clk_i                (clk),
      .rst_ni               (rst_n),
      .start_i              (start),
      .k_i                  (k),
      .a_i                  (a),
      .pbch_i               (pbch),
      .surv_active_i        (surv_active),
      .surv_metric_i        (surv_metric),
      .surv_bits_i          (surv_bits),
      .rnti_mask_i          (rnti_mask),
      .rnti_value_i         (rnti_value),
      .busy_o               (busy),
      .done_o               (done),
      .match_o              (match),
      .best_path_o          (best_path),
      .best_metric_o        (best_metric),
      .best_overall_metric_o(best_overall_metric),
      .payload_path_i       (payload_path),
      .payload_o            (payload)
  );

  class crc_job;
    bit is_pbch;
    int unsigned a_bits;
    int unsigned k_bits;
    bit junk_above_k;
    metric_kind_e metric_kind;
    umt_scl_model::scl_result_t survivors;
    metric_t reported[LIST_SIZE];
    metric_t inactive_metric[LIST_SIZE];
    slot_kind_e kind[LIST_SIZE];
    logic [MAX_A-1:0] sent_payload[LIST_SIZE];
    int unsigned sent_rnti[LIST_SIZE];
    logic [MAX_K-1:0] drive_bits[LIST_SIZE];
    logic [NUM_RNTI-1:0] mask;
    rnti_t value[NUM_RNTI];

    // expected
    umt_scl_model::rnti_result_t decision;
    metric_t overall;
  endclass

  int unsigned num_jobs = 0;
  int unsigned num_errors = 0;
  string first_error = "";
  int unsigned k_seen[int unsigned];
  int unsigned matched_rntis = 0;
  int unsigned multi_path_rntis = 0;
  int unsigned tie_rntis = 0;
  int unsigned payload_reads = 0;
  int unsigned resets = 0;
  int unsigned back_to_back = 0;
  int unsigned kind_count[6] = '{default: 0};
  int unsigned pbch_jobs = 0;
  int unsigned pbch_matched = 0;
  int unsigned pbch_ties = 0;

  function automatic void fail(string reason);
    num_errors++;
    if (first_error == "") first_error = reason;
    if (num_errors <= 20) $display("ERROR: %s", reason);
  endfunction

  // random helpers

  function automatic int unsigned pick(int unsigned range);
    return $urandom_range(0, range - 1);
  endfunction

  function automatic logic [MAX_K-1:0] random_bits();
    logic [MAX_K-1:0] value;
    for (int unsigned i = 0; i < MAX_K; i += 32) value[i+:32] = $urandom;
    return value;
  endfunction

  function automatic int unsigned k_of(int unsigned a_bits);
    return ((a_bits < 12) ? 12 : a_bits) + CRC_W;
  endfunction

  // encoder

  function automatic void il_pattern(input int unsigned k_bits, output int unsigned pattern[$]);
    pattern.delete();
    for (int unsigned i = 0; i < IL_MAX_K; i++) begin
      int unsigned entry = umt_model_tables::IL_PATTERN[i];
      if (entry >= IL_MAX_K - k_bits) pattern.push_back(entry - (IL_MAX_K - k_bits));
    end
  endfunction

  // c'_k = c_pattern(k), mask goes onto the 24 parity bits, p_0 in bit 23
  function automatic logic [MAX_K-1:0] encode(int unsigned a_bits, logic [MAX_A-1:0] payload,
                                              logic [23:0] parity_mask, bit leading_ones = 1'b1);
    int unsigned k_bits = k_of(a_bits);
    int unsigned pattern[$];
    logic [MAX_K-1:0] block = '0;
    logic [MAX_K-1:0] interleaved = '0;
    logic [23:0] lfsr = '0;

    for (int unsigned i = 0; i < a_bits; i++) block[i] = payload[i];

    for (int unsigned i = 0; i < 24 + k_bits - CRC_W; i++) begin
      logic in_bit = (i < 24) ? leading_ones : block[i-24];
      logic feedback = lfsr[23] ^ in_bit;
      lfsr = lfsr << 1;
      if (feedback) lfsr ^= CRC24C_TAPS;
    end
    lfsr ^= parity_mask;
    for (int unsigned i = 0; i < CRC_W; i++) block[k_bits-CRC_W+i] = lfsr[23-i];

    il_pattern(k_bits, pattern);
    for (int unsigned i = 0; i < k_bits; i++) interleaved[i] = block[pattern[i]];
    return interleaved;
  endfunction

  // job generation

  function automatic void make_pool(crc_job job);
    int unsigned count = (pick(4) == 0) ? NUM_RNTI : 1 + pick(NUM_RNTI);
    int unsigned order[NUM_RNTI];
    foreach (order[i]) order[i] = i;
    order.shuffle();
    job.mask = '0;
    for (int unsigned i = 0; i < count; i++) job.mask[order[i]] = 1'b1;

    foreach (job.value[r]) begin
      int unsigned other = pick(NUM_RNTI);
      unique case (pick(16))
        0: job.value[r] = 16'h0000;
        1: job.value[r] = 16'hFFFF;
        2, 3: job.value[r] = (other < r) ? job.value[other] : rnti_t'($urandom);
        4, 5: job.value[r] = (other < r) ? job.value[other] ^ (rnti_t'(1) << pick(16)) :
                                           rnti_t'($urandom);
        default: job.value[r] = rnti_t'($urandom);
      endcase
    end
  endfunction

  function automatic void make_metrics(crc_job job);
    int unsigned few[3];
    int unsigned offset;
    job.metric_kind = metric_kind_e'(pick(5));
    foreach (few[i]) few[i] = pick(8);
    unique case (job.metric_kind)
      METRIC_SPREAD: offset = $urandom_range(0, METRIC_TOP);
      METRIC_FEW: offset = pick(1 << 12);
      METRIC_SATURATED: offset = METRIC_TOP - pick(1 << PM_W);
      default: offset = 0;
    endcase
    job.survivors.offset = metric_t'(offset);
    foreach (job.survivors.metric[l]) begin
      unique case (job.metric_kind)
        METRIC_SPREAD, METRIC_SATURATED: job.survivors.metric[l] = pm_t'($urandom);
        METRIC_FEW: job.survivors.metric[l] = pm_t'(few[pick(3)]);
        METRIC_SMALL: job.survivors.metric[l] = pm_t'(pick(16));
        default: job.survivors.metric[l] = pm_t'(few[0]);
      endcase
      if (!job.survivors.active[l]) job.survivors.metric[l] = '0;
      job.reported[l] = metric_t'(umt_scl_model::reported_metric(job.survivors, l));
      job.inactive_metric[l] = (pick(2) == 0) ? metric_t'(pick(4)) : metric_t'($urandom);
    end
  endfunction

  function automatic crc_job make_job(int unsigned a_bits);
    crc_job job = new();
    int unsigned sent[$];
    int unsigned unmasked[$];
    int unsigned num_active = 1 + pick(LIST_SIZE);

    job.a_bits = a_bits;
    job.k_bits = k_of(a_bits);
    job.junk_above_k = (pick(2) == 0);
    make_pool(job);

    // slot 0 and num_active - 1 others, contiguous in half the jobs like the decoder gives
    job.survivors.active = '0;
    if (pick(2) == 0) begin
      for (int unsigned l = 0; l < num_active; l++) job.survivors.active[l] = 1'b1;
    end else begin
      int unsigned order[LIST_SIZE - 1];
      foreach (order[i]) order[i] = i + 1;
      order.shuffle();
      job.survivors.active[0] = 1'b1;
      for (int unsigned i = 0; i + 1 < num_active; i++) job.survivors.active[order[i]] = 1'b1;
    end
    make_metrics(job);

    // one to three RNTIs are sent, several slots may carry the same one
    for (int unsigned r = 0; r < NUM_RNTI; r++) if (!job.mask[r]) unmasked.push_back(r);
    repeat (1 + pick(3)) begin
      int unsigned r;
      do r = pick(NUM_RNTI); while (!job.mask[r]);
      sent.push_back(r);
    end

    for (int unsigned l = 0; l < LIST_SIZE; l++) begin
      logic [MAX_A-1:0] payload;
      logic [23:0] parity_mask;
      int unsigned r = sent[pick(sent.size())];
      int unsigned roll = pick(20);
      slot_kind_e kind;
      if (roll < 8) kind = SLOT_CODEWORD;
      else if (roll < 11) kind = SLOT_BIT_ERROR;
      else if (roll < 13) kind = SLOT_HIGH_BYTE;
      else if (roll < 15) kind = SLOT_OTHER_RNTI;
      else kind = SLOT_RANDOM;

      payload = random_bits();
      for (int unsigned i = a_bits; i < MAX_A; i++) payload[i] = 1'b0;
      parity_mask = {8'h00, job.value[r]};
      if (kind == SLOT_HIGH_BYTE) parity_mask[23:16] = 8'(1 + pick(255));
      if (kind == SLOT_OTHER_RNTI) begin
        parity_mask[15:0] = (unmasked.size() > 0 && pick(2) == 0) ?
            job.value[unmasked[pick(unmasked.size())]] : rnti_t'($urandom);
      end

      job.kind[l] = kind;
      job.sent_rnti[l] = r;
      job.sent_payload[l] = payload;
      job.survivors.info[l] = encode(a_bits, payload, parity_mask);
      if (kind == SLOT_BIT_ERROR) begin
        int unsigned position = pick(job.k_bits);
        job.survivors.info[l][position] = !job.survivors.info[l][position];
      end
      if (kind == SLOT_RANDOM) job.survivors.info[l] = random_bits();
      for (int unsigned i = job.k_bits; i < MAX_K; i++) job.survivors.info[l][i] = 1'b0;

      job.drive_bits[l] = job.survivors.info[l];
      if (job.junk_above_k) begin
        logic [MAX_K-1:0] junk = random_bits();
        for (int unsigned i = job.k_bits; i < MAX_K; i++) job.drive_bits[l][i] = junk[i];
      end
      if (job.survivors.active[l]) kind_count[kind]++;
    end
    return job;
  endfunction

  // expected results from the model, with checks of the encoder against it

  function automatic void predict(crc_job job);
    umt_pkg::rnti_entry_t pool[NUM_RNTI];
    foreach (pool[r]) begin
      pool[r].valid = 1'b1;
      pool[r].value = job.value[r];
    end
    job.decision = umt_scl_model::rnti_decide(job.k_bits, job.survivors, job.mask, pool);

    job.overall = METRIC_TOP;
    for (int unsigned l = 0; l < LIST_SIZE; l++) begin
      if (job.survivors.active[l] && job.reported[l] < job.overall) job.overall = job.reported[l];
    end

    for (int unsigned l = 0; l < LIST_SIZE; l++) begin
      logic [23:0] sent = {8'h00, job.value[job.sent_rnti[l]]};
      if (!job.survivors.active[l]) continue;
      if (job.kind[l] == SLOT_CODEWORD) begin
        if (job.decision.syndrome[l] !== sent) begin
          fail($sformatf("encoder: A %0d slot %0d syndrome %06h, model, sent %06h", job.a_bits,
                         l, job.decision.syndrome[l], sent));
        end
        for (int unsigned i = 0; i < job.a_bits; i++) begin
          if (job.decision.block[l][i] !== job.sent_payload[l][i]) begin
            fail($sformatf("encoder: A %0d slot %0d payload bit %0d differs from the model",
                           job.a_bits, l, i));
            break;
          end
        end
      end
      if (job.kind[l] == SLOT_BIT_ERROR && job.decision.syndrome[l] === sent) begin
        fail($sformatf("encoder: A %0d slot %0d single bit error leaves the syndrome",
                       job.a_bits, l));
      end
    end

    for (int unsigned r = 0; r < NUM_RNTI; r++) begin
      int unsigned hits = 0;
      int unsigned ties = 0;
      if (!job.decision.match[r]) continue;
      matched_rntis++;
      for (int unsigned l = 0; l < LIST_SIZE; l++) begin
        if (!job.survivors.active[l] || job.decision.syndrome[l] != {8'h00, job.value[r]}) continue;
        hits++;
        if (job.reported[l] == job.reported[job.decision.path[r]]) ties++;
      end
      if (hits > 1) multi_path_rntis++;
      if (ties > 1) tie_rntis++;
    end
  endfunction

  // pbch jobs: A = 32, a CRC over the block alone, a match on a zero syndrome

  function automatic crc_job make_pbch_job();
    crc_job job = make_job(PBCH_A);
    job.is_pbch = 1'b1;
    for (int unsigned l = 0; l < LIST_SIZE; l++) begin
      logic [MAX_A-1:0] payload = random_bits();
      int unsigned roll = pick(20);
      slot_kind_e kind;
      if (job.survivors.active[l]) kind_count[job.kind[l]]--;
      if (roll < 8) kind = SLOT_CODEWORD;
      else if (roll < 11) kind = SLOT_BIT_ERROR;
      else if (roll < 13) kind = SLOT_HIGH_BYTE;
      else if (roll < 15) kind = SLOT_LEADING_ONES;
      else kind = SLOT_RANDOM;
      for (int unsigned i = PBCH_A; i < MAX_A; i++) payload[i] = 1'b0;
      job.kind[l] = kind;
      job.sent_payload[l] = payload;
      case (kind)
        SLOT_HIGH_BYTE: job.survivors.info[l] = encode(PBCH_A, payload, 24'(1 + pick((1 << 24) - 1)),
                                                      1'b0);
        SLOT_LEADING_ONES: job.survivors.info[l] = encode(PBCH_A, payload, 24'h0, 1'b1);
        SLOT_RANDOM: job.survivors.info[l] = random_bits();
        default: job.survivors.info[l] = encode(PBCH_A, payload, 24'h0, 1'b0);
      endcase
      if (kind == SLOT_BIT_ERROR) begin
        int unsigned position = pick(PBCH_K);
        job.survivors.info[l][position] = !job.survivors.info[l][position];
      end
      for (int unsigned i = PBCH_K; i < MAX_K; i++) job.survivors.info[l][i] = 1'b0;
      job.drive_bits[l] = job.survivors.info[l];
      if (job.junk_above_k) begin
        logic [MAX_K-1:0] junk = random_bits();
        for (int unsigned i = PBCH_K; i < MAX_K; i++) job.drive_bits[l][i] = junk[i];
      end
      if (job.survivors.active[l]) kind_count[kind]++;
    end
    return job;
  endfunction

  // syndrome of c_0 to c_55 with no leading ones, s_0 in bit 23
  function automatic void pbch_syndrome(input logic [MAX_K-1:0] decided,
                                        output logic [MAX_K-1:0] block,
                                        output logic [23:0] syndrome);
    int unsigned pattern[$];
    logic [23:0] lfsr = '0;
    il_pattern(PBCH_K, pattern);
    block = '0;
    for (int unsigned i = 0; i < PBCH_K; i++) block[pattern[i]] = decided[i];
    for (int unsigned i = 0; i < PBCH_K; i++) begin
      logic feedback = lfsr[23] ^ block[i];
      lfsr = lfsr << 1;
      if (feedback) lfsr ^= CRC24C_TAPS;
    end
    syndrome = lfsr;
  endfunction

  function automatic void predict_pbch(crc_job job);
    int unsigned hits = 0;
    int unsigned ties = 0;
    job.decision.match = '0;
    foreach (job.decision.path[r]) job.decision.path[r] = 0;
    job.overall = METRIC_TOP;
    for (int unsigned l = 0; l < LIST_SIZE; l++) begin
      pbch_syndrome(job.survivors.info[l], job.decision.block[l], job.decision.syndrome[l]);
      if (!job.survivors.active[l]) continue;
      if (job.reported[l] < job.overall) job.overall = job.reported[l];
      if (job.kind[l] == SLOT_CODEWORD) begin
        if (job.decision.syndrome[l] != '0) begin
          fail($sformatf("encoder: PBCH slot %0d syndrome %06h", l, job.decision.syndrome[l]));
        end
        for (int unsigned i = 0; i < PBCH_A; i++) begin
          if (job.decision.block[l][i] !== job.sent_payload[l][i]) begin
            fail($sformatf("encoder: PBCH slot %0d payload bit %0d differs", l, i));
            break;
          end
        end
      end
      if (job.decision.syndrome[l] != '0) continue;
      if (!job.decision.match[0] || job.reported[l] < job.reported[job.decision.path[0]]) begin
        job.decision.match[0] = 1'b1;
        job.decision.path[0] = l;
      end
    end
    for (int unsigned l = 0; l < LIST_SIZE; l++) begin
      if (!job.survivors.active[l] || job.decision.syndrome[l] != '0) continue;
      hits++;
      if (job.reported[l] == job.reported[job.decision.path[0]]) ties++;
    end
    if (hits > 0) pbch_matched++;
    if (ties > 1) pbch_ties++;
  endfunction

  // drive

  function automatic void drive_job(crc_job job);
    k = K_W'(job.k_bits);
    a = A_W'(job.a_bits);
    pbch = job.is_pbch;
    surv_active = job.survivors.active;
    for (int unsigned l = 0; l < LIST_SIZE; l++) begin
      surv_metric[l] = job.survivors.active[l] ? job.reported[l] : job.inactive_metric[l];
      surv_bits[l] = job.drive_bits[l];
    end
    rnti_mask = job.mask;
    foreach (rnti_value[r]) rnti_value[r] = job.value[r];
  endfunction

  // random valid-looking job for the cycles that start_i does not sample
  function automatic void drive_junk();
    int unsigned a_bits = 1 + pick(MAX_A);
    k = K_W'(k_of(a_bits));
    a = A_W'(a_bits);
    pbch = $urandom_range(0, 1);
    if (pbch) begin
      k = K_W'(PBCH_K);
      a = A_W'(PBCH_A);
    end
    surv_active = LIST_SIZE'($urandom) | LIST_SIZE'(1);
    for (int unsigned l = 0; l < LIST_SIZE; l++) begin
      surv_metric[l] = metric_t'($urandom);
      surv_bits[l] = random_bits();
    end
    rnti_mask = NUM_RNTI'($urandom);
    foreach (rnti_value[r]) rnti_value[r] = rnti_t'($urandom);
  endfunction

  function automatic void drive_idle_cycle();
    drive_junk();
    payload_path = PATH_W'($urandom);
  endfunction

  // checks

  function automatic void check_results(crc_job job, string when);
    string label = $sformatf("job %0d A %0d K %0d %s", num_jobs, job.a_bits, job.k_bits, when);
    if (match !== job.decision.match) begin
      fail($sformatf("%s: match %04h, expected %04h", label, match, job.decision.match));
    end
    for (int unsigned r = 0; r < NUM_RNTI; r++) begin
      int unsigned path = job.decision.path[r];
      if (!job.decision.match[r]) continue;
      if (best_path[r] !== PATH_W'(path)) begin
        fail($sformatf("%s: RNTI %0d best path %0d, expected %0d", label, r, best_path[r], path));
      end
      if (best_metric[r] !== job.reported[path]) begin
        fail($sformatf("%s: RNTI %0d best metric %0d, expected %0d", label, r, best_metric[r],
                       job.reported[path]));
      end
    end
    if (best_overall_metric !== job.overall) begin
      fail($sformatf("%s: best overall metric %0d, expected %0d", label, best_overall_metric,
                     job.overall));
    end
  endfunction

  function automatic logic [MAX_A-1:0] expected_payload(crc_job job, int unsigned l);
    logic [MAX_A-1:0] value = '0;
    for (int unsigned i = 0; i < job.a_bits; i++) value[i] = job.decision.block[l][i];
    return value;
  endfunction

  // one job, with a payload walk, an idle gap or a reset after it

  typedef enum int {
    AFTER_WALK,
    AFTER_GAP,
    AFTER_NOTHING,
    AFTER_RESET
  } ending_e;

  task automatic run_job(crc_job job, ending_e ending);
    int unsigned reset_cycle = 1 + pick(DONE_CYCLES + 2);
    string label = $sformatf("job %0d A %0d K %0d", num_jobs, job.a_bits, job.k_bits);

    if (job.is_pbch) begin
      predict_pbch(job);
      pbch_jobs++;
    end else begin
      predict(job);
    end
    k_seen[job.k_bits]++;

    // start cycle, the caller is at the negedge
    drive_job(job);
    payload_path = PATH_W'($urandom);
    start = 1'b1;

    // start to done, or to a reset in mid-job
    for (int unsigned cycle = 1; cycle <= DONE_CYCLES; cycle++) begin
      @(negedge clk);
      start = 1'b0;
      drive_idle_cycle();
      if (ending == AFTER_RESET && cycle == reset_cycle) begin
        reset_in_job(label);
        return;
      end
      if (done !== (cycle == DONE_CYCLES)) begin
        fail($sformatf("%s: done_o is %b %0d cycles after start_i", label, done, cycle));
      end
      if (cycle < DONE_CYCLES && busy !== 1'b1) begin
        fail($sformatf("%s: busy_o is %b %0d cycles after start_i", label, busy, cycle));
      end
    end
    check_results(job, "at done");

    // results hold while the payloads are read
    if (ending == AFTER_WALK) begin
      int unsigned order[$];
      for (int unsigned l = 0; l < LIST_SIZE; l++) if (job.survivors.active[l]) order.push_back(l);
      order.shuffle();
      if (pick(2) == 0) order.push_back(order[0]);
      foreach (order[i]) begin
        @(negedge clk);
        drive_junk();
        payload_path = PATH_W'(order[i]);
        if (i > 0) check_payload(job, order[i-1], label);
        check_held(job, label);
      end
      @(negedge clk);
      drive_idle_cycle();
      check_payload(job, order[order.size()-1], label);
      check_held(job, label);
    end else if (ending == AFTER_GAP) begin
      repeat (1 + pick(6)) begin
        @(negedge clk);
        drive_idle_cycle();
        check_held(job, label);
      end
    end else begin
      back_to_back++;
    end

    if (ending == AFTER_RESET) begin
      @(negedge clk);
      drive_idle_cycle();
      reset_in_job(label);
      return;
    end

    // the next start comes in the cycle after this one
    @(negedge clk);
    drive_idle_cycle();
    check_held(job, label);
  endtask

  function automatic void check_payload(crc_job job, int unsigned l, string label);
    logic [MAX_A-1:0] want = expected_payload(job, l);
    payload_reads++;
    if (payload !== want) begin
      fail($sformatf("%s: payload of slot %0d is %035h, expected %035h", label, l, payload, want));
    end
    if (job.kind[l] == SLOT_CODEWORD && want !== job.sent_payload[l]) begin
      fail($sformatf("%s: model payload of slot %0d differs from the encoder input", label, l));
    end
  endfunction

  function automatic void check_held(crc_job job, string label);
    if (done !== 1'b0) fail($sformatf("%s: done_o high again before the next start_i", label));
    if (busy !== 1'b0) fail($sformatf("%s: busy_o high after done_o", label));
    check_results(job, "held");
  endfunction

  // reset asserted between clock edges, then the next start in the first cycle after it
  task automatic reset_in_job(string label);
    resets++;
    @(posedge clk);
    #0.5;
    rst_n = 1'b0;
    #0.2;
    if (done !== 1'b0 || busy !== 1'b0) begin
      fail($sformatf("%s: done_o %b busy_o %b in reset", label, done, busy));
    end
    repeat (1 + pick(3)) begin
      @(negedge clk);
      drive_idle_cycle();
      start = ($urandom_range(0, 1) == 1);
      if (done !== 1'b0 || busy !== 1'b0) begin
        fail($sformatf("%s: done_o %b busy_o %b in reset", label, done, busy));
      end
    end
    @(negedge clk);
    start = 1'b0;
    rst_n = 1'b1;
  endtask

  initial begin
    int unsigned seed;
    int unsigned sizes[$];
    if (!$value$plusargs("UMT_SEED=%d", seed)) seed = 1;
    void'($urandom(seed));

    start = 1'b0;
    drive_idle_cycle();
    repeat (3) @(negedge clk);
    if (done !== 1'b0 || busy !== 1'b0) fail("done_o or busy_o high in reset");
    rst_n = 1'b1;

    while (num_jobs < NUM_JOBS) begin
      if (sizes.size() == 0) begin
        for (int unsigned a_bits = MIN_A; a_bits <= MAX_A; a_bits++) sizes.push_back(a_bits);
        sizes.shuffle();
      end
      begin
        crc_job job;
        int unsigned roll;
        ending_e ending;
        if (num_jobs % PBCH_EVERY == PBCH_EVERY - 1) job = make_pbch_job();
        else job = make_job(sizes.pop_front());
        roll = pick(64);
        if (roll == 0) ending = AFTER_RESET;
        else if (roll < 40) ending = AFTER_WALK;
        else if (roll < 52) ending = AFTER_GAP;
        else ending = AFTER_NOTHING;
        run_job(job, ending);
        num_jobs++;
      end
    end

    // every K from 36 to 164
    for (int unsigned k_bits = MIN_K; k_bits <= MAX_K; k_bits++) begin
      if (!k_seen.exists(k_bits)) fail($sformatf("K %0d never ran", k_bits));
    end

    $display("crc: %0d jobs, %0d K values, %0d resets in mid-job, %0d back to back", num_jobs,
             k_seen.num(), resets, back_to_back);
    $display("crc: %0d matched RNTIs, %0d matched by several paths, %0d decided on a metric tie",
             matched_rntis, multi_path_rntis, tie_rntis);
    $display("crc: active slots carried %0d codewords, %0d single bit errors, %0d nonzero high bytes, %0d other RNTIs, %0d random",
             kind_count[SLOT_CODEWORD], kind_count[SLOT_BIT_ERROR], kind_count[SLOT_HIGH_BYTE],
             kind_count[SLOT_OTHER_RNTI], kind_count[SLOT_RANDOM]);
    $display("crc: %0d payloads read", payload_reads);
    $display("crc: %0d PBCH jobs, %0d with a zero syndrome, %0d decided on a metric tie, %0d slots with the leading ones",
             pbch_jobs, pbch_matched, pbch_ties, kind_count[SLOT_LEADING_ONES]);
    if (num_errors == 0 && (matched_rntis == 0 || tie_rntis == 0 || payload_reads == 0)) begin
      fail("the jobs reached no match, tie or payload read");
    end
    if (num_errors == 0 && (pbch_matched == 0 || pbch_ties == 0 ||
                            kind_count[SLOT_LEADING_ONES] == 0)) begin
      fail("the PBCH jobs reached no match, tie or codeword with the leading ones");
    end
    if (num_errors == 0) $display("TEST crc PASSED");
    else $display("TEST crc FAILED: %0d errors, first: %s", num_errors, first_error);
    $finish;
  end

  initial begin
    repeat (TIMEOUT_CYCLES) @(posedge clk);
    $display("TEST crc FAILED: timeout after %0d cycles", TIMEOUT_CYCLES);
    $finish;
  end

  umt_unit_guard #(
      .NAME("crc")
  ) u_guard ();
endmodule
