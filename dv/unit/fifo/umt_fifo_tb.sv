module umt_fifo_tb;

  localparam int unsigned CYCLES = 40000;
  localparam int unsigned NUM_CHECKS = 10;

  logic clk;
  logic rst_n;
  int   phase;
  int   errors  [NUM_CHECKS];
  int   activity[NUM_CHECKS];

  // fifos
  umt_fifo_check #(
      .WIDTH(16),
      .DEPTH(1)
  ) u_fifo_1 (
      .clk_i(clk),
      .rst_ni(rst_n),
      .phase_i(phase),
      .errors_o(errors[0]),
      .pops_o(activity[0])
  );

  umt_fifo_check #(
      .WIDTH(33),
      .DEPTH(5)
  ) u_fifo_5 (
      .clk_i(clk),
      .rst_ni(rst_n),
      .phase_i(phase),
      .errors_o(errors[1]),
      .pops_o(activity[1])
  );

  umt_fifo_check #(
      .WIDTH(8),
      .DEPTH(8)
  ) u_fifo_8 (
      .clk_i(clk),
      .rst_ni(rst_n),
      .phase_i(phase),
      .errors_o(errors[2]),
      .pops_o(activity[2])
  );

  // arbiters
  umt_arb_check #(
      .N(5)
  ) u_arb_5 (
      .clk_i(clk),
      .rst_ni(rst_n),
      .errors_o(errors[3]),
      .grants_o(activity[3])
  );

  umt_arb_check #(
      .N(1)
  ) u_arb_1 (
      .clk_i(clk),
      .rst_ni(rst_n),
      .errors_o(errors[4]),
      .grants_o(activity[4])
  );

  // ram wrappers, flop and tiled macro forms
  umt_ram_check #(
      .TWO_PORT(1'b0),
      .WIDTH(8),
      .DEPTH(16)
  ) u_ram_1p_flop (
      .clk_i(clk),
      .errors_o(errors[5]),
      .reads_o(activity[5])
  );

  umt_ram_check #(
      .TWO_PORT(1'b0),
      .WIDTH(70),
      .DEPTH(600)
  ) u_ram_1p_tiled (
      .clk_i(clk),
      .errors_o(errors[6]),
      .reads_o(activity[6])
  );

  umt_ram_check #(
      .TWO_PORT(1'b0),
      .WIDTH(144),
      .DEPTH(1536)
  ) u_ram_1p_bank (
      .clk_i(clk),
      .errors_o(errors[7]),
      .reads_o(activity[7])
  );

  umt_ram_check #(
      .TWO_PORT(1'b1),
      .WIDTH(12),
      .DEPTH(10)
  ) u_ram_1r1w_flop (
      .clk_i(clk),
      .errors_o(errors[8]),
      .reads_o(activity[8])
  );

  umt_ram_check #(
      .TWO_PORT(1'b1),
      .WIDTH(70),
      .DEPTH(600)
  ) u_ram_1r1w_tiled (
      .clk_i(clk),
      .errors_o(errors[9]),
      .reads_o(activity[9])
  );

  function automatic int idle_checks();
    int count = 0;
    foreach (activity[index]) begin
      if (activity[index] == 0) begin
        count++;
      end
    end
    return count;
  endfunction

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  // resets at random points, asserted away from the clock edge
  initial begin
    int total_errors;
    // start high so that reset begins with a falling edge
    rst_n = 1'b1;
    phase = 0;
    #0.25 rst_n = 1'b0;
    repeat (5) @(negedge clk);
    rst_n = 1'b1;

    for (int unsigned cycle = 0; cycle < CYCLES; cycle++) begin
      @(negedge clk);
      if (cycle % 1000 == 999) begin
        phase++;
      end
      if ($urandom_range(4999) == 0) begin
        #0.5 rst_n = 1'b0;
        repeat ($urandom_range(3, 1)) @(negedge clk);
        rst_n = 1'b1;
      end
    end

    total_errors = 0;
    foreach (errors[index]) begin
      total_errors += errors[index];
    end
    if (total_errors != 0) begin
      $display("TEST fifo FAILED: %0d mismatches", total_errors);
    end else if (idle_checks() != 0) begin
      $display("TEST fifo FAILED: %0d checkers saw no traffic", idle_checks());
    end else begin
      $display("TEST fifo PASSED");
    end
    $finish;
  end

  umt_unit_guard #(
      .NAME("fifo")
  ) u_guard ();
endmodule
