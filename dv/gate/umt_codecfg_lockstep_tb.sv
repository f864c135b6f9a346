`timescale 1ns / 1ps

module umt_codecfg_lockstep_tb;
  import umt_pkg::*;

  localparam int TIMEOUT_CYCLES = 2000;
  localparam int OUTPUT_W = 1 + 1 + 4 + 2 + K_W + E_W + MAX_N + NODE_IDS * 3;

  logic clk;
  logic rst_n;
  logic start;
  logic abort;
  al_e al;
  logic [A_W-1:0] dci_size;

  // rtl copy
  logic rtl_busy;
  logic rtl_done;
  logic [3:0] rtl_n_log2;
  rm_mode_e rtl_mode;
  logic [K_W-1:0] rtl_k;
  logic [E_W-1:0] rtl_e;
  logic [MAX_N-1:0] rtl_frozen;
  node_class_e [NODE_IDS-1:0] rtl_node_class;

  umt_codecfg u_rtl (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .start_i     (start),
      .abort_i     (abort),
      .al_i        (al),
      .dci_size_i  (dci_size),
      .busy_o      (rtl_busy),
      .done_o      (rtl_done),
      .n_log2_o    (rtl_n_log2),
      .mode_o      (rtl_mode),
      .k_o         (rtl_k),
      .e_o         (rtl_e),
      .frozen_o    (rtl_frozen),
      .node_class_o(rtl_node_class)
  );

  // netlist copy, renamed by make gate-lockstep
  logic gate_busy;
  logic gate_done;
  logic [3:0] gate_n_log2;
  logic [1:0] gate_mode;
  logic [K_W-1:0] gate_k;
  logic [E_W-1:0] gate_e;
  logic [MAX_N-1:0] gate_frozen;
  logic [NODE_IDS*3-1:0] gate_node_class;

  umt_codecfg_gate u_gate (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .start_i     (start),
      .abort_i     (abort),
      .al_i        (al),
      .dci_size_i  (dci_size),
      .busy_o      (gate_busy),
      .done_o      (gate_done),
      .n_log2_o    (gate_n_log2),
      .mode_o      (gate_mode),
      .k_o         (gate_k),
      .e_o         (gate_e),
      .frozen_o    (gate_frozen),
      .node_class_o(gate_node_class)
  );

  wire [OUTPUT_W-1:0] rtl_outputs = {
    rtl_busy, rtl_done, rtl_n_log2, rtl_mode, rtl_k, rtl_e, rtl_frozen, rtl_node_class
  };
  wire [OUTPUT_W-1:0] gate_outputs = {
    gate_busy, gate_done, gate_n_log2, gate_mode, gate_k, gate_e, gate_frozen, gate_node_class
  };

  initial clk = 1'b0;
  always #0.87 clk = ~clk;

  int jobs = 3000;
  int seed = 1;
  int cycle = 0;
  int errors = 0;
  int checked = 0;
  int jobs_done = 0;
  int aborts = 0;
  bit checking = 1'b0;

  always @(posedge clk) cycle <= cycle + 1;

  // both copies compared at every falling edge
  always @(negedge clk) begin
    if (checking) begin
      checked++;
      if (rtl_outputs !== gate_outputs) begin
        errors++;
        if (errors <= 20) begin
          $display(
              "cycle %0d: busy %b/%b done %b/%b n_log2 %0d/%0d mode %0d/%0d k %0d/%0d e %0d/%0d",
              cycle, rtl_busy, gate_busy, rtl_done, gate_done, rtl_n_log2, gate_n_log2, rtl_mode,
              gate_mode, rtl_k, gate_k, rtl_e, gate_e);
          $display("  frozen differs in %0d bits (info bits %0d/%0d), node classes differ: %b",
                   $countones(rtl_frozen ^ gate_frozen), MAX_N - $countones(rtl_frozen),
                   MAX_N - $countones(gate_frozen), rtl_node_class !== gate_node_class);
        end
      end
    end
  end

  task automatic idle(int cycles);
    repeat (cycles) @(posedge clk);
  endtask

  task automatic pick_job();
    int unsigned level;
    level = $urandom_range(0, 4);
    al <= al_e'(level);
    dci_size <= A_W'($urandom_range(MIN_A, (level == 0) ? 84 : MAX_A));
  endtask

  // one job in four draws an abort cycle, and the next job may start right after the abort
  task automatic run_job();
    int waited;
    int abort_at;
    pick_job();
    start <= 1'b1;
    @(posedge clk);
    start <= 1'b0;
    pick_job();
    abort_at = ($urandom_range(0, 3) == 0) ? $urandom_range(0, 140) : -1;
    waited   = 0;
    while (!rtl_done) begin
      if (waited == abort_at) begin
        abort <= 1'b1;
        @(posedge clk);
        abort <= 1'b0;
        aborts++;
        return;
      end
      @(posedge clk);
      waited++;
      if (waited > TIMEOUT_CYCLES) begin
        errors++;
        $display("cycle %0d: no done", cycle);
        return;
      end
    end
    jobs_done++;
  endtask

  initial begin
    start = 1'b0;
    abort = 1'b0;
    al = AL1;
    dci_size = '0;
    rst_n = 1'b0;
    void'($value$plusargs("UMT_JOBS=%d", jobs));
    if ($value$plusargs("UMT_SEED=%d", seed)) void'($urandom(seed));
    idle(4);
    rst_n <= 1'b1;
    @(posedge clk);
    checking = 1'b1;

    for (int job = 0; job < jobs; job++) begin
      if ($urandom_range(0, 7) == 0) begin
        abort <= 1'b1;
        @(posedge clk);
        abort <= 1'b0;
      end
      if ($urandom_range(0, 1) == 0) idle($urandom_range(1, 6));
      run_job();
    end
    idle(10);

    $display("codecfg lockstep: %0d jobs done, %0d aborted, %0d cycles compared", jobs_done,
             aborts, checked);
    if (errors != 0) $display("TEST codecfg_lockstep FAILED: %0d mismatches", errors);
    else $display("TEST codecfg_lockstep PASSED");
    $finish;
  end
endmodule
