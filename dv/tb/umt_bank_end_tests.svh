`ifndef UMT_BANK_END_TESTS_SVH
`define UMT_BANK_END_TESTS_SVH

// a cell that runs past the end of the bank
class umt_bank_end_tests extends umt_corner_tests;
  localparam int unsigned SLOT_CYCLES = 20000;
  localparam int unsigned CLOSE_LIMIT = 60000;
  localparam real ESN0 = 14.0;

  // cell 1 covers global CCEs 240 to 271, so its CCEs 16 to 31 lie past the bank
  localparam int unsigned LOW_CCES = 16;
  localparam int unsigned HIGH_BASE16 = 15;
  localparam int unsigned HIGH_CCES = 32;

  umt_dci_tx sent[$];
  umt_dci_tx past_end;

  function new(umt_env environment);
    super.new(environment);
  endfunction

  task automatic run(input string name, output bit known, output bit test_failed,
                     output string test_reason);
    super.run("", known, test_failed, test_reason);
    known = 1'b1;
    failed = 1'b0;
    reason = "";
    case (name)
      "bank_end": bank_end();
      default: known = 1'b0;
    endcase
    if (known && !failed && ring_errors != 0) fail(ring_first_error);
    test_failed = failed;
    test_reason = reason;
  endtask

  function umt_dci_tx new_dci(int unsigned cell_id, int unsigned first_cce, umt_pkg::al_e al,
                              umt_slot_txn tables, int unsigned d, int unsigned rnti_index);
    umt_dci_tx tx = new();
    tx.cell_id = cell_id;
    tx.first_cce = first_cce;
    tx.al = al;
    tx.dci_size = int'(tables.desc[d].dci_size0);
    tx.rnti = tables.pool[rnti_index].value;
    tx.cinit = tables.desc[d].cinit;
    tx.ref_ok = 1'b1;
    repeat (tx.dci_size) tx.payload.push_back(1'($urandom));
    return tx;
  endfunction

  // descriptor 0 searches cell 0 at AL16, descriptor 1 searches cell 1 at CCEs 0 and 8
  // (AL8), which end at or before the bank's end, and at CCE 16 (AL8 and AL16), which do not
  function umt_slot_txn bank_end_tables();
    umt_slot_txn txn = new();
    logic [15:0] used[$];
    foreach (txn.pool[r]) begin
      logic [15:0] value;
      if (r >= 4) break;
      do value = 16'($urandom_range(16'hFFEF, 1)); while (value inside {used});
      used.push_back(value);
      txn.pool[r] = '{valid: 1'b1, value: value};
    end
    txn.rnti_set[1] = 16'h0009;
    txn.rnti_set[2] = 16'h0006;

    txn.desc[0].valid = 1'b1;
    txn.desc[0].cell_id = 0;
    txn.desc[0].rnti_set = 1;
    txn.desc[0].dci_size0 = 8'd57;
    txn.desc[0].cinit = umt_pkg::CINIT_W'($urandom);
    txn.desc[0].cand_first = 0;
    txn.desc[0].cand_count = 1;
    txn.cand[0] = '{first_cce: 8'd0, al: umt_pkg::AL16};

    txn.desc[1].valid = 1'b1;
    txn.desc[1].cell_id = 1;
    txn.desc[1].rnti_set = 2;
    txn.desc[1].dci_size0 = 8'd40;
    txn.desc[1].cinit = umt_pkg::CINIT_W'($urandom);
    txn.desc[1].cand_first = 1;
    txn.desc[1].cand_count = 4;
    txn.cand[1] = '{first_cce: 8'd0, al: umt_pkg::AL8};
    txn.cand[2] = '{first_cce: 8'd8, al: umt_pkg::AL8};
    txn.cand[3] = '{first_cce: 8'd16, al: umt_pkg::AL8};
    txn.cand[4] = '{first_cce: 8'd16, al: umt_pkg::AL16};

    sent.delete();
    sent.push_back(new_dci(0, 0, umt_pkg::AL16, txn, 0, 0));
    sent.push_back(new_dci(1, 0, umt_pkg::AL8, txn, 1, 1));
    sent.push_back(new_dci(1, 8, umt_pkg::AL8, txn, 1, 2));

    // a DCI that only a wrapped bank address would decode, so it is sent and never expected
    past_end = new_dci(1, 16, umt_pkg::AL8, txn, 1, 1);
    return txn;
  endfunction

  // noise on every CCE of the cell, the DCIs on their candidates
  function void render(int unsigned cell_id, umt_dci_tx dcis[$], ref byte values[$]);
    real n0 = umt_encoder::esn0_to_n0(ESN0);
    values.delete();
    repeat (working[cell_id].num_cce * umt_pkg::LLRS_PER_CCE)
      values.push_back(umt_encoder::channel_llr(0, n0));
    foreach (dcis[t]) begin
      bit bits[$];
      int unsigned slots[$];
      if (dcis[t].cell_id != cell_id) continue;
      umt_encoder::encode(dcis[t].payload, dcis[t].rnti, dcis[t].al, dcis[t].cinit, bits);
      umt_encoder::candidate_slots(working[cell_id], dcis[t].first_cce, dcis[t].al, slots);
      foreach (bits[i]) begin
        int unsigned index = slots[i/umt_pkg::LLRS_PER_REG] * umt_pkg::LLRS_PER_REG +
            i % umt_pkg::LLRS_PER_REG;
        values[index] = umt_encoder::channel_llr(bits[i] ? -1 : 1, n0);
      end
    end
  endfunction

  task automatic wait_closed(int unsigned slot);
    int unsigned waited = 0;
    while (waited < CLOSE_LIMIT && !env.scoreboard.kept.exists(slot)) begin
      @(posedge sif.clk);
      waited++;
    end
    if (!env.scoreboard.kept.exists(slot))
      fail($sformatf("slot %0d not closed within %0d cycles", slot, CLOSE_LIMIT));
  endtask

  // records of the slot against the interface specification alone
  function void check_slot(int unsigned slot);
    umt_pkg::rec_t records[$];
    int unsigned skips = 0;
    if (!env.scoreboard.kept.exists(slot)) return;
    records = env.scoreboard.kept[slot];
    foreach (records[i]) begin
      umt_pkg::rec_hdr_t hdr = header(records[i]);
      umt_pkg::rec_skip_t skip = umt_pkg::rec_skip_t'(records[i]);
      umt_pkg::rec_dci_t dci = umt_pkg::rec_dci_t'(records[i]);
      umt_pkg::rec_slot_end_t slot_end = umt_pkg::rec_slot_end_t'(records[i]);
      case (hdr.rec_type)
        umt_pkg::REC_SKIP: begin
          skips++;
          if (skip.cand.cell_id != 1 || skip.cand.first_cce != 16 ||
              !(int'(skip.cand_idx) inside {3, 4}) || skip.reason != umt_pkg::SKIP_CCE_RANGE)
            fail($sformatf("slot %0d: %s", slot, umt_scoreboard::describe(records[i])));
        end
        umt_pkg::REC_DCI: begin
          if (dci.cand.cell_id == 1 && dci.cand.first_cce == 16)
            fail($sformatf("slot %0d: DCI past the end of the bank: %s", slot,
                           umt_scoreboard::describe(records[i])));
        end
        umt_pkg::REC_SLOT_END: begin
          if (slot_end.pairs != 5 || slot_end.decodes != 3 || slot_end.skips != 2 ||
              slot_end.merged != 0 || slot_end.aborts != 0 || slot_end.flags != 0)
            fail($sformatf("slot %0d: expected 5 pairs, 3 decodes, 2 skips: %s", slot,
                           umt_scoreboard::describe(records[i])));
        end
        default: ;
      endcase
    end
    if (skips != 2) fail($sformatf("slot %0d: %0d SKIP records, expected 2", slot, skips));

    foreach (sent[t]) begin
      int unsigned seen = 0;
      foreach (records[i]) begin
        umt_pkg::rec_dci_t dci = umt_pkg::rec_dci_t'(records[i]);
        if (dci.hdr.rec_type == umt_pkg::REC_DCI && int'(dci.cand.cell_id) == sent[t].cell_id &&
            int'(dci.cand.first_cce) == sent[t].first_cce && dci.cand.al == sent[t].al &&
            dci.rnti == sent[t].rnti)
          seen++;
      end
      if (seen != 1)
        fail($sformatf("slot %0d: %0d DCI records for %s", slot, seen, sent[t].convert2string()));
    end
  endfunction

  task automatic bank_end();
    umt_pkg::coreset_t cells[umt_pkg::NUM_CELLS];
    umt_slot_txn tables;
    umt_dci_tx high_dcis[$];
    byte values[$];
    int unsigned slot;

    foreach (cells[c]) cells[c] = '0;
    cells[0] = plain_coreset(0, LOW_CCES);
    cells[1] = plain_coreset(HIGH_BASE16, HIGH_CCES);

    env.seq.irq_enable = 3'b100;
    env.scoreboard.keep_records = 1'b1;
    bring_up(6);
    issue_slots = 1'b1;
    write_coresets(cells);
    commit_coresets(cells, env.seq.hw_slot + 1);
    wait_ticks_apart(300);
    tick_slot();

    // ranges are not wrapped at 256, so the cells do not overlap
    expect_error(-1, "tick into cells that end at CCE 15 and 271");

    slot = filling.slot;
    tables = bank_end_tables();
    late_tables(tables);
    render(0, sent, values);
    send_cell(0, values);
    high_dcis = sent;
    high_dcis.push_back(past_end);
    render(1, high_dcis, values);
    send_cell(1, values);
    filling.tx = sent;
    expect_error(int'(umt_pkg::ERR_STREAM_RANGE), "cell 1 streamed past the end of the bank",
                 int'(slot));

    wait_ticks_apart(SLOT_CYCLES);
    tick_slot();
    wait_closed(slot);
    expect_error(int'(umt_pkg::ERR_DESC_INVALID), "pairs past the end of the bank",
                 int'(env.seq.hw_slot));
    wait_ticks_apart(SLOT_CYCLES);
    tick_slot();
    settle();
    if (failed) return;
    expect_error(-1, "after the slot");

    check_slot(slot);
    env.scoreboard.keep_records = 1'b0;
  endtask
endclass

`endif
