module umt_codecfg_tb;
  import umt_pkg::*;

  localparam int unsigned TIMEOUT_CYCLES = 2000;
  localparam string CASE_FILE = "codecfg_frozen.txt";

  logic clk_i;
  logic rst_ni;
  logic start;
  logic abort;
  al_e al;
  logic [A_W-1:0] dci_size;
  logic busy;
  logic done;
  logic [3:0] n_log2;
  rm_mode_e mode;
  logic [K_W-1:0] k;
  logic [E_W-1:0] e;
  logic [MAX_N-1:0] frozen;
  node_class_e [NODE_IDS-1:0] node_class;

  umt_codecfg dut (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .start_i(start),
      .abort_i(abort),
      .al_i(al),
      .dci_size_i(dci_size),
      .busy_o(busy),
      .done_o(done),
      .n_log2_o(n_log2),
      .mode_o(mode),
      .k_o(k),
      .e_o(e),
      .frozen_o(frozen),
      .node_class_o(node_class)
  );

  initial clk_i = 1'b0;
  always #1 clk_i = ~clk_i;

  int unsigned errors = 0;
  int unsigned cases = 0;
  int unsigned aborts = 0;
  int unsigned max_latency[int];

  function automatic void fail(string reason);
    errors++;
    if (errors <= 10) $display("codecfg mismatch: %s", reason);
  endfunction

  // classes from the doc's table, walked top-down over the expected mask
  function automatic node_class_e expected_class(logic [MAX_N-1:0] mask, int first, int size);
    int frozen_count = 0;
    for (int i = 0; i < size; i++) frozen_count += int'(mask[first+i]);
    if (size == 1) return mask[first] ? NC_RATE0 : NC_INFO_LEAF;
    if (frozen_count == size) return NC_RATE0;
    if (frozen_count == size - 1 && !mask[first+size-1]) return NC_REP;
    if (frozen_count == 0 && size <= int'(NODE_MAX_R1)) return NC_RATE1;
    if (frozen_count == 1 && mask[first] && size >= int'(NODE_MIN_SPC) &&
        size <= int'(NODE_MAX_SPC)) begin
      return NC_SPC;
    end
    return NC_SPLIT;
  endfunction

  task automatic run_case(int a_bits, int al_code, int exp_n, int exp_mode, int exp_k, int exp_e,
                          logic [MAX_N-1:0] exp_frozen);
    int latency = 0;
    string label;
    label = $sformatf("A %0d AL%0d", a_bits, 1 << al_code);

    repeat ($urandom_range(0, 3)) @(posedge clk_i);

    // every third case follows an aborted job, and starts in the cycle after the abort
    if ($urandom_range(0, 2) == 0) begin
      int unsigned abort_al = $urandom_range(0, 4);
      start <= 1'b1;
      al <= al_e'(abort_al);
      dci_size <= A_W'($urandom_range(1, (abort_al == 0) ? 84 : 140));
      @(posedge clk_i);
      start <= 1'b0;
      repeat ($urandom_range(0, 85)) @(posedge clk_i);
      abort <= 1'b1;
      @(posedge clk_i);
      abort <= 1'b0;
      aborts++;
    end

    start <= 1'b1;
    al <= al_e'(al_code);
    dci_size <= A_W'(a_bits);
    @(posedge clk_i);
    start <= 1'b0;
    al <= al_e'($urandom_range(0, 4));
    dci_size <= A_W'($urandom_range(1, 140));
    while (!done) begin
      @(posedge clk_i);
      latency++;
      if (latency > TIMEOUT_CYCLES) begin
        fail({label, ": no done"});
        return;
      end
    end
    if (!max_latency.exists(exp_n) || latency > max_latency[exp_n]) max_latency[exp_n] = latency;
    cases++;

    if (int'(n_log2) != exp_n) fail($sformatf("%s: n %0d, expected %0d", label, n_log2, exp_n));
    if (int'(mode) != exp_mode) begin
      fail($sformatf("%s: mode %0d, expected %0d", label, mode, exp_mode));
    end
    if (int'(k) != exp_k) fail($sformatf("%s: K %0d, expected %0d", label, k, exp_k));
    if (int'(e) != exp_e) fail($sformatf("%s: E %0d, expected %0d", label, e, exp_e));
    if (frozen !== exp_frozen) begin
      fail($sformatf(
           "%s: frozen set differs in %0d positions", label, $countones(frozen ^ exp_frozen)));
    end

    for (int depth = 0; depth <= exp_n; depth++) begin
      int size = 1 << (exp_n - depth);
      for (int pos = 0; pos < (1 << depth); pos++) begin
        int node = (1 << depth) + pos;
        node_class_e want = expected_class(exp_frozen, pos * size, size);
        if (node_class[node] !== want) begin
          fail($sformatf(
               "%s: node %0d class %s, expected %s",
               label,
               node,
               node_class[node].name(),
               want.name()
               ));
        end
      end
    end

    // outputs hold until the next start
    repeat (3) @(posedge clk_i);
    if (frozen !== exp_frozen || busy) fail({label, ": outputs not held after done"});
  endtask

  initial begin
    string dir;
    string path;
    int file;
    int a_bits, al_code, exp_n, exp_mode, exp_k, exp_e;
    logic [MAX_N-1:0] exp_frozen;
    logic [MAX_N-1:0] pbch_frozen;
    bit pbch_found = 1'b0;

    start = 1'b0;
    abort = 1'b0;
    al = AL1;
    dci_size = '0;
    rst_ni = 1'b0;
    if (!$value$plusargs("UMT_CASES=%s", dir)) dir = "dv/tests/cases";
    path = {dir, "/", CASE_FILE};
    repeat (3) @(posedge clk_i);
    rst_ni <= 1'b1;
    @(posedge clk_i);

    file = $fopen(path, "r");
    if (file == 0) begin
      $display("TEST codecfg FAILED: cannot open %s", path);
      $finish;
    end
    while ($fscanf(
        file, "%d %d %d %d %d %d %h\n", a_bits, al_code, exp_n, exp_mode, exp_k, exp_e, exp_frozen
    ) == 7) begin
      run_case(a_bits, al_code, exp_n, exp_mode, exp_k, exp_e, exp_frozen);
      if (a_bits == PBCH_A && al_code == int'(AL8)) begin
        pbch_found = 1'b1;
        pbch_frozen = exp_frozen;
        if (exp_n != LOG_MAX_N || exp_mode != int'(RM_REPETITION) || exp_k != PBCH_K ||
            exp_e != PBCH_E) begin
          fail("the A = 32, AL8 case is not the PBCH code");
        end
      end
    end
    if (!$feof(file)) fail("unparsed line in the case file");
    $fclose(file);

    // a pbch job is the A = 32, AL8 code, one per hypothesis back to back
    if (!pbch_found) fail("no A = 32, AL8 case for the PBCH code");
    for (int v = 0; v < NUM_V && pbch_found; v++) begin
      run_case(PBCH_A, int'(AL8), LOG_MAX_N, int'(RM_REPETITION), PBCH_K, PBCH_E, pbch_frozen);
    end

    $display("codecfg: %0d cases, %0d after an abort", cases, aborts);
    foreach (max_latency[n]) begin
      $display("codecfg: N = %0d, longest start to done %0d cycles", 1 << n, max_latency[n]);
    end
    if (cases == 0) begin
      $display("TEST codecfg FAILED: no cases read from %s", path);
    end else if (errors != 0) begin
      $display("TEST codecfg FAILED: %0d mismatches", errors);
    end else begin
      $display("TEST codecfg PASSED");
    end
    $finish;
  end

  umt_unit_guard #(
      .NAME("codecfg")
  ) u_guard ();
endmodule
