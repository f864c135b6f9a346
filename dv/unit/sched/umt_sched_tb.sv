module umt_sched_tb;
  import umt_pkg::*;

  `include "umt_sched_tb_classes.svh"
  `include "umt_sched_env.svh"

  logic clk = 1'b0;
  always #1 clk = !clk;

  umt_sched_if bus (.clk(clk));

  umt_sched dut (
      .clk_i(clk),
      .rst_ni(bus.rst_n),
      .slot_tick_i(bus.slot_tick),
      .enable_i(bus.enable),
      .act_valid_i(bus.act_valid),
      .act_slot_i(bus.act_slot),
      .late_valid_i(bus.late_valid),
      .late_slot_i(bus.late_slot),
      .desc_idx_o(bus.desc_idx),
      .desc_i(bus.desc),
      .cand_idx_o(bus.cand_idx),
      .cand_i(bus.cand),
      .rnti_set_i(bus.rnti_set),
      .rnti_pool_i(bus.rnti_pool),
      .screen_i(bus.screen),
      .dec_coreset_i(bus.dec_coreset),
      .cce_valid_i(bus.cce_valid),
      .cce_zero_i(bus.cce_zero),
      .cce_sat_i(bus.cce_sat),
      .job_valid_o(bus.job_valid),
      .job_o(bus.job),
      .job_ready_i(bus.job_ready),
      .abort_o(bus.abort),
      .report_valid_i(bus.report_valid),
      .report_i(bus.report),
      .rec_valid_o(bus.rec_valid),
      .rec_ready_i(bus.rec_ready),
      .rec_o(bus.rec),
      .cur_slot_o(bus.cur_slot),
      .cur_slot_valid_o(bus.cur_slot_valid),
      .err_set_o(bus.err_set),
      .abort_rec_o(bus.abort_rec),
      .overrun_o(bus.overrun),
      .busy_o(bus.busy)
  );

  // record port handshake
  rec_hold_a : assert property (@(posedge clk) disable iff (!bus.rst_n)
      bus.rec_valid && !bus.rec_ready |=> bus.rec_valid && $stable(bus.rec))
  else env.fail("record withdrawn or changed while stalled");

  // one engine at a time, only a ready one, never in a tick's cycle
  job_onehot_a : assert property (@(posedge clk) disable iff (!bus.rst_n)
      $onehot0(bus.job_valid))
  else env.fail("job offered to several engines");
  job_ready_a : assert property (@(posedge clk) disable iff (!bus.rst_n)
      (bus.job_valid & ~bus.job_ready) == '0)
  else env.fail("job offered to an engine that is not ready");
  job_tick_a : assert property (@(posedge clk) disable iff (!bus.rst_n)
      !(bus.slot_tick && bus.job_valid != '0))
  else env.fail("job offered in a tick's cycle");
  abort_tick_a : assert property (@(posedge clk) disable iff (!bus.rst_n)
      bus.abort == bus.slot_tick)
  else env.fail("abort_o does not follow the tick");

  umt_sched_env env;

  initial begin
    longint unsigned seed;
    int unsigned slots;

    seed = 1;
    slots = NUM_ENGINES > 1 ? 70 : 110;
    void'($value$plusargs("UMT_SEED=%d", seed));
    void'($value$plusargs("UMT_SLOTS=%d", slots));
    bus.rst_n = 1'b0;
    bus.slot_tick = 1'b0;
    env = new(bus, seed, slots);
    env.trace = $test$plusargs("UMT_TRACE");

    // diagnosis only: model the scheduler without the class budget
    env.class_budget = !$test$plusargs("UMT_NO_CLASS_BUDGET");
    env.run();
    if (env.errors == 0) $display("TEST sched PASSED");
    else $display("TEST sched FAILED: %0d errors, first at %s", env.errors, env.first_error);
    $finish;
  end

  umt_unit_guard #(
      .NAME("sched")
  ) u_guard ();
endmodule
