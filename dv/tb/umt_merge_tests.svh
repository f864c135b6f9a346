`ifndef UMT_MERGE_TESTS_SVH
`define UMT_MERGE_TESTS_SVH

typedef class umt_tests;

// merging of identical (candidate, size) pairs across search spaces
class umt_merge_tests;
  umt_tests tests;
  umt_env env;
  bit failed;
  string reason;
  int noise_seed;

  // case slots hold a few decodes, so they run on shorter slots than the 125 us default
  localparam int unsigned CASE_SLOT_CYCLES = 30000;
  localparam int unsigned DEADLINE_SLOT_CYCLES = 3000;
  localparam int unsigned NOISE_SIGMA = 16;
  localparam longint unsigned DRAIN_CYCLES = 4 * 71875;

  function new(umt_tests owner);
    tests = owner;
    env = owner.env;
    noise_seed = owner.seed;
  endfunction

  static task automatic dispatch(umt_tests owner, output bit known, output bit failed_o,
                                 output string reason_o);
    umt_merge_tests merge = new(owner);
    merge.run(owner.name, known, failed_o, reason_o);
  endtask

  local function void fail(string text);
    if (!failed) reason = text;
    failed = 1'b1;
    $display("error: merge: %s", text);
  endfunction

  task automatic run(input string name, output bit known, output bit failed_o,
                     output string reason_o);
    known = 1'b1;
    failed = 1'b0;
    reason = "";
    case (name)
      "shared_candidate": case_test('{"merge_shared"});
      "merge_cinit": case_test('{"merge_cinit"});
      "merge_sizes": case_test('{"merge_sizes"});
      "merge_deadline": merge_deadline();
      "merge_list_full": merge_list_full();
      default: known = 1'b0;
    endcase
    failed_o = failed;
    reason_o = reason;
  endtask

  // stored slots with transmitted dcis

  task automatic case_test(string prefixes[$]);
    umt_slot_txn slots[$];
    tests.load_cases(prefixes, slots);
    if (tests.failed) return;
    tests.randomize_traffic(1'b1);
    env.seq.screen.dtx_enable = 1'b1;
    env.seq.slot_cycles = CASE_SLOT_CYCLES;
    env.scoreboard.keep_records = 1'b1;
    tests.bring_up();
    tests.run_slots(slots);
    check_slots(slots, 1'b1);
  endtask

  // noise slots

  function byte noise_llr();
    int value = $dist_normal(noise_seed, 0, NOISE_SIGMA);
    if (value > 127) value = 127;
    if (value < -128) value = -128;
    return byte'(value);
  endfunction

  function void noise_cell(umt_slot_txn txn, int unsigned cell_index, int unsigned base16,
                           int unsigned num_cce);
    byte values[$];
    txn.coreset[cell_index] = '0;
    txn.coreset[cell_index].base16 = 4'(base16);
    txn.coreset[cell_index].num_cce = umt_pkg::CCE_CNT_W'(num_cce);
    txn.coreset[cell_index].duration = 2'd1;
    txn.coreset[cell_index].bundle_size = 3'd6;
    txn.coreset[cell_index].il_size = 3'd2;
    for (int unsigned i = 0; i < num_cce * umt_pkg::LLRS_PER_CCE; i++) values.push_back(noise_llr());
    txn.set_cell_llrs(cell_index, values);
  endfunction

  // sixteen distinct valid rntis
  function void random_pool(umt_slot_txn txn);
    bit used[int unsigned];
    foreach (txn.pool[r]) begin
      int unsigned value;
      do value = $urandom_range(32'hFFEF, 1); while (used.exists(value));
      used[value] = 1'b1;
      txn.pool[r].valid = 1'b1;
      txn.pool[r].value = umt_pkg::RNTI_W'(value);
    end
  endfunction

  function void set_desc(umt_slot_txn txn, int unsigned d, int unsigned cell_index, int unsigned rnti_set,
                         int unsigned size0, int unsigned size1, bit two_sizes,
                         logic [umt_pkg::CINIT_W-1:0] cinit, int unsigned first, int unsigned count);
    txn.desc[d] = '0;
    txn.desc[d].valid = 1'b1;
    txn.desc[d].cell_id = umt_pkg::CELL_W'(cell_index);
    txn.desc[d].rnti_set = umt_pkg::RNTI_SET_W'(rnti_set);
    txn.desc[d].two_sizes = two_sizes;
    txn.desc[d].dci_size0 = umt_pkg::A_W'(size0);
    txn.desc[d].dci_size1 = umt_pkg::A_W'(size1);
    txn.desc[d].cinit = cinit;
    txn.desc[d].cand_first = umt_pkg::CAND_W'(first);
    txn.desc[d].cand_count = umt_pkg::CAND_CNT_W'(count);
  endfunction

  // aligned candidates of one cell, highest aggregation level first
  function int unsigned aligned_cands(umt_slot_txn txn, int unsigned num_cce, int unsigned lowest_al,
                                      int unsigned limit);
    int unsigned count = 0;
    for (int al = 4; al >= int'(lowest_al); al--) begin
      for (int unsigned cce = 0; cce + (1 << al) <= num_cce; cce += (1 << al)) begin
        if (count == limit) return count;
        txn.cand[count].first_cce = umt_pkg::CCE_W'(cce);
        txn.cand[count].al = umt_pkg::al_e'(al);
        count++;
      end
    end
    return count;
  endfunction

  // 28 candidates at AL16, AL8 and AL4 under four descriptors, so that 98 pairs make 56
  // decodes of which 28 are merged three ways or two ways
  function umt_slot_txn deadline_slot(int unsigned index);
    umt_slot_txn txn = new();
    logic [umt_pkg::CINIT_W-1:0] common = umt_pkg::CINIT_W'($urandom);
    logic [umt_pkg::CINIT_W-1:0] other = common ^ umt_pkg::CINIT_W'(32'h1234_5);
    int unsigned count;
    txn.name = $sformatf("merge_deadline_%0d", index);
    noise_cell(txn, 0, 0, 64);
    count = aligned_cands(txn, 64, 2, 28);
    random_pool(txn);
    txn.rnti_set[1] = 16'h003F;
    txn.rnti_set[2] = 16'h0FF0;
    txn.rnti_set[3] = 16'hC001;
    set_desc(txn, 0, 0, 1, 40, 0, 1'b0, common, 0, count);
    set_desc(txn, 1, 0, 2, 40, 0, 1'b0, common, 0, count);
    set_desc(txn, 2, 0, 3, 40, 0, 1'b0, other, 0, count / 2);
    set_desc(txn, 3, 0, 1, 40, 60, 1'b1, common, count / 2, count - count / 2);
    return txn;
  endfunction

  umt_slot_txn deadline_slots[$];
  int unsigned closed_before[$];
  umt_slot_txn current_slot;
  umt_slot_txn next_slot;
  int unsigned slot_index;

  task automatic wait_closed(int unsigned slot);
    for (int unsigned waited = 0; waited < DEADLINE_SLOT_CYCLES * 40; waited++) begin
      if (env.scoreboard.kept.exists(slot)) return;
      @(posedge env.sif.clk);
    end
    fail($sformatf("slot %0d did not close with the firmware reading", slot));
  endtask

  // deadline aborts of merged decodes while records are held back
  task automatic merge_deadline();
    int unsigned merged_aborts = 0;
    int unsigned merged_verdicts = 0;
    deadline_slots.delete();
    for (int i = 0; i < 4; i++) deadline_slots.push_back(deadline_slot(i));
    tests.randomize_traffic(1'b1);
    env.fw_min_delay = 10;
    env.fw_max_delay = 200;
    env.fw_max_batch = 64;
    env.seq.ring_log2 = 4;
    env.seq.screen.dtx_enable = 1'b1;
    env.seq.slot_cycles = DEADLINE_SLOT_CYCLES;
    env.scoreboard.keep_records = 1'b1;
    tests.bring_up();
    tests.expect_enable_slot();
    closed_before.delete();
    closed_before.push_back(env.seq.hw_slot - 1);
    closed_before.push_back(env.seq.hw_slot);

    // firmware stops reading through every other slot, so the ring fills and the engines
    // stall on their output while the previous slot decodes. The slots run one by one
    // because Verilator 5.052 crashed on a forked process here.
    // The loop index and the slot handles live in the class, because Verilator 5.052
    // crashed when this loop read its foreach index and queue entries after the body had
    // waited.
    env.seq.start(deadline_slots[0]);
    for (slot_index = 0; slot_index < deadline_slots.size(); slot_index++) begin
      current_slot = deadline_slots[slot_index];
      next_slot = (slot_index + 1 < deadline_slots.size()) ? deadline_slots[slot_index+1] : null;
      env.fw_hold = (slot_index % 2) == 1;
      env.seq.fill_slot(current_slot, next_slot);

      // a tick while the slot two back is still closing would make this slot an overrun,
      // so the firmware drains that slot first
      env.fw_hold = 1'b0;
      if (slot_index >= 1) wait_closed(closed_before[slot_index]);
      if (failed) break;
      env.seq.end_slot(current_slot);
      closed_before.push_back(current_slot.slot);
    end
    env.fw_hold = 1'b0;
    env.drain(DRAIN_CYCLES);
    check_slots(deadline_slots, 1'b0);

    foreach (deadline_slots[i]) begin
      int unsigned slot = deadline_slots[i].slot;
      if (!env.scoreboard.kept.exists(slot)) continue;
      foreach (env.scoreboard.kept[slot][j]) begin
        umt_pkg::rec_t rec = env.scoreboard.kept[slot][j];
        umt_pkg::rec_abort_t abort_rec = umt_pkg::rec_abort_t'(rec);
        umt_pkg::rec_dtx_t dtx = umt_pkg::rec_dtx_t'(rec);
        if (rec[2:0] == umt_pkg::REC_ABORT && $countones(abort_rec.desc_mask) > 1) merged_aborts++;
        if (rec[2:0] == umt_pkg::REC_DTX && $countones(dtx.desc_mask) > 1) merged_verdicts++;
      end
    end
    $display("merge_deadline: %0d ABORT and %0d DTX records of merged decodes", merged_aborts,
             merged_verdicts);
    if (merged_aborts == 0) fail("the deadline aborted no merged decode");
    if (merged_verdicts == 0) fail("no merged decode reached its verdict");
  endtask

  // a slot that fits the decode list only after merging, then one that overflows it
  function umt_slot_txn fits_slot();
    umt_slot_txn txn = new();
    int unsigned count = (umt_pkg::NUM_DECODES == 256) ? 100 : 30;
    logic [umt_pkg::CINIT_W-1:0] cinit = umt_pkg::CINIT_W'($urandom);
    txn.name = "merge_list_fits";
    noise_cell(txn, 0, 0, count);
    for (int i = 0; i < int'(count); i++) begin
      txn.cand[i].first_cce = umt_pkg::CCE_W'(i);
      txn.cand[i].al = umt_pkg::AL1;
    end
    random_pool(txn);
    txn.rnti_set[1] = 16'h003F;
    txn.rnti_set[2] = 16'h03F0;
    txn.rnti_set[3] = 16'hFC00;
    for (int d = 0; d < 3; d++) set_desc(txn, d, 0, d + 1, 20, 0, 1'b0, cinit, 0, count);
    return txn;
  endfunction

  // descriptor 0 leaves room for eight decodes, descriptor 1 takes it with its first size on
  // eight candidates, misses on eight more and hits with its second size on all sixteen,
  // and descriptor 2 hits eight decodes once the list is full
  function umt_slot_txn overflow_slot();
    umt_slot_txn txn = new();
    int unsigned num_cce = (umt_pkg::NUM_DECODES == 256) ? 128 : 64;
    int unsigned count = umt_pkg::NUM_DECODES - 8;
    logic [umt_pkg::CINIT_W-1:0] cinit = umt_pkg::CINIT_W'($urandom);
    txn.name = "merge_list_overflow";
    noise_cell(txn, 0, 0, num_cce);
    if (aligned_cands(txn, num_cce, 0, count) != count) fail("overflow slot has too few candidates");
    random_pool(txn);
    txn.rnti_set[1] = 16'h00FF;
    txn.rnti_set[2] = 16'h0F0F;
    txn.rnti_set[3] = 16'hF000;
    set_desc(txn, 0, 0, 1, 20, 0, 1'b0, cinit, 0, count);
    set_desc(txn, 1, 0, 2, 30, 20, 1'b1, cinit, 0, 16);
    set_desc(txn, 2, 0, 3, 20, 0, 1'b0, cinit, count - 8, 8);
    return txn;
  endfunction

  task automatic read_list_full(output bit set);
    logic [31:0] value;
    env.axil.read_ok(umt_pkg::REG_ERR_STATUS, value);
    set = value[int'(umt_pkg::ERR_LIST_FULL)];
  endtask

  task automatic merge_list_full();
    umt_slot_txn fits[$];
    umt_slot_txn overflow[$];
    umt_slot_txn all[$];
    bit list_full;
    int unsigned count = (umt_pkg::NUM_DECODES == 256) ? 100 : 30;
    fits.push_back(fits_slot());
    overflow.push_back(overflow_slot());
    tests.randomize_traffic(1'b1);
    env.seq.screen.dtx_enable = 1'b1;
    env.seq.ring_log2 = 6;
    env.scoreboard.keep_records = 1'b1;
    tests.bring_up();

    tests.run_slots(fits);
    read_list_full(list_full);
    if (list_full) fail("LIST_FULL error set by a slot that fits after merging");
    expect_slot_end(fits[0], 3 * count, count, 0, 2 * count);

    tests.run_slots(overflow);
    read_list_full(list_full);
    if (!list_full) fail("LIST_FULL error not set by a slot that overflows the decode list");
    expect_slot_end(overflow[0], umt_pkg::NUM_DECODES + 32, umt_pkg::NUM_DECODES, 8, 24);

    all = fits;
    all.push_back(overflow[0]);
    check_slots(all, 1'b0);
  endtask

  // slot-end counts worked out from the stimulus
  function void expect_slot_end(umt_slot_txn txn, int unsigned pairs, int unsigned decodes,
                                int unsigned skips, int unsigned merged);
    umt_pkg::rec_slot_end_t slot_end;
    if (!env.scoreboard.kept.exists(txn.slot) || env.scoreboard.kept[txn.slot].size() == 0) begin
      fail($sformatf("%s: no records kept for slot %0d", txn.name, txn.slot));
      return;
    end
    slot_end = umt_pkg::rec_slot_end_t'(env.scoreboard.kept[txn.slot][$]);
    if (slot_end.pairs != 10'(pairs) || slot_end.decodes != 10'(decodes) ||
        slot_end.skips != 10'(skips) || slot_end.merged != 10'(merged))
      fail($sformatf(
           "%s: SLOT_END pairs %0d decodes %0d skips %0d merged %0d, expected %0d %0d %0d %0d",
           txn.name,
           slot_end.pairs,
           slot_end.decodes,
           slot_end.skips,
           slot_end.merged,
           pairs,
           decodes,
           skips,
           merged
           ));
  endfunction

  // record checks that do not use the model

  static function string pair_key(int unsigned d, int unsigned i, int unsigned sel);
    return $sformatf("%0d/%0d/%0d", d, i, sel);
  endfunction

  // descriptors with an enumerated pair of this decode that no SKIP record names
  function logic [umt_pkg::DESC_MASK_W-1:0] contributors(umt_slot_txn txn, bit skipped[string],
                                                         umt_pkg::rec_cand_t cand,
                                                         logic [umt_pkg::CINIT_W-1:0] cinit);
    logic [umt_pkg::DESC_MASK_W-1:0] found = '0;
    for (int d = 0; d < umt_pkg::NUM_DESC; d++) begin
      umt_pkg::desc_t desc = txn.desc[d];
      if (!desc.valid || desc.cell_id != cand.cell_id || desc.cinit != cinit) continue;
      for (int i = int'(desc.cand_first); i < int'(desc.cand_first) + int'(desc.cand_count); i++) begin
        if (i >= umt_pkg::NUM_CAND) break;
        for (int sel = 0; sel <= int'(desc.two_sizes); sel++) begin
          logic [umt_pkg::A_W-1:0] size = (sel != 0) ? desc.dci_size1 : desc.dci_size0;
          if (txn.cand[i].first_cce != cand.first_cce || txn.cand[i].al != cand.al) continue;
          if (size != cand.dci_size || skipped.exists(pair_key(d, i, sel))) continue;
          found[d] = 1'b1;
        end
      end
    end
    return found;
  endfunction

  static function int lowest(logic [umt_pkg::DESC_MASK_W-1:0] mask);
    for (int d = 0; d < umt_pkg::DESC_MASK_W; d++) if (mask[d]) return d;
    return -1;
  endfunction

  function logic [umt_pkg::NUM_RNTI-1:0] desc_rntis(umt_slot_txn txn, int unsigned d);
    logic [umt_pkg::NUM_RNTI-1:0] mask;
    for (int r = 0; r < umt_pkg::NUM_RNTI; r++)
      mask[r] = txn.rnti_set[txn.desc[d].rnti_set][r] && txn.pool[r].valid;
    return mask;
  endfunction

  // owners, flags, descriptor masks and the slot-end counts of every slot, and with
  // transmitted dcis every one of them found
  function void check_slots(umt_slot_txn slots[$], bit all_found);
    foreach (slots[n]) begin
      umt_slot_txn txn = slots[n];
      umt_pkg::rec_t records[$];
      bit skipped[string];
      bit decode_keys[string];
      int unsigned enumerated = 0;
      int unsigned kept_pairs = 0;
      if (!env.scoreboard.kept.exists(txn.slot)) begin
        fail($sformatf("%s: slot %0d never closed", txn.name, txn.slot));
        continue;
      end
      records = env.scoreboard.kept[txn.slot];

      foreach (records[j]) begin
        umt_pkg::rec_skip_t skip = umt_pkg::rec_skip_t'(records[j]);
        if (skip.hdr.rec_type == umt_pkg::REC_SKIP)
          skipped[pair_key(int'(skip.cand.desc), int'(skip.cand_idx), int'(skip.size_sel))] = 1'b1;
      end

      // unique keys among the pairs that were not skipped
      for (int d = 0; d < umt_pkg::NUM_DESC; d++) begin
        umt_pkg::desc_t desc = txn.desc[d];
        if (!desc.valid) continue;
        for (int i = int'(desc.cand_first); i < int'(desc.cand_first) + int'(desc.cand_count); i++) begin
          if (i >= umt_pkg::NUM_CAND) break;
          for (int sel = 0; sel <= int'(desc.two_sizes); sel++) begin
            logic [umt_pkg::A_W-1:0] size = (sel != 0) ? desc.dci_size1 : desc.dci_size0;
            enumerated++;
            if (skipped.exists(pair_key(d, i, sel))) continue;
            kept_pairs++;
            decode_keys[$sformatf("%0d/%0d/%0d/%0d/%08h", desc.cell_id, txn.cand[i].first_cce,
                                  txn.cand[i].al, size, desc.cinit)] = 1'b1;
          end
        end
      end

      foreach (records[j]) begin
        umt_pkg::rec_t rec = records[j];
        umt_pkg::rec_dci_t dci = umt_pkg::rec_dci_t'(rec);
        umt_pkg::rec_dtx_t dtx = umt_pkg::rec_dtx_t'(rec);
        umt_pkg::rec_abort_t abort_rec = umt_pkg::rec_abort_t'(rec);
        umt_pkg::rec_slot_end_t slot_end = umt_pkg::rec_slot_end_t'(rec);
        logic [umt_pkg::DESC_MASK_W-1:0] from;
        logic [umt_pkg::DESC_MASK_W-1:0] holders;
        logic [umt_pkg::NUM_RNTI-1:0] merged_mask;
        string what = env.scoreboard.describe(rec);

        case (rec[2:0])
          umt_pkg::REC_DCI, umt_pkg::REC_DTX, umt_pkg::REC_ABORT: begin
            if (int'(dci.cand.desc) >= umt_pkg::NUM_DESC) begin
              fail($sformatf("%s: record names descriptor %0d: %s", txn.name, dci.cand.desc, what));
              continue;
            end
            from = contributors(txn, skipped, dci.cand, txn.desc[int'(dci.cand.desc)].cinit);
            if (from == 0) begin
              fail($sformatf("%s: record of no enumerated pair: %s", txn.name, what));
              continue;
            end
            merged_mask = '0;
            for (int d = 0; d < umt_pkg::NUM_DESC; d++) if (from[d]) merged_mask |= desc_rntis(txn, d);
          end
          default: ;
        endcase

        case (rec[2:0])
          umt_pkg::REC_DCI: begin
            holders = '0;
            for (int d = 0; d < umt_pkg::NUM_DESC; d++) begin
              logic [umt_pkg::NUM_RNTI-1:0] rntis = desc_rntis(txn, d);
              if (from[d] && rntis[dci.rnti_idx]) holders[d] = 1'b1;
            end
            if (holders == 0) fail($sformatf("%s: DCI for an RNTI no contributor holds: %s", txn.name, what));
            else if (int'(dci.cand.desc) != lowest(holders) || dci.hdr.flag != ($countones(holders) > 1))
              fail($sformatf("%s: DCI owner %0d flag %0b, descriptors holding the RNTI %08h: %s",
                             txn.name, dci.cand.desc, dci.hdr.flag, holders, what));
          end
          umt_pkg::REC_DTX: begin
            if (int'(dtx.cand.desc) != lowest(from) || dtx.desc_mask != from)
              fail($sformatf("%s: DTX desc %0d desc_mask %08h, contributors %08h: %s", txn.name,
                             dtx.cand.desc, dtx.desc_mask, from, what));
          end
          umt_pkg::REC_ABORT: begin
            if (int'(abort_rec.cand.desc) != lowest(from) || abort_rec.desc_mask != from ||
                abort_rec.rnti_mask != merged_mask)
              fail($sformatf("%s: ABORT desc %0d desc_mask %08h mask %04h, contributors %08h mask %04h: %s",
                             txn.name, abort_rec.cand.desc, abort_rec.desc_mask,
                             abort_rec.rnti_mask, from, merged_mask, what));
          end
          umt_pkg::REC_SLOT_END: begin
            if (slot_end.flags[umt_pkg::SE_ENUM_BUDGET]) fail($sformatf("%s: enumeration budget hit", txn.name));
            else if (slot_end.pairs != 10'(enumerated) || slot_end.decodes != 10'(decode_keys.num()) ||
                     slot_end.merged != 10'(kept_pairs - decode_keys.num()))
              fail($sformatf("%s: SLOT_END pairs %0d decodes %0d merged %0d, tables give %0d %0d %0d",
                             txn.name, slot_end.pairs, slot_end.decodes, slot_end.merged, enumerated,
                             decode_keys.num(), kept_pairs - decode_keys.num()));
          end
          default: ;
        endcase
      end

      if (!all_found) continue;
      foreach (txn.tx[t]) begin
        umt_dci_tx tx = txn.tx[t];
        int unsigned seen = 0;
        foreach (records[j]) begin
          umt_pkg::rec_dci_t dci = umt_pkg::rec_dci_t'(records[j]);
          if (dci.hdr.rec_type != umt_pkg::REC_DCI || int'(dci.cand.desc) >= umt_pkg::NUM_DESC) continue;
          if (int'(dci.cand.cell_id) == tx.cell_id && int'(dci.cand.first_cce) == tx.first_cce &&
              dci.cand.al == tx.al && int'(dci.cand.dci_size) == tx.dci_size && dci.rnti == tx.rnti &&
              txn.desc[int'(dci.cand.desc)].cinit == tx.cinit)
            seen++;
        end
        if (seen != 1)
          fail($sformatf("%s: %0d DCI records for the transmitted %s", txn.name, seen,
                         tx.convert2string()));
      end
    end
  endfunction
endclass

`endif
