module umt_nodes_tb;
  import umt_pkg::*;

  localparam int RANDOM_PATTERNS = 6000;
  localparam int RANDOM_SUMS = 1500;
  localparam int TIMEOUT_CYCLES = 100000;
  localparam int FLIPS = 8;
  localparam int PATTERNS = 13;
  localparam int CHUNKS_MAX = MAX_N / NUM_PE;

  typedef logic [LIST_SIZE-1:0][NODE_MAX_R1-1:0] beta_list_t;

  typedef struct {
    longint unsigned cycle;
    logic [LIST_SIZE-1:0][LIST_SIZE-1:0] valid;
    pm_t [LIST_SIZE-1:0][LIST_SIZE-1:0] penalty;
    beta_list_t [LIST_SIZE-1:0] beta;
  } pat_result_t;

  typedef struct {
    longint unsigned cycle;
    pm_t [LIST_SIZE-1:0] zero;
    pm_t [LIST_SIZE-1:0] one;
  } sum_result_t;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  logic sum_valid, sum_first, sum_last;
  logic [NUM_PE-1:0] sum_lane;
  int_llr_t [LIST_SIZE-1:0][NUM_PE-1:0] sum_llr;
  logic sum_valid_out;
  pm_t [LIST_SIZE-1:0] sum_zero, sum_one;

  logic pat_valid, pat_spc;
  logic [2:0] pat_size_log2;
  int_llr_t [LIST_SIZE-1:0][NODE_MAX_R1-1:0] pat_llr;
  logic pat_valid_out;
  logic [LIST_SIZE-1:0][LIST_SIZE-1:0] pat_prop_valid;
  pm_t [LIST_SIZE-1:0][LIST_SIZE-1:0] pat_penalty;
  logic [LIST_SIZE-1:0][LIST_SIZE-1:0][NODE_MAX_R1-1:0] pat_beta;

  umt_nodes dut (
      .clk_i(clk),
      .rst_ni(rst_n),
      .sum_valid_i(sum_valid),
      .sum_first_i(sum_first),
      .sum_last_i(sum_last),
      .sum_lane_i(sum_lane),
      .sum_llr_i(sum_llr),
      .sum_valid_o(sum_valid_out),
      .sum_zero_o(sum_zero),
      .sum_one_o(sum_one),
      .pat_valid_i(pat_valid),
      .pat_spc_i(pat_spc),
      .pat_size_log2_i(pat_size_log2),
      .pat_llr_i(pat_llr),
      .pat_valid_o(pat_valid_out),
      .pat_prop_valid_o(pat_prop_valid),
      .pat_penalty_o(pat_penalty),
      .pat_beta_o(pat_beta)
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

  always @(posedge clk) begin
    if (rst_n && pat_valid_out) begin
      if (pat_expected.size() == 0) begin
        fail($sformatf("proposals at cycle %0d with no request outstanding", cycle));
      end else begin
        pat_result_t want;
        want = pat_expected.pop_front();
        if (cycle != want.cycle)
          fail($sformatf("proposals at cycle %0d, due at %0d", cycle, want.cycle));
        for (int path = 0; path < LIST_SIZE; path++) begin
          if (pat_prop_valid[path] != want.valid[path]) begin
            fail($sformatf(
                 "request %0d path %0d: valid %b, expected %b",
                 pat_checked,
                 path,
                 pat_prop_valid[path],
                 want.valid[path]
                 ));
          end
          for (int proposal = 0; proposal < LIST_SIZE; proposal++) begin
            if (want.valid[path][proposal]
                && (pat_penalty[path][proposal] != want.penalty[path][proposal]
                    || pat_beta[path][proposal] != want.beta[path][proposal])) begin
              fail($sformatf(
                   "request %0d path %0d proposal %0d: penalty %0d beta %h, expected %0d %h",
                   pat_checked,
                   path,
                   proposal,
                   pat_penalty[path][proposal],
                   pat_beta[path][proposal],
                   want.penalty[path][proposal],
                   want.beta[path][proposal]
                   ));
            end
          end
        end
        pat_checked++;
      end
    end else if (rst_n && pat_expected.size() > 0 && cycle > pat_expected[0].cycle) begin
      fail($sformatf("no proposals for the request due at cycle %0d", pat_expected[0].cycle));
    end

    if (rst_n && sum_valid_out) begin
      if (sum_expected.size() == 0) begin
        fail($sformatf("sum at cycle %0d with no sum outstanding", cycle));
      end else begin
        sum_result_t want;
        want = sum_expected.pop_front();
        if (cycle != want.cycle) fail($sformatf("sum at cycle %0d, due at %0d", cycle, want.cycle));
        if (sum_zero != want.zero || sum_one != want.one) begin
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
      end
    end else if (rst_n && sum_expected.size() > 0 && cycle > sum_expected[0].cycle) begin
      fail($sformatf("no sum for the one due at cycle %0d", sum_expected[0].cycle));
    end
  end

  // pattern requests
  int pattern_requests = 0;

  task automatic pattern_request(logic spc, int size_log2, int style);
    pat_result_t want;
    int_llr_t llr[NODE_MAX_R1];
    int size;
    size = 1 << size_log2;
    pat_valid = 1'b1;
    pat_spc = spc;
    pat_size_log2 = 3'(size_log2);
    for (int path = 0; path < LIST_SIZE; path++) begin
      for (int position = 0; position < NODE_MAX_R1; position++) begin
        // positions beyond the node carry leftovers, -512 included
        pat_llr[path][position] = (position < size) ? random_llr(style) : int_llr_t'(next_random());
        llr[position] = pat_llr[path][position];
      end
      reference_path(spc, size, llr, want.valid[path], want.penalty[path], want.beta[path]);
    end
    want.cycle = cycle + longint'(pat_latency);
    pat_expected.push_back(want);
    pattern_requests++;
  endtask

  task automatic pattern_thread(int count);
    int   size_log2;
    logic spc;
    for (int request = 0; request < count; request++) begin
      spc = pick(2) == 1;
      size_log2 = spc ? 2 + pick(4) : 1 + pick(5);
      pattern_request(spc, size_log2, pick(5));
      @(negedge clk);
      pat_valid = 1'b0;
      pat_llr   = {LIST_SIZE * NODE_MAX_R1 * INT_LLR_W{1'b1}};
      if (pick(8) == 0) begin
        repeat (pick(4)) @(negedge clk);
      end
    end
  endtask

  // penalty sums over chunks
  task automatic sum_thread(int count);
    sum_result_t want;
    int zero[LIST_SIZE];
    int one[LIST_SIZE];
    int chunks;
    int style;
    int value;
    for (int request = 0; request < count; request++) begin
      chunks = 1 + pick(CHUNKS_MAX);
      style  = pick(5);
      for (int path = 0; path < LIST_SIZE; path++) begin
        zero[path] = 0;
        one[path]  = 0;
      end
      for (int chunk = 0; chunk < chunks; chunk++) begin
        sum_valid = 1'b1;
        sum_first = chunk == 0;
        sum_last  = chunk == chunks - 1;
        sum_lane  = '1;
        if (pick(3) == 0) sum_lane = NUM_PE'((longint'(1) << (1 + pick(NUM_PE))) - 1);
        if (pick(6) == 0) sum_lane = NUM_PE'({next_random(), next_random()});
        for (int path = 0; path < LIST_SIZE; path++) begin
          for (int lane = 0; lane < NUM_PE; lane++) begin
            sum_llr[path][lane] = random_llr(style);
            if (!sum_lane[lane]) sum_llr[path][lane] = int_llr_t'(next_random());
            value = int'(sum_llr[path][lane]);
            if (sum_lane[lane] && value < 0) zero[path] -= value;
            if (sum_lane[lane] && value > 0) one[path] += value;
          end
        end
        if (sum_last) begin
          for (int path = 0; path < LIST_SIZE; path++) begin
            want.zero[path] = pm_t'((zero[path] > 65535) ? 65535 : zero[path]);
            want.one[path]  = pm_t'((one[path] > 65535) ? 65535 : one[path]);
          end
          want.cycle = cycle + longint'(sum_latency);
          sum_expected.push_back(want);
        end
        @(negedge clk);
        sum_valid = 1'b0;
        sum_first = 1'b0;
        sum_last  = 1'b0;
        if (pick(10) == 0) begin
          repeat (pick(3)) @(negedge clk);
        end
      end
    end
  endtask

  // directed patterns, every size and parity
  task automatic directed_patterns();
    for (int size_log2 = 1; size_log2 <= 5; size_log2++) begin
      for (int spc = 0; spc < 2; spc++) begin
        if (spc == 1 && size_log2 < 2) continue;
        for (int style = 0; style < 5; style++) begin
          pattern_request(spc == 1, size_log2, style);
          @(negedge clk);
        end
      end
    end
    pat_valid = 1'b0;

    // all magnitudes equal, so the position order and pattern order decide
    for (int size_log2 = 1; size_log2 <= 5; size_log2++) begin
      for (int spc = 0; spc < 2; spc++) begin
        if (spc == 1 && size_log2 < 2) continue;
        pattern_request(spc == 1, size_log2, 2);
        for (int path = 0; path < LIST_SIZE; path++) begin
          for (int position = 0; position < NODE_MAX_R1; position++) begin
            pat_llr[path][position] = (path == 0) ? int_llr_t'(0) : int_llr_t'(-7);
          end
        end
        void'(pat_expected.pop_back());
        pattern_requests--;
        rebuild_last(spc == 1, size_log2);
        @(negedge clk);
      end
    end
    pat_valid = 1'b0;
  endtask

  // expected value for the LLRs now on the port
  task automatic rebuild_last(logic spc, int size_log2);
    pat_result_t want;
    int_llr_t llr[NODE_MAX_R1];
    for (int path = 0; path < LIST_SIZE; path++) begin
      for (int position = 0; position < NODE_MAX_R1; position++) begin
        llr[position] = pat_llr[path][position];
      end
      reference_path(spc, 1 << size_log2, llr, want.valid[path], want.penalty[path],
                     want.beta[path]);
    end
    want.cycle = cycle + longint'(pat_latency);
    pat_expected.push_back(want);
    pattern_requests++;
  endtask

  task automatic drain();
    repeat (pat_latency + sum_latency + 4) @(negedge clk);
    if (pat_expected.size() != 0 || sum_expected.size() != 0) begin
      fail(
          $sformatf(
          "%0d proposal lists and %0d sums never came out", pat_expected.size(), sum_expected.size()
          ));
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
    sum_lane = '0;
    sum_llr = '0;
    repeat (3) @(negedge clk);
    if (pat_valid_out || sum_valid_out) fail("valid output during reset");
    rst_n = 1'b1;

    directed_patterns();
    drain();

    fork
      pattern_thread(RANDOM_PATTERNS);
      sum_thread(RANDOM_SUMS);
    join
    drain();

    reset_in_traffic();
    drain();

    if (failure == "" && (pat_checked == 0 || sum_checked == 0)) fail("nothing checked");
    if (failure == "") $display("TEST nodes PASSED");
    else $display("TEST nodes FAILED: %s", failure);
    $finish;
  end

  initial begin
    repeat (TIMEOUT_CYCLES) @(posedge clk);
    $display("TEST nodes FAILED: timeout after %0d cycles", TIMEOUT_CYCLES);
    $finish;
  end

endmodule
