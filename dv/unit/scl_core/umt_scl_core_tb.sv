`include "umt_scl_model.svh"

module umt_scl_core_tb;
  import umt_pkg::*;

  localparam int unsigned TIMEOUT_CYCLES = 20000;
  localparam int unsigned RANDOM_CASES = 24;
  localparam int unsigned CH_LANES = MAX_N / NUM_SUBBLOCKS;
  localparam int unsigned BUDGET_LARGE = 1400;
  localparam int unsigned BUDGET_SMALL = 1700;
  localparam int unsigned VERDICT_CYCLES = 55;

  typedef enum int {
    LLR_UNIFORM,
    LLR_TIES,
    LLR_ZERO,
    LLR_SATURATED,
    LLR_CODEWORD,
    LLR_NOISY_CODEWORD
  } llr_kind_e;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  longint unsigned cycle = 0;

  always #1 clk = ~clk;

  always @(posedge clk) cycle <= cycle + 1;

  logic start;
  logic [3:0] n_log2;
  logic [K_W-1:0] k;
  logic [MAX_N-1:0] frozen;
  node_class_e [NODE_IDS-1:0] node_class;
  logic abort_next;
  logic abort;

  // the core is told of an abort one cycle ahead, as the engine does from the slot tick
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      abort <= 1'b0;
    end else begin
      abort <= abort_next;
    end
  end
  logic ch_we;
  logic [N_IDX_W-1:0] ch_idx;
  llr_t [CH_LANES-1:0] ch_llr;
  logic busy;
  logic done;
  logic [LIST_SIZE-1:0] surv_active;
  pm_t [LIST_SIZE-1:0] surv_metric;
  metric_t offset;
  logic [LIST_SIZE-1:0][MAX_K-1:0] surv_bits;

  umt_scl_core dut (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .start_i      (start),
      .n_log2_i     (n_log2),
      .k_i          (k),
      .frozen_i     (frozen),
      .node_class_i (node_class),
      .abort_next_i (abort_next),
      .abort_i      (abort),
      .ch_we_i      (ch_we),
      .ch_idx_i     (ch_idx),
      .ch_llr_i     (ch_llr),
      .busy_o       (busy),
      .done_o       (done),
      .surv_active_o(surv_active),
      .surv_metric_o(surv_metric),
      .offset_o     (offset),
      .surv_bits_o  (surv_bits)
  );

  umt_scl_model model = new();
  int unsigned num_cases = 0;
  int unsigned num_failures = 0;
  string first_failure = "";
  int unsigned done_count = 0;

  always @(posedge clk) if (done) done_count <= done_count + 1;

  function automatic void fail(string reason);
    num_failures++;
    if (first_failure == "") first_failure = reason;
    $display("ERROR: %s", reason);
  endfunction

  // stimulus

  function automatic int clamp(int value, int limit);
    if (value > limit) return limit;
    if (value < -limit) return -limit;
    return value;
  endfunction

  function automatic int gaussian(int sigma_x8);
    int sum = 0;
    for (int i = 0; i < 12; i++) sum += int'($urandom_range(0, 4095));
    return ((sum - 6 * 4096) * sigma_x8) / (8 * 4096);
  endfunction

  function automatic void make_llrs(input llr_kind_e kind, input int unsigned n_log2_value,
                                    input bit frozen_mask[MAX_N], output byte ch[MAX_N]);
    bit word[MAX_N];
    int amplitude = int'($urandom_range(2, 12));
    int sigma_x8 = int'($urandom_range(8, 96));
    int unsigned n = 1 << n_log2_value;
    foreach (word[i]) word[i] = (i < n && !frozen_mask[i]) ? 1'($urandom) : 1'b0;
    umt_scl_model::polar_transform(word, n);
    foreach (ch[i]) begin
      int value;
      unique case (kind)
        LLR_UNIFORM: value = int'($urandom_range(0, 254)) - 127;
        LLR_TIES: value = int'($urandom_range(0, 6)) - 3;
        LLR_ZERO: value = 0;
        LLR_SATURATED: value = $urandom_range(0, 1) ? 127 : -127;
        LLR_CODEWORD: value = word[i] ? -127 : 127;
        default: value = (word[i] ? -amplitude : amplitude) + gaussian(sigma_x8);
      endcase
      ch[i] = (i < n) ? byte'(clamp(value, 127)) : 8'sd0;
    end
  endfunction

  function automatic void random_mask(input int unsigned n_log2_value, input int unsigned k_value,
                                      output bit frozen_mask[MAX_N]);
    int unsigned position[$];
    int unsigned n = 1 << n_log2_value;
    foreach (frozen_mask[i]) frozen_mask[i] = 1'b1;
    for (int unsigned i = 0; i < n; i++) position.push_back(i);
    position.shuffle();
    for (int unsigned i = 0; i < k_value; i++) frozen_mask[position[i]] = 1'b0;
  endfunction

  // info positions in the last K places
  function automatic void tail_mask(input int unsigned n_log2_value, input int unsigned k_value,
                                    output bit frozen_mask[MAX_N]);
    int unsigned n = 1 << n_log2_value;
    foreach (frozen_mask[i]) frozen_mask[i] = (i < n - k_value);
  endfunction

  // every (stride)-th position from offset is an information bit
  function automatic void stride_mask(input int unsigned n_log2_value, input int unsigned stride,
                                      input int unsigned first, output bit frozen_mask[MAX_N],
                                      output int unsigned k_value);
    int unsigned n = 1 << n_log2_value;
    k_value = 0;
    foreach (frozen_mask[i]) begin
      frozen_mask[i] = 1'b1;
      if (i < n && i % stride == first && k_value < MAX_K) begin
        frozen_mask[i] = 1'b0;
        k_value++;
      end
    end
  endfunction

  // drive

  task automatic write_channel(input int unsigned n_log2_value, input byte ch[MAX_N],
                               output longint unsigned first_write);
    int unsigned order[NUM_SUBBLOCKS];
    int unsigned size = (1 << n_log2_value) / NUM_SUBBLOCKS;
    foreach (order[i]) order[i] = i;
    order.shuffle();
    first_write = 0;
    for (int unsigned i = 0; i < NUM_SUBBLOCKS; i++) begin
      @(negedge clk);
      ch_we = 1'b1;
      ch_idx = N_IDX_W'(order[i] * size);
      for (int unsigned lane = 0; lane < CH_LANES; lane++) begin
        ch_llr[lane] = (lane < size) ? llr_t'(ch[order[i]*size+lane]) : llr_t'($urandom);
      end
      if (i == 0) first_write = cycle;
    end
    @(negedge clk);
    ch_we = 1'b0;
  endtask

  task automatic setup_code(input int unsigned n_log2_value, input int unsigned k_value,
                            input bit frozen_mask[MAX_N]);
    node_class_e classes[NODE_IDS];
    umt_scl_model::node_classes(n_log2_value, frozen_mask, classes);
    n_log2 = 4'(n_log2_value);
    k = K_W'(k_value);
    foreach (frozen_mask[i]) frozen[i] = frozen_mask[i];
    foreach (classes[i]) node_class[i] = classes[i];
  endtask

  task automatic compare(input string name, input umt_scl_model::scl_result_t expected);
    if (surv_active !== expected.active) begin
      fail($sformatf("%s: active %b, expected %b", name, surv_active, expected.active));
      return;
    end
    if (offset !== expected.offset) begin
      fail($sformatf("%s: offset %0d, expected %0d", name, offset, expected.offset));
    end
    for (int unsigned l = 0; l < LIST_SIZE; l++) begin
      if (!expected.active[l]) continue;
      if (surv_metric[l] !== expected.metric[l]) begin
        fail($sformatf("%s: path %0d metric %0d, expected %0d", name, l, surv_metric[l],
                       expected.metric[l]));
      end
      for (int unsigned i = 0; i < k; i++) begin
        if (surv_bits[l][i] !== expected.info[l][i]) begin
          fail($sformatf("%s: path %0d info bit %0d is %b, expected %b", name, l, i,
                         surv_bits[l][i], expected.info[l][i]));
          break;
        end
      end
    end
  endtask

  // one decode, optionally aborted after abort_after cycles
  task automatic run_decode(input string name, input int unsigned n_log2_value,
                            input int unsigned k_value, input bit frozen_mask[MAX_N],
                            input byte ch[MAX_N], input int abort_after,
                            output longint unsigned decode_cycles);
    longint unsigned first_write;
    longint unsigned waited = 0;
    int unsigned done_before;
    umt_scl_model::scl_result_t expected;

    num_cases++;
    decode_cycles = 0;
    setup_code(n_log2_value, k_value, frozen_mask);
    write_channel(n_log2_value, ch, first_write);
    @(negedge clk);
    start = 1'b1;
    @(negedge clk);
    start = 1'b0;

    if (abort_after >= 0) begin
      repeat (abort_after) @(negedge clk);
      done_before = done_count;
      abort_next = 1'b1;
      @(negedge clk);
      abort_next = 1'b0;
      @(negedge clk);
      if (busy) fail($sformatf("%s: busy after abort", name));
      repeat (3) @(negedge clk);
      if (done_count != done_before) fail($sformatf("%s: done after abort", name));
      return;
    end

    while (!done && waited < TIMEOUT_CYCLES) begin
      @(posedge clk);
      waited++;
    end
    if (!done) begin
      fail($sformatf("%s: no done within %0d cycles", name, TIMEOUT_CYCLES));
      return;
    end
    decode_cycles = cycle - first_write;
    expected = model.decode(n_log2_value, k_value, frozen_mask, ch);
    @(negedge clk);
    if (busy) fail($sformatf("%s: busy after done", name));
    compare(name, expected);

    // outputs hold until the next start
    repeat (5) @(negedge clk);
    compare({name, " held"}, expected);
  endtask

  task automatic run_random(input string name, input llr_kind_e kind,
                            input int unsigned n_log2_value, input int unsigned k_value,
                            input bit frozen_mask[MAX_N]);
    byte ch[MAX_N];
    longint unsigned cycles;
    make_llrs(kind, n_log2_value, frozen_mask, ch);
    run_decode($sformatf("%s %s N=%0d K=%0d", name, kind.name(), 1 << n_log2_value, k_value),
               n_log2_value, k_value, frozen_mask, ch, -1, cycles);
  endtask

  // tests

  task automatic test_budget();
    al_e levels[3] = '{AL4, AL8, AL16};
    int unsigned budget = (NUM_PE == 64) ? BUDGET_LARGE : BUDGET_SMALL;
    foreach (levels[i]) begin
      umt_scl_model::code_t code;
      bit frozen_mask[MAX_N];
      byte ch[MAX_N];
      longint unsigned cycles;
      code = umt_scl_model::code_params(MAX_A, levels[i]);
      umt_scl_model::frozen_mask(code, frozen_mask);
      make_llrs(LLR_NOISY_CODEWORD, code.n_log2, frozen_mask, ch);
      run_decode($sformatf("budget AL%0d", 1 << int'(levels[i])), code.n_log2, code.k,
                 frozen_mask, ch, -1, cycles);
      $display("decode time AL%0d N=%0d K=%0d: %0d cycles to done, %0d with the verdict, target %0d",
               1 << int'(levels[i]), code.n, code.k, cycles, cycles + VERDICT_CYCLES, budget);
      $display("node visits AL%0d: split %0d, rate-0 %0d, repetition %0d, rate-1 %0d, SPC %0d, info leaf %0d, selections %0d",
               1 << int'(levels[i]), model.visits[NC_SPLIT], model.visits[NC_RATE0],
               model.visits[NC_REP], model.visits[NC_RATE1], model.visits[NC_SPC],
               model.visits[NC_INFO_LEAF], model.selections);
      if (cycles + VERDICT_CYCLES > budget) begin
        fail($sformatf("AL%0d decode time %0d cycles with the verdict exceeds %0d",
                       1 << int'(levels[i]), cycles + VERDICT_CYCLES, budget));
      end
    end
  endtask

  task automatic test_real_codes();
    int unsigned sizes[6] = '{1, 12, 39, 57, 99, 140};
    al_e levels[5] = '{AL1, AL2, AL4, AL8, AL16};
    foreach (levels[i]) begin
      foreach (sizes[j]) begin
        umt_scl_model::code_t code;
        bit frozen_mask[MAX_N];
        code = umt_scl_model::code_params(sizes[j], levels[i]);
        if (code.k > code.e) continue;
        umt_scl_model::frozen_mask(code, frozen_mask);
        run_random($sformatf("AL%0d A=%0d", 1 << int'(levels[i]), sizes[j]),
                   llr_kind_e'((i + j) % 6), code.n_log2, code.k, frozen_mask);
      end
    end
  endtask

  task automatic test_patterns();
    bit frozen_mask[MAX_N];
    int unsigned k_value;
    for (int unsigned n_log2_value = 7; n_log2_value <= 9; n_log2_value++) begin
      tail_mask(n_log2_value, MAX_K > (1 << n_log2_value) ? (1 << n_log2_value) : MAX_K,
                frozen_mask);
      run_random("tail", LLR_NOISY_CODEWORD, n_log2_value,
                 MAX_K > (1 << n_log2_value) ? (1 << n_log2_value) : MAX_K, frozen_mask);
      for (int unsigned stride = 2; stride <= 4; stride++) begin
        for (int unsigned first = 0; first < stride; first += stride - 1) begin
          stride_mask(n_log2_value, stride, first, frozen_mask, k_value);
          run_random($sformatf("stride %0d from %0d", stride, first),
                     llr_kind_e'((stride + first) % 6), n_log2_value, k_value, frozen_mask);
        end
      end
    end
  endtask

  task automatic test_random();
    for (int unsigned i = 0; i < RANDOM_CASES; i++) begin
      bit frozen_mask[MAX_N];
      int unsigned n_log2_value = 7 + i % 3;
      int unsigned k_value = $urandom_range(MIN_K, MAX_K);
      random_mask(n_log2_value, k_value, frozen_mask);
      run_random($sformatf("random %0d", i), llr_kind_e'(i % 6), n_log2_value, k_value,
                 frozen_mask);
    end
  endtask

  // abort at random points, then a full decode must still match
  task automatic test_abort();
    for (int unsigned i = 0; i < 4; i++) begin
      bit frozen_mask[MAX_N];
      byte ch[MAX_N];
      longint unsigned cycles;
      int unsigned k_value = $urandom_range(MIN_K, MAX_K);
      random_mask(9, k_value, frozen_mask);
      make_llrs(LLR_UNIFORM, 9, frozen_mask, ch);
      run_decode($sformatf("abort %0d", i), 9, k_value, frozen_mask, ch,
                 int'($urandom_range(1, 400)), cycles);
      random_mask(8, k_value, frozen_mask);
      make_llrs(LLR_NOISY_CODEWORD, 8, frozen_mask, ch);
      run_decode($sformatf("after abort %0d", i), 8, k_value, frozen_mask, ch, -1, cycles);
    end
  endtask

  initial begin
    int unsigned seed;
    if (!$value$plusargs("UMT_SEED=%d", seed)) seed = 1;
    void'($urandom(seed));
    start = 1'b0;
    abort_next = 1'b0;
    ch_we = 1'b0;
    ch_idx = '0;
    ch_llr = '0;
    n_log2 = 4'd9;
    k = '0;
    frozen = '1;
    node_class = '{default: NC_SPLIT};
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);

    test_budget();
    test_real_codes();
    test_patterns();
    test_random();
    test_abort();

    if (num_failures == 0 && num_cases > 0) begin
      $display("%0d decodes compared with the reference model", num_cases);
      $display("TEST scl_core PASSED");
    end else if (num_cases == 0) begin
      $display("TEST scl_core FAILED: no decode ran");
    end else begin
      $display("TEST scl_core FAILED: %0d errors in %0d decodes, first: %s", num_failures,
               num_cases, first_failure);
    end
    $finish;
  end

  umt_unit_guard #(
      .NAME("scl_core")
  ) u_guard ();
endmodule
