module umt_sched_merge_fv_tb;
  import umt_pkg::*;

  parameter int unsigned CYCLES = 200000;

  logic clk_i = 1'b0;
  logic rst_ni = 1'b0;
  logic clear_i;
  logic take_i;
  sched_pair_t pair_i;

  umt_sched_merge_fv #(
    .TRACK_DEPTH(NUM_DECODES)
  ) u_fv (.*);

  always #1 clk_i = !clk_i;

  int unsigned slot_pairs;
  logic [DESC_W-1:0] desc;

  // few keys per slot so that pairs meet, often back to back
  task automatic draw_pair();
    pair_i = '0;
    pair_i.reason = ($urandom_range(0, 7) == 0) ? skip_e'($urandom_range(1, 9)) : SKIP_NONE;
    pair_i.entry.cell_id = CELL_W'($urandom_range(0, NUM_CELLS - 1));
    pair_i.entry.al = al_e'($urandom_range(0, 4));
    pair_i.entry.first_cce = CCE_W'($urandom_range(0, 1) << pair_i.entry.al);
    pair_i.entry.global_cce = {pair_i.entry.cell_id[0], pair_i.entry.first_cce[CCE_W-2:0]};
    pair_i.entry.dci_size = $urandom_range(0, 1) ? A_W'(PBCH_A) : A_W'(57);
    pair_i.entry.cinit = CINIT_W'($urandom_range(0, 1));
    if ($urandom_range(0, 3) == 0 && 32'(desc) < NUM_DESC - 1) begin
      desc = desc + 1'b1;
    end
    pair_i.entry.desc = desc;
    pair_i.entry.rnti_mask = NUM_RNTI'($urandom);
    pair_i.entry.cce_zero_any = $urandom_range(0, 1);
    pair_i.entry.cce_sat_any = $urandom_range(0, 1);
    pair_i.cand_idx = CAND_W'($urandom);
    pair_i.size_sel = $urandom_range(0, 1);

    // pbch pairs on the same cces and a as pdcch ones
    if ($urandom_range(0, 2) == 0) begin
      pair_i.entry.pbch = 1'b1;
      pair_i.entry.v = V_W'($urandom_range(0, 1));
      pair_i.entry.al = PBCH_AL;
      pair_i.entry.first_cce = CCE_W'($urandom_range(0, 1) << PBCH_AL);
      pair_i.entry.global_cce = {pair_i.entry.cell_id[0], pair_i.entry.first_cce[CCE_W-2:0]};
      pair_i.entry.dci_size = A_W'(PBCH_A);
      pair_i.entry.rnti_mask = '0;
      pair_i.size_sel = 1'b0;
    end
  endtask

  initial begin
    clear_i = 1'b0;
    take_i = 1'b0;
    pair_i = '0;
    desc = '0;
    slot_pairs = 0;
    repeat (3) @(negedge clk_i);
    rst_ni = 1'b1;

    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      @(negedge clk_i);
      clear_i = 1'b0;
      take_i = 1'b0;
      if (slot_pairs >= NUM_DECODES - 4 || $urandom_range(0, 499) == 0) begin
        // a new slot once the stage has drained
        if (!u_fv.busy) begin
          clear_i = 1'b1;
          desc = '0;
          slot_pairs = 0;
        end
      end else if ($urandom_range(0, 3) != 0) begin
        take_i = 1'b1;
        draw_pair();
        slot_pairs++;
      end
    end
    $display("umt_sched_merge_fv: %0d cycles", CYCLES);
    $finish;
  end

endmodule
