module umt_sched_fv_tb;
  import umt_pkg::*;

  parameter int unsigned CYCLES = 400000;
  parameter int unsigned TICK_MIN = 40;
  parameter int unsigned END_BOUND = 2400;

  logic clk_i = 1'b0;
  logic rst_ni = 1'b0;
  logic slot_tick_i;
  logic enable_i;
  logic act_valid_i;
  logic late_valid_i;
  slot_t late_slot_i;
  desc_t [NUM_DESC-1:0] desc_table_i;
  cand_t [NUM_CAND-1:0] cand_table_i;
  logic [NUM_RNTI_SETS-1:0][NUM_RNTI-1:0] rnti_set_i;
  rnti_entry_t [NUM_RNTI-1:0] rnti_pool_i;
  screen_cfg_t screen_i;
  coreset_t [NUM_CELLS-1:0] dec_coreset_i;
  logic [BANK_CCES-1:0] cce_valid_i;
  logic [BANK_CCES-1:0] cce_zero_i;
  logic [BANK_CCES-1:0] cce_sat_i;
  logic [NUM_ENGINES-1:0] engine_free_i;
  logic [NUM_ENGINES-1:0] setup_go_i;
  logic [NUM_ENGINES-1:0] decode_go_i;
  logic [NUM_ENGINES-1:0] verdict_go_i;
  logic rec_ready_i;

  umt_sched_fv #(
    .TICK_MIN    (TICK_MIN),
    .ENGINE_BOUND(64),
    .READY_BOUND (8),
    .END_BOUND   (END_BOUND)
  ) u_fv (.*);

  always #1 clk_i = !clk_i;

  // tables offered to the next tick, redrawn at every tick

  // few distinct sizes and scrambling inits, so candidates repeat across descriptors
  task automatic draw_tables();
    int unsigned used;

    used = $urandom_range(1, NUM_DESC);
    for (int d = 0; d < NUM_DESC; d++) begin
      desc_table_i[d] = '0;
      desc_table_i[d].valid = (d < used) && ($urandom_range(0, 5) != 0);
      desc_table_i[d].two_sizes = $urandom_range(0, 1);
      desc_table_i[d].cell_id = CELL_W'($urandom_range(0, NUM_CELLS));
      desc_table_i[d].rnti_set = RNTI_SET_W'($urandom_range(0, 3));
      desc_table_i[d].dci_size0 = A_W'(($urandom_range(0, 9) == 0) ? $urandom_range(0, 255) : 39);
      desc_table_i[d].dci_size1 = A_W'(($urandom_range(0, 3) == 0) ? 140 : 57);
      desc_table_i[d].cinit = CINIT_W'($urandom_range(0, 1));
      desc_table_i[d].cand_first = CAND_W'($urandom_range(0, NUM_CAND - 1));
      desc_table_i[d].cand_count = CAND_CNT_W'(($urandom_range(0, 7) == 0) ?
                                             $urandom_range(0, NUM_CAND) : $urandom_range(1, 8));
      desc_table_i[d].v_mask = V_MASK_W'($urandom & $urandom);
    end
    for (int i = 0; i < NUM_CAND; i++) begin
      cand_table_i[i].al = al_e'(($urandom_range(0, 19) == 0) ? $urandom_range(5, 7) :
                               $urandom_range(0, 4));
      cand_table_i[i].first_cce = CCE_W'($urandom_range(0, 6) << $urandom_range(0, 4));
    end
    for (int s = 0; s < NUM_RNTI_SETS; s++) begin
      rnti_set_i[s] = NUM_RNTI'($urandom);
    end
    for (int r = 0; r < NUM_RNTI; r++) begin
      rnti_pool_i[r].valid = ($urandom_range(0, 3) != 0);
      rnti_pool_i[r].value = RNTI_W'($urandom);
    end
    for (int c = 0; c < NUM_CELLS; c++) begin
      dec_coreset_i[c] = '0;
      dec_coreset_i[c].base16 = 4'(c * 4);
      dec_coreset_i[c].num_cce = CCE_CNT_W'(($urandom_range(0, 7) == 0) ? 0 : 48);
      dec_coreset_i[c].pbch = ($urandom_range(0, 2) == 0);
    end
    // pbch descriptors mostly on pbch cells
    for (int d = 0; d < NUM_DESC; d++) begin
      desc_table_i[d].pbch = ($urandom_range(0, 7) == 0);
      if (32'(desc_table_i[d].cell_id) < NUM_CELLS && $urandom_range(0, 7) != 0) begin
        desc_table_i[d].pbch = dec_coreset_i[desc_table_i[d].cell_id].pbch;
      end
    end
    for (int i = 0; i < BANK_CCES; i++) begin
      cce_valid_i[i] = ($urandom_range(0, 29) != 0);
      cce_zero_i[i] = ($urandom_range(0, 29) == 0);
      cce_sat_i[i] = ($urandom_range(0, 29) == 0);
    end
    act_valid_i = ($urandom_range(0, 7) != 0);
  endtask

  int unsigned tick_wait;
  int unsigned slot_ends = 0;
  int unsigned pbch_jobs = 0;
  int unsigned pbch_aborts = 0;
  int unsigned stall_style;

  initial begin
    slot_tick_i = 1'b0;
    enable_i = 1'b1;
    late_valid_i = 1'b0;
    late_slot_i = '0;
    screen_i = '0;
    engine_free_i = '0;
    setup_go_i = '0;
    decode_go_i = '0;
    verdict_go_i = '0;
    rec_ready_i = 1'b0;
    draw_tables();
    tick_wait = TICK_MIN;
    stall_style = 0;
    repeat (3) @(negedge clk_i);
    rst_ni = 1'b1;

    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      @(negedge clk_i);

      // tables for the next tick
      if (slot_tick_i) begin
        draw_tables();
      end

      slot_tick_i = 1'b0;
      if (tick_wait == 0) begin
        slot_tick_i = 1'b1;
        enable_i = ($urandom_range(0, 15) != 0);
        tick_wait = ($urandom_range(0, 3) == 0) ? $urandom_range(TICK_MIN, 6000) :
                                                  $urandom_range(TICK_MIN, 300);
        stall_style = $urandom_range(0, 3);
      end else begin
        tick_wait--;
      end

      engine_free_i = NUM_ENGINES'($urandom);
      setup_go_i = NUM_ENGINES'($urandom);
      decode_go_i = ($urandom_range(0, 7) == 0) ? '1 : '0;
      verdict_go_i = ($urandom_range(0, 3) == 0) ? '1 : '0;
      case (stall_style)
        0: rec_ready_i = 1'b1;
        1: rec_ready_i = ($urandom_range(0, 7) == 0);
        default: rec_ready_i = $urandom_range(0, 1);
      endcase

      // reset in mid-traffic, and a tick in the first cycle after it
      if (cycle == CYCLES / 2) begin
        rst_ni = 1'b0;
        @(negedge clk_i);
        rst_ni = 1'b1;
        slot_tick_i = 1'b1;
        tick_wait = TICK_MIN;
      end
    end
    $display("umt_sched_fv: %0d cycles, %0d slot ends, %0d PBCH jobs, %0d PBCH ABORT records",
             CYCLES, slot_ends, pbch_jobs, pbch_aborts);
    $finish;
  end

  always_ff @(posedge clk_i) begin
    if (rst_ni && u_fv.rec_pop && u_fv.rec_is_end) begin
      slot_ends <= slot_ends + 1;
    end
    if (rst_ni && u_fv.job_fire && u_fv.job.pbch) begin
      pbch_jobs <= pbch_jobs + 1;
    end
    if (rst_ni && u_fv.rec_pop && u_fv.rec_end.hdr.rec_type == REC_ABORT && u_fv.rec_abort.pbch) begin
      pbch_aborts <= pbch_aborts + 1;
    end
  end

endmodule
