module umt_nodes_tb;
  import umt_pkg::*;

  localparam int RANDOM_PATTERNS = 4000;
  localparam int RANDOM_SUMS = 1500;
  localparam int ABORT_ROUNDS = 300;
  localparam int TIMEOUT_CYCLES = 400000;
  localparam int PATTERNS = 13;
  localparam int SUM_LANES = 16;
  localparam int CHUNKS_MAX = MAX_N / NUM_PE;
  localparam int BLOCKS = NUM_PE / SUM_LANES;

  typedef logic [LIST_SIZE-1:0][NODE_MAX_R1-1:0] beta_list_t;

  typedef struct {
    longint unsigned cycle;
    int path;
    logic [LIST_SIZE-1:0] valid;
    pm_t [LIST_SIZE-1:0] penalty;
    beta_list_t beta;
  } pat_result_t;

  typedef struct {
    longint unsigned cycle;
    logic rep;
    pm_t [LIST_SIZE-1:0] zero;
    pm_t [LIST_SIZE-1:0] one;
  } sum_result_t;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic abort = 1'b0;

  logic sum_valid, sum_first, sum_last, sum_rep;
  logic [NUM_PE-1:0] sum_lane;
  int_llr_t [LIST_SIZE-1:0][NUM_PE-1:0] sum_llr;
  logic sum_ready;
  logic sum_valid_out;
  pm_t [LIST_SIZE-1:0] sum_zero, sum_one;

  logic pat_valid, pat_spc;
  logic [2:0] pat_size_log2;
  int_llr_t [LIST_SIZE-1:0][NODE_MAX_R1-1:0] pat_llr;
  logic pat_ready;
  logic pat_valid_out;
  logic [PATH_W-1:0] pat_path;
  logic pat_last;
  logic [LIST_SIZE-1:0] pat_prop_valid;
  pm_t [LIST_SIZE-1:0] pat_penalty;
  logic [LIST_SIZE-1:0][NODE_MAX_R1-1:0] pat_beta;

  umt_nodes #(
      .SUM_LANES(SUM_LANES)
  ) dut (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .abort_i         (abort),
      .sum_valid_i     (sum_valid),
      .sum_first_i     (sum_first),
      .sum_last_i      (sum_last),
      .sum_rep_i       (sum_rep),
      .sum_lane_i      (sum_lane),
      .sum_llr_i       (sum_llr),
      .sum_ready_o     (sum_ready),
      .sum_valid_o     (sum_valid_out),
      .sum_zero_o      (sum_zero),
      .sum_one_o       (sum_one),
      .pat_valid_i     (pat_valid),
      .pat_spc_i       (pat_spc),
      .pat_size_log2_i (pat_size_log2),
      .pat_llr_i       (pat_llr),
      .pat_ready_o     (pat_ready),
      .pat_valid_o     (pat_valid_out),
      .pat_path_o      (pat_path),
      .pat_last_o      (pat_last),
      .pat_prop_valid_o(pat_prop_valid),
      .pat_penalty_o   (pat_penalty),
      .pat_beta_o      (pat_beta)
  );

  always #1 clk = !clk;

  // xorshift generator, seeded from the command line
  longint unsigned rng_state;

  function automatic longint unsigned next_random();
    rng_state ^= rng_state << 13;
    rng_state ^= rng_state >> 7;
    rng_state ^= rng_state << 17;
    return rng_state;
  endfunction

  function automatic int pick(int limit);
    return int'(next_random() % longint'(limit));
  endfunction

  // flip pattern lists in tie order, positions counted from 1
  typedef int pattern_t[$];
  pattern_t rate1_list[PATTERNS];
  pattern_t even_list [PATTERNS];
  pattern_t odd_list  [PATTERNS];

  task automatic build_lists();
    rate1_list = '{
        '{},
        '{1},
        '{2},
        '{3},
        '{4},
        '{5},
        '{6},
        '{7},
        '{1, 2},
        '{1, 3},
        '{1, 4},
        '{2, 3},
        '{1, 2, 3}
    };
    even_list = '{
        '{},
        '{1, 2},
        '{1, 3},
        '{1, 4},
        '{1, 5},
        '{1, 6},
        '{1, 7},
        '{1, 8},
        '{2, 3},
        '{2, 4},
        '{2, 5},
        '{3, 4},
        '{1, 2, 3, 4}
    };
    odd_list = '{
        '{1},
        '{2},
        '{3},
        '{4},
        '{5},
        '{6},
        '{7},
        '{8},
        '{1, 2, 3},
        '{1, 2, 4},
        '{1, 3, 4},
        '{2, 3, 4},
        '{1, 2, 5}
    };
  endtask

  function automatic int magnitude(int_llr_t llr);
    return (llr < 0) ? -int'(llr) : int'(llr);
  endfunction

  // reference proposals of one path
  function automatic void reference_path(
      input logic spc, input int size, input int_llr_t llr[NODE_MAX_R1],
      output logic [LIST_SIZE-1:0] valid, output pm_t [LIST_SIZE-1:0] penalty,
      output beta_list_t beta);
    int order[$];
    logic [NODE_MAX_R1-1:0] hard;
    int parity;
    pattern_t list[PATTERNS];
    int cost[$];
    int place[$];
    int chosen;
    int swap;
    logic fits;

    hard   = '0;
    parity = 0;
    for (int position = 0; position < size; position++) begin
      hard[position] = llr[position] < 0;
      parity ^= int'(hard[position]);
      order.push_back(position);
    end
    for (int i = 0; i < size; i++) begin
      for (int j = 0; j + 1 < size - i; j++) begin
        if (magnitude(llr[order[j]]) > magnitude(llr[order[j+1]])) begin
          swap = order[j];
          order[j] = order[j+1];
          order[j+1] = swap;
        end
      end
    end

    if (!spc) list = rate1_list;
    else if (parity == 0) list = even_list;
    else list = odd_list;

    for (int pattern = 0; pattern < PATTERNS; pattern++) begin
      fits = 1'b1;
      foreach (list[pattern][k]) if (list[pattern][k] > size) fits = 1'b0;
      if (!fits) continue;
      cost.push_back(0);
      foreach (list[pattern][k]) cost[$] += magnitude(llr[order[list[pattern][k]-1]]);
      place.push_back(pattern);
    end
    // stable sort keeps list order among equal penalties
    for (int i = 0; i < cost.size(); i++) begin
      for (int j = 0; j + 1 < cost.size() - i; j++) begin
        if (cost[j] > cost[j+1]) begin
          swap = cost[j];
          cost[j] = cost[j+1];
          cost[j+1] = swap;
          swap = place[j];
          place[j] = place[j+1];
          place[j+1] = swap;
        end
      end
    end

    valid = '0;
    penalty = '0;
    beta = '0;
    for (int proposal = 0; proposal < LIST_SIZE && proposal < cost.size(); proposal++) begin
      valid[proposal] = 1'b1;
      penalty[proposal] = pm_t'(cost[proposal]);
      beta[proposal] = hard;
      chosen = place[proposal];
      foreach (list[chosen][k]) beta[proposal][order[list[chosen][k]-1]] ^= 1'b1;
    end
  endfunction

  // random node LLRs
  function automatic int_llr_t random_llr(int style);
    int value;
    case (style)
      0: value = pick(7) - 3;
      1: value = pick(1023) - 511;
      2: value = pick(2) ? 511 : -511;
      3: value = pick(41) - 20;
      default: value = (pick(2) ? 1 : -1) * (400 + pick(112));
    endcase
    return int_llr_t'(value);
  endfunction

  // scoreboards
  pat_result_t pat_expected[$];
  sum_result_t sum_expected[$];
  longint unsigned cycle = 0;
  int pat_checked = 0;
  int sum_checked = 0;
  string failure = "";
  int pat_latency;
  int sum_latency;

  always @(posedge clk) cycle <= cycle + 1;

  function automatic void fail(string reason);
    if (failure == "") failure = reason;
  endfunction

  // an abort drops every result still due, and the outputs of its own cycle are not used
  always @(posedge clk) begin
    if (rst_n && abort) begin
      pat_expected.delete();
      sum_expected.delete();
    end else if (rst_n) begin
      check_patterns();
      check_sums();
    end
  end

  function automatic void check_patterns();
    pat_result_t want;
    if (pat_valid_out) begin
      if (pat_expected.size() == 0) begin
        fail($sformatf("proposals at cycle %0d with no request outstanding", cycle));
        return;
      end
      want = pat_expected.pop_front();
      if (cycle != want.cycle)
        fail($sformatf("proposals of path %0d at cycle %0d, due at %0d", want.path, cycle,
                       want.cycle));
      if (pat_path != PATH_W'(want.path) || pat_last != (want.path == LIST_SIZE - 1))
        fail($sformatf("path %0d last %b at cycle %0d, expected path %0d", pat_path, pat_last,
                       cycle, want.path));
      if (pat_prop_valid != want.valid) begin
        fail($sformatf("request %0d path %0d: valid %b, expected %b", pat_checked / LIST_SIZE,
                       want.path, pat_prop_valid, want.valid));
      end
      for (int proposal = 0; proposal < LIST_SIZE; proposal++) begin
        if (want.valid[proposal]
            && (pat_penalty[proposal] != want.penalty[proposal]
                || pat_beta[proposal] != want.beta[proposal])) begin
          fail($sformatf(
               "request %0d path %0d proposal %0d: penalty %0d beta %h, expected %0d %h",
               pat_checked / LIST_SIZE,
               want.path,
               proposal,
               pat_penalty[proposal],
               pat_beta[proposal],
               want.penalty[proposal],
               want.beta[proposal]
               ));
        end
      end
      pat_checked++;
    end else if (pat_expected.size() > 0 && cycle > pat_expected[0].cycle) begin
      fail($sformatf("no proposals for the path due at cycle %0d", pat_expected[0].cycle));
    end
  endfunction

  function automatic void check_sums();
    sum_result_t want;
    if (sum_valid_out) begin
      if (sum_expected.size() == 0) begin
        fail($sformatf("sum at cycle %0d with no sum outstanding", cycle));
        return;
      end
      want = sum_expected.pop_front();
      if (cycle != want.cycle) fail($sformatf("sum at cycle %0d, due at %0d", cycle, want.cycle));
      if (sum_zero != want.zero || (want.rep && sum_one != want.one)) begin
        fail($sformatf(
             "sum %0d: zero %p one %p, expected %p %p",
             sum_checked,
             sum_zero,
             sum_one,
             want.zero,
             want.one
             ));
      end
      sum_checked++;
    end else if (sum_expected.size() > 0 && cycle > sum_expected[0].cycle) begin
      fail($sformatf("no sum for the one due at cycle %0d", sum_expected[0].cycle));
    end
  endfunction

  // leftovers on the ports between requests
  function automatic void scramble_pattern_port();
    for (int path = 0; path < LIST_SIZE; path++) begin
      for (int position = 0; position < NODE_MAX_R1; position++) begin
        pat_llr[path][position] = int_llr_t'(next_random());
      end
    end
  endfunction

  function automatic void scramble_sum_port();
    for (int path = 0; path < LIST_SIZE; path++) begin
      for (int lane = 0; lane < NUM_PE; lane++) begin
        sum_llr[path][lane] = int_llr_t'(next_random());
      end
    end
  endfunction

  // pattern requests
  function automatic void expect_paths(logic spc, int size_log2);
    pat_result_t want;
    int_llr_t llr[NODE_MAX_R1];
    for (int path = 0; path < LIST_SIZE; path++) begin
      for (int position = 0; position < NODE_MAX_R1; position++) begin
        llr[position] = pat_llr[path][position];
      end
      reference_path(spc, 1 << size_log2, llr, want.valid, want.penalty, want.beta);
      want.path  = path;
      want.cycle = cycle + longint'(pat_latency + path);
      pat_expected.push_back(want);
    end
  endfunction

  // Drives one request at the negative edge and holds its LLRs while the paths are
  // taken, then leaves leftovers on the port.
  task automatic pattern_request(logic spc, int size_log2, int style);
    if (!pat_ready) fail($sformatf("pattern unit not ready at cycle %0d", cycle));
    pat_valid = 1'b1;
    pat_spc = spc;
    pat_size_log2 = 3'(size_log2);
    for (int path = 0; path < LIST_SIZE; path++) begin
      for (int position = 0; position < NODE_MAX_R1; position++) begin
        // positions beyond the node carry leftovers, -512 included
        pat_llr[path][position] = (position < (1 << size_log2)) ? random_llr(style)
                                : int_llr_t'(next_random());
      end
    end
    expect_paths(spc, size_log2);
    @(negedge clk);
    pat_valid = 1'b0;
    pat_spc = 1'(pick(2));
    pat_size_log2 = 3'(pick(8));
    repeat (LIST_SIZE - 1) @(negedge clk);
    if (!pat_ready) fail($sformatf("pattern unit not ready again at cycle %0d", cycle));
    scramble_pattern_port();
  endtask

  task automatic pattern_thread(int count);
    int   size_log2;
    logic spc;
    for (int request = 0; request < count; request++) begin
      spc = pick(2) == 1;
      size_log2 = spc ? 2 + pick(4) : 1 + pick(5);
      pattern_request(spc, size_log2, pick(5));
      if (pick(4) == 0) begin
        repeat (pick(12)) @(negedge clk);
      end
    end
  endtask

  // penalty sums over chunks, each chunk held while its blocks are read
  function automatic int chunk_cycles(logic [NUM_PE-1:0] lanes, logic rep);
    int last_block = 0;
    for (int block = 0; block < BLOCKS; block++) begin
      if (lanes[block*SUM_LANES+:SUM_LANES] != '0) last_block = block;
    end
    return (last_block + 1) * (rep ? 2 : 1);
  endfunction

  int sum_zero_total[LIST_SIZE];
  int sum_one_total[LIST_SIZE];

  task automatic sum_chunk(logic first, logic last, logic rep, logic [NUM_PE-1:0] lanes,
                           int style);
    sum_result_t want;
    int value;
    int cycles;
    if (!sum_ready) fail($sformatf("sum unit not ready at cycle %0d", cycle));
    if (first) begin
      for (int path = 0; path < LIST_SIZE; path++) begin
        sum_zero_total[path] = 0;
        sum_one_total[path]  = 0;
      end
    end
    sum_valid = 1'b1;
    sum_first = first;
    sum_last  = last;
    sum_rep   = rep;
    sum_lane  = lanes;
    for (int path = 0; path < LIST_SIZE; path++) begin
      for (int lane = 0; lane < NUM_PE; lane++) begin
        sum_llr[path][lane] = random_llr(style);
        if (!sum_lane[lane]) sum_llr[path][lane] = int_llr_t'(next_random());
        value = int'(sum_llr[path][lane]);
        if (sum_lane[lane] && value < 0) sum_zero_total[path] -= value;
        if (sum_lane[lane] && value > 0) sum_one_total[path] += value;
      end
    end
    cycles = chunk_cycles(lanes, rep);
    if (last) begin
      for (int path = 0; path < LIST_SIZE; path++) begin
        want.zero[path] = pm_t'((sum_zero_total[path] > 65535) ? 65535 : sum_zero_total[path]);
        want.one[path]  = pm_t'((sum_one_total[path] > 65535) ? 65535 : sum_one_total[path]);
      end
      want.rep   = rep;
      want.cycle = cycle + longint'(cycles - 1 + sum_latency);
      sum_expected.push_back(want);
    end
    @(negedge clk);
    sum_valid = 1'b0;
    sum_first = 1'(pick(2));
    sum_last  = 1'(pick(2));
    sum_rep   = 1'(pick(2));
    sum_lane  = NUM_PE'({next_random(), next_random()});
    repeat (cycles - 1) @(negedge clk);
    if (!sum_ready) fail($sformatf("sum unit not ready again at cycle %0d", cycle));
    scramble_sum_port();
  endtask

  function automatic logic [NUM_PE-1:0] random_lanes();
    logic [NUM_PE-1:0] lanes;
    lanes = '1;
    if (pick(3) == 0) lanes = NUM_PE'((longint'(1) << (1 + pick(NUM_PE))) - 1);
    if (pick(6) == 0) lanes = NUM_PE'({next_random(), next_random()});
    return lanes;
  endfunction

  task automatic sum_thread(int count);
    int chunks;
    int style;
    logic rep;
    for (int request = 0; request < count; request++) begin
      chunks = 1 + pick(CHUNKS_MAX);
      style  = pick(5);
      rep    = pick(2) == 1;
      for (int chunk = 0; chunk < chunks; chunk++) begin
        sum_chunk(chunk == 0, chunk == chunks - 1, rep, random_lanes(), style);
        if (pick(10) == 0) begin
          repeat (pick(3)) @(negedge clk);
        end
      end
    end
  endtask

  // directed patterns, every size and parity, back to back
  task automatic directed_patterns();
    for (int size_log2 = 1; size_log2 <= 5; size_log2++) begin
      for (int spc = 0; spc < 2; spc++) begin
        if (spc == 1 && size_log2 < 2) continue;
        for (int style = 0; style < 5; style++) begin
          pattern_request(spc == 1, size_log2, style);
        end
      end
    end

    // all magnitudes equal, so the position order and pattern order decide
    for (int size_log2 = 1; size_log2 <= 5; size_log2++) begin
      for (int spc = 0; spc < 2; spc++) begin
        if (spc == 1 && size_log2 < 2) continue;
        for (int value = 0; value < 3; value++) begin
          pat_valid = 1'b1;
          pat_spc = spc == 1;
          pat_size_log2 = 3'(size_log2);
          for (int path = 0; path < LIST_SIZE; path++) begin
            for (int position = 0; position < NODE_MAX_R1; position++) begin
              case (value)
                0: pat_llr[path][position] = (path == 0) ? int_llr_t'(0) : int_llr_t'(-7);
                1: pat_llr[path][position] = (path % 2 == 0) ? int_llr_t'(511) : int_llr_t'(-511);
                default: pat_llr[path][position] = int_llr_t'((position % 3 == path % 3) ? -511 : 511);
              endcase
            end
          end
          expect_paths(spc == 1, size_log2);
          @(negedge clk);
          pat_valid = 1'b0;
          repeat (LIST_SIZE - 1) @(negedge clk);
        end
      end
    end
  endtask

  // directed sums, every lane count and both kinds, back to back
  task automatic directed_sums();
    for (int lanes_log2 = 0; lanes_log2 <= $clog2(NUM_PE); lanes_log2++) begin
      for (int rep = 0; rep < 2; rep++) begin
        for (int style = 0; style < 5; style++) begin
          sum_chunk(1'b1, 1'b1, rep == 1, NUM_PE'((longint'(1) << (1 << lanes_log2)) - 1), style);
        end
      end
    end
    // saturation over the largest node
    for (int rep = 0; rep < 2; rep++) begin
      for (int chunk = 0; chunk < CHUNKS_MAX; chunk++) begin
        sum_chunk(chunk == 0, chunk == CHUNKS_MAX - 1, rep == 1, '1, 2);
      end
    end
  endtask

  task automatic drain();
    repeat (pat_latency + LIST_SIZE + sum_latency + 2 * BLOCKS + 4) @(negedge clk);
    if (pat_expected.size() != 0 || sum_expected.size() != 0) begin
      fail(
          $sformatf(
          "%0d path lists and %0d sums never came out", pat_expected.size(), sum_expected.size()
          ));
    end
  endtask

  // abort at a random point of a node, then requests in the first cycle after it
  task automatic abort_round();
    int wait_cycles;
    wait_cycles = pick(pat_latency + LIST_SIZE + 2);
    fork
      begin
        pattern_request(pick(2) == 1, 2 + pick(4), pick(5));
      end
      begin
        sum_chunk(1'b1, pick(2) == 1, pick(2) == 1, random_lanes(), pick(5));
      end
      begin
        repeat (wait_cycles) @(negedge clk);
        abort = 1'b1;
        @(negedge clk);
        abort = 1'b0;
      end
    join_any
    // the abort may cut the request short, so wait for it before the next one
    wait fork;
    if (!pat_ready || !sum_ready) fail($sformatf("not ready after an abort at cycle %0d", cycle));
    fork
      pattern_request(1'b1, 5, pick(5));
      sum_chunk(1'b1, 1'b1, pick(2) == 1, random_lanes(), pick(5));
    join
    drain();
  endtask

  // an abort cuts the driver's hold short, so this driver takes the request at once
  task automatic abort_in_issue();
    for (int offset = 0; offset < LIST_SIZE + 1; offset++) begin
      pat_valid = 1'b1;
      pat_spc = 1'b0;
      pat_size_log2 = 3'd5;
      for (int path = 0; path < LIST_SIZE; path++) begin
        for (int position = 0; position < NODE_MAX_R1; position++) begin
          pat_llr[path][position] = random_llr(1);
        end
      end
      expect_paths(1'b0, 5);
      @(negedge clk);
      pat_valid = 1'b0;
      repeat (offset) @(negedge clk);
      abort = 1'b1;
      @(negedge clk);
      abort = 1'b0;
      if (!pat_ready) fail($sformatf("pattern unit busy after an abort at cycle %0d", cycle));
      pattern_request(1'b1, 3, pick(5));
      drain();
    end
  endtask

  // reset in mid-traffic drops the requests in flight
  task automatic reset_in_traffic();
    fork
      pattern_thread(6);
      sum_thread(2);
    join
    rst_n = 1'b0;
    pat_expected.delete();
    sum_expected.delete();
    repeat (2) @(negedge clk);
    if (pat_valid_out || sum_valid_out) fail("valid output during reset");
    if (!pat_ready || !sum_ready) fail("not ready during reset");
    rst_n = 1'b1;
    fork
      pattern_thread(1);
      sum_thread(1);
    join
  endtask

  initial begin
    int seed;
    if (!$value$plusargs("UMT_SEED=%d", seed)) seed = 1;
    rng_state   = 64'h2545_F491_4F6C_DD1D ^ longint'(seed);
    pat_latency = dut.PAT_LATENCY;
    sum_latency = dut.SUM_LATENCY;
    build_lists();

    pat_valid = 1'b0;
    pat_spc = 1'b0;
    pat_size_log2 = 3'd1;
    pat_llr = '0;
    sum_valid = 1'b0;
    sum_first = 1'b0;
    sum_last = 1'b0;
    sum_rep = 1'b0;
    sum_lane = '0;
    sum_llr = '0;
    repeat (3) @(negedge clk);
    if (pat_valid_out || sum_valid_out) fail("valid output during reset");
    rst_n = 1'b1;

    fork
      directed_patterns();
      directed_sums();
    join
    drain();

    fork
      pattern_thread(RANDOM_PATTERNS);
      sum_thread(RANDOM_SUMS);
    join
    drain();

    abort_in_issue();
    for (int round = 0; round < ABORT_ROUNDS; round++) begin
      abort_round();
    end

    reset_in_traffic();
    drain();

    if (failure == "" && (pat_checked == 0 || sum_checked == 0)) fail("nothing checked");
    if (failure == "") begin
      $display("result: %0d path lists and %0d sums checked", pat_checked, sum_checked);
      $display("TEST nodes PASSED");
    end else begin
      $display("TEST nodes FAILED: %s", failure);
    end
    $finish;
  end

  initial begin
    repeat (TIMEOUT_CYCLES) @(posedge clk);
    $display("TEST nodes FAILED: timeout after %0d cycles", TIMEOUT_CYCLES);
    $finish;
  end

  umt_unit_guard #(
      .NAME("nodes")
  ) u_guard ();
endmodule
