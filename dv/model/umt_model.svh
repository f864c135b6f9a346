`ifndef UMT_MODEL_SVH
`define UMT_MODEL_SVH

`include "umt_scl_model.svh"

// one unique decode of a slot and its verdict records
class umt_model_decode;
  int unsigned index;
  int unsigned cell_id;
  int unsigned first_cce;
  umt_pkg::al_e al;
  int unsigned dci_size;
  logic [umt_pkg::CINIT_W-1:0] cinit;
  bit pbch;
  int unsigned v;
  int unsigned desc;
  logic [umt_pkg::DESC_MASK_W-1:0] desc_mask;
  logic [umt_pkg::NUM_RNTI-1:0] rnti_mask;
  int unsigned owner[umt_pkg::NUM_RNTI];
  bit multi[umt_pkg::NUM_RNTI];

  umt_scl_model::code_t code;
  umt_scl_model::quality_t quality;
  umt_scl_model::scl_result_t result;
  umt_scl_model::rnti_result_t decision;
  umt_scl_model::pbch_decision_t pbch_decision;
  int unsigned best_metric;
  bit cce_zero_any;
  bit cce_sat_any;

  umt_pkg::rec_t records[$];
  int unsigned num_dci;
  int unsigned num_dtx;
  int unsigned num_pbch;

  // the merge key; a PDCCH pair has v = 0
  function bit same_pair(int unsigned cell_index, int unsigned cce, umt_pkg::al_e level, int unsigned size,
                         logic [umt_pkg::CINIT_W-1:0] init, bit mode = 1'b0,
                         int unsigned hypothesis = 0);
    return cell_index == cell_id && cce == first_cce && level == al && size == dci_size && init == cinit &&
        mode == pbch && hypothesis == v;
  endfunction

  function umt_pkg::rec_cand_t cand_field(int unsigned descriptor);
    umt_pkg::rec_cand_t cand;
    cand.cell_id = umt_pkg::CELL_W'(cell_id);
    cand.al = al;
    cand.first_cce = umt_pkg::CCE_W'(first_cce);
    cand.dci_size = umt_pkg::A_W'(dci_size);
    cand.desc = umt_pkg::DESC_W'(descriptor);
    return cand;
  endfunction

  // the record an abort gives, stage left to the caller
  function umt_pkg::rec_t abort_record(int unsigned slot, umt_pkg::abort_stage_e stage);
    umt_pkg::rec_abort_t rec;
    rec = '0;
    rec.hdr.rec_type = umt_pkg::REC_ABORT;
    rec.hdr.slot = umt_pkg::SLOT_W'(slot);
    rec.cand = cand_field(desc);
    rec.stage = stage;
    rec.rnti_mask = rnti_mask;
    rec.desc_mask = desc_mask;
    rec.pbch = pbch;
    rec.v = umt_pkg::V_W'(v);
    return umt_pkg::rec_t'(rec);
  endfunction

  function string convert2string();
    if (pbch)
      return $sformatf("PBCH decode %0d cell %0d cce %0d N_ID %0d v %0d desc %0d", index, cell_id,
                       first_cce, cinit, v, desc);
    return $sformatf("decode %0d cell %0d cce %0d al %0d size %0d cinit %08h desc %0d mask %04h",
                     index, cell_id, first_cce, 1 << int'(al), dci_size, cinit, desc, rnti_mask);
  endfunction
endclass

// what one slot must produce, apart from sequence numbers and timing
class umt_model_slot;
  int unsigned slot;
  bit decoded;
  umt_model_decode decodes[$];
  umt_pkg::rec_t skips[$];
  int unsigned pairs;
  int unsigned merged;
  int unsigned merged_pbch;
  logic [7:0] flags;
  bit enum_cut;

  // decode indices in dispatch order, highest aggregation level first, then the PBCH
  // decodes
  function void dispatch_order(ref int unsigned order[$]);
    order.delete();
    for (int level = 4; level >= 0; level--)
      foreach (decodes[k])
        if (!decodes[k].pbch && int'(decodes[k].al) == level) order.push_back(decodes[k].index);
    foreach (decodes[k]) if (decodes[k].pbch) order.push_back(decodes[k].index);
  endfunction

  // slot-end record for a given outcome of the deadline
  function umt_pkg::rec_t slot_end_record(int unsigned aborted[$], int unsigned overrun);
    umt_pkg::rec_slot_end_t rec;
    int unsigned dcis = 0;
    int unsigned dtxs = 0;
    int unsigned pbchs = 0;
    rec = '0;
    foreach (decodes[i]) begin
      if (decodes[i].index inside {aborted}) continue;
      dcis += decodes[i].num_dci;
      dtxs += decodes[i].num_dtx;
      pbchs += decodes[i].num_pbch;
    end
    rec.hdr.rec_type = umt_pkg::REC_SLOT_END;
    rec.hdr.slot = umt_pkg::SLOT_W'(slot);
    rec.decodes = 10'(decodes.size());
    rec.dcis = 10'(dcis);
    rec.dtxs = 10'(dtxs);
    rec.skips = 10'(skips.size());
    rec.aborts = 10'(aborted.size());
    rec.pairs = 10'(pairs);
    rec.merged = 10'(merged);
    rec.pbchs = 10'(pbchs);
    rec.overrun = (overrun > 255) ? 8'd255 : 8'(overrun);
    rec.flags = flags;
    rec.flags[umt_pkg::SE_DEADLINE] = aborted.size() != 0;
    return umt_pkg::rec_t'(rec);
  endfunction
endclass

class umt_model;
  umt_scl_model scl;

  // (mode, v, A, CINIT) class of a pair in its cell
  localparam int unsigned CLASS_W = 1 + umt_pkg::V_W + umt_pkg::A_W + umt_pkg::CINIT_W;

  // decode bank built from the slot's stream
  byte bank[];
  bit cce_valid[umt_pkg::BANK_CCES];
  bit cce_zero[umt_pkg::BANK_CCES];
  bit cce_sat[umt_pkg::BANK_CCES];

  function new();
    scl = new();
    bank = new[umt_pkg::BANK_CCES * umt_pkg::LLRS_PER_CCE];
  endfunction

  static function int unsigned global_cce(umt_pkg::coreset_t coreset, int unsigned cce);
    return 16 * int'(coreset.base16) + cce;
  endfunction

  // cells dropped for the bank: the higher cell of every pair of configured cells whose
  // global CCE ranges meet, ranges taken without wrapping at the bank's end
  static function void dropped_cells(umt_slot_txn txn, output bit dropped[umt_pkg::NUM_CELLS]);
    foreach (dropped[c]) dropped[c] = 1'b0;
    for (int unsigned high = 1; high < umt_pkg::NUM_CELLS; high++) begin
      int unsigned high_first = 16 * int'(txn.coreset[high].base16);
      int unsigned high_end = high_first + int'(txn.coreset[high].num_cce);
      if (txn.coreset[high].num_cce == 0) continue;
      for (int unsigned low = 0; low < high; low++) begin
        int unsigned low_first = 16 * int'(txn.coreset[low].base16);
        int unsigned low_end = low_first + int'(txn.coreset[low].num_cce);
        if (txn.coreset[low].num_cce == 0) continue;
        if (low_first < high_end && high_first < low_end) dropped[high] = 1'b1;
      end
    end
  endfunction

  function void fill_bank(umt_slot_txn txn);
    bit dropped[umt_pkg::NUM_CELLS];
    dropped_cells(txn, dropped);
    foreach (bank[i]) bank[i] = 0;
    foreach (cce_valid[g]) begin
      cce_valid[g] = 1'b0;
      cce_zero[g] = 1'b0;
      cce_sat[g] = 1'b0;
    end
    for (int unsigned c = 0; c < umt_pkg::NUM_CELLS; c++) begin
      int unsigned count = txn.llr[c].size() / umt_pkg::LLRS_PER_CCE;
      if (txn.coreset[c].num_cce == 0 || dropped[c]) continue;
      if (count > txn.coreset[c].num_cce) count = txn.coreset[c].num_cce;

      // cces past the bank's end are discarded at the port
      if (16 * int'(txn.coreset[c].base16) + count > umt_pkg::BANK_CCES)
        count = umt_pkg::BANK_CCES - 16 * int'(txn.coreset[c].base16);
      for (int unsigned cce = 0; cce < count; cce++) begin
        int unsigned g = global_cce(txn.coreset[c], cce);
        bit all_zero = 1'b1;
        bit all_sat = 1'b1;
        for (int unsigned i = 0; i < umt_pkg::LLRS_PER_CCE; i++) begin
          byte value = txn.llr[c][cce*umt_pkg::LLRS_PER_CCE+i];
          if (value == -128) value = -127;
          bank[g*umt_pkg::LLRS_PER_CCE+i] = value;
          all_zero &= (value == 0);
          all_sat &= (value == 127 || value == -127);
        end
        cce_valid[g] = 1'b1;
        cce_zero[g] = all_zero;
        cce_sat[g] = all_sat;
      end
    end
  endfunction

  // a PBCH pair names v, A = 32 and AL8 in place of the size select and the entry's fields
  static function umt_pkg::rec_t skip_record(int unsigned slot, int unsigned d, umt_pkg::desc_t desc,
                                             int unsigned cand_index, umt_pkg::cand_t cand,
                                             bit size_sel, umt_pkg::skip_e reason,
                                             int unsigned v = 0);
    umt_pkg::rec_skip_t rec;
    rec = '0;
    rec.hdr.rec_type = umt_pkg::REC_SKIP;
    rec.hdr.slot = umt_pkg::SLOT_W'(slot);
    rec.cand.cell_id = desc.cell_id;
    rec.cand.al = desc.pbch ? umt_pkg::PBCH_AL : cand.al;
    rec.cand.first_cce = cand.first_cce;
    rec.cand.dci_size = desc.pbch ? umt_pkg::A_W'(umt_pkg::PBCH_A) :
        (size_sel ? desc.dci_size1 : desc.dci_size0);
    rec.cand.desc = umt_pkg::DESC_W'(d);
    rec.size_sel = desc.pbch ? 1'b0 : size_sel;
    rec.cand_idx = umt_pkg::CAND_W'(cand_index);
    rec.reason = reason;
    rec.pbch = desc.pbch;
    rec.v = umt_pkg::V_W'(v);
    return umt_pkg::rec_t'(rec);
  endfunction

  // enumeration, validation and merging in the scheduler's walk order
  function umt_model_slot enumerate(umt_slot_txn txn);
    umt_model_slot outcome = new();
    logic [CLASS_W-1:0] classes[umt_pkg::NUM_CELLS][$];
    bit dropped[umt_pkg::NUM_CELLS];
    bit stop = 1'b0;
    outcome.slot = txn.slot;
    outcome.decoded = 1'b1;
    outcome.flags = '0;
    outcome.flags[umt_pkg::SE_NO_TABLES] = !txn.tables_applied;
    outcome.flags[umt_pkg::SE_LATE_COMMIT] = txn.late_commit;
    outcome.pairs = 0;
    outcome.merged = 0;
    outcome.merged_pbch = 0;
    if (!txn.tables_applied) return outcome;
    dropped_cells(txn, dropped);

    // a deadline inside the walk flags the slot even when only empty descriptors were left
    if (txn.enum_pairs >= 0) begin
      outcome.enum_cut = 1'b1;
      outcome.flags[UMT_SE_ENUM_DEADLINE] = 1'b1;
    end

    for (int unsigned d = 0; d < umt_pkg::NUM_DESC && !stop; d++) begin
      umt_pkg::desc_t desc = txn.desc[d];
      if (!desc.valid) continue;
      for (int unsigned i = desc.cand_first; i < desc.cand_first + desc.cand_count && !stop; i++) begin
        int unsigned selects[$];
        int unsigned hypotheses[$];
        if (i >= umt_pkg::NUM_CAND) break;

        // a PDCCH candidate gives a pair per size, a PBCH candidate one per set bit of V_MASK
        if (desc.pbch) begin
          for (int unsigned v = 0; v < umt_pkg::NUM_V; v++) begin
            if (!desc.v_mask[v]) continue;
            selects.push_back(0);
            hypotheses.push_back(v);
          end
        end else begin
          for (int unsigned sel = 0; sel <= desc.two_sizes; sel++) begin
            selects.push_back(sel);
            hypotheses.push_back(0);
          end
        end

        foreach (selects[p]) begin
          umt_pkg::cand_t cand = txn.cand[i];
          bit sel = selects[p][0];
          int unsigned v = hypotheses[p];
          int unsigned size = desc.pbch ? umt_pkg::PBCH_A : (sel ? desc.dci_size1 : desc.dci_size0);
          umt_pkg::al_e al = desc.pbch ? umt_pkg::PBCH_AL : cand.al;
          int unsigned cces;
          umt_pkg::coreset_t coreset;
          logic [umt_pkg::NUM_RNTI-1:0] mask;
          umt_pkg::skip_e reason = umt_pkg::SKIP_NONE;
          umt_scl_model::code_t code;
          logic [CLASS_W-1:0] class_key;
          int found = -1;

          if (outcome.enum_cut && outcome.pairs == txn.enum_pairs) begin
            stop = 1'b1;
            break;
          end
          if (outcome.pairs == 2 * umt_pkg::NUM_CAND) begin
            outcome.flags[umt_pkg::SE_ENUM_BUDGET] = 1'b1;
            stop = 1'b1;
            break;
          end
          outcome.pairs++;

          coreset = (desc.cell_id < umt_pkg::NUM_CELLS) ? txn.coreset[desc.cell_id] : '0;
          for (int r = 0; r < umt_pkg::NUM_RNTI; r++)
            mask[r] = !desc.pbch && txn.rnti_set[desc.rnti_set][r] && txn.pool[r].valid;
          cces = 1 << int'(al);
          class_key = {desc.pbch, umt_pkg::V_W'(v), umt_pkg::A_W'(size), desc.cinit};

          // checks in the specification's order
          if (desc.cell_id < umt_pkg::NUM_CELLS && dropped[desc.cell_id])
            reason = umt_pkg::SKIP_CELL_OVERLAP;
          else if (desc.pbch != coreset.pbch) reason = umt_pkg::SKIP_CELL_MODE;
          else if (desc.pbch) begin
            if (coreset.num_cce == 0 || cand.first_cce + cces > coreset.num_cce ||
                global_cce(coreset, int'(cand.first_cce)) + cces > umt_pkg::BANK_CCES)
              reason = umt_pkg::SKIP_CCE_RANGE;
            else if (cand.first_cce % cces != 0) reason = umt_pkg::SKIP_ALIGN;
          end else begin
            if (int'(cand.al) > 4) reason = umt_pkg::SKIP_AL_INVALID;
            else if (desc.cell_id >= umt_pkg::NUM_CELLS || coreset.num_cce == 0 ||
                     cand.first_cce + cces > coreset.num_cce ||
                     global_cce(coreset, int'(cand.first_cce)) + cces > umt_pkg::BANK_CCES)
              reason = umt_pkg::SKIP_CCE_RANGE;
            else if (cand.first_cce % cces != 0) reason = umt_pkg::SKIP_ALIGN;
            else if (size == 0 || size > umt_pkg::MAX_A) reason = umt_pkg::SKIP_A_RANGE;
            else begin
              code = umt_scl_model::code_params(size, al);
              if (code.k > code.e) reason = umt_pkg::SKIP_K_GT_E;
              else if (mask == 0) reason = umt_pkg::SKIP_EMPTY_SET;
            end
          end

          if (reason == umt_pkg::SKIP_NONE) begin
            for (int unsigned j = 0; j < cces; j++)
              if (!cce_valid[global_cce(coreset, cand.first_cce + j)]) reason = umt_pkg::SKIP_CCE_MISSING;
          end
          if (reason == umt_pkg::SKIP_NONE) begin
            if (!(class_key inside {classes[desc.cell_id]})) begin
              if (classes[desc.cell_id].size() == 8) reason = umt_pkg::SKIP_CLASS_BUDGET;
              else classes[desc.cell_id].push_back(class_key);
            end
          end

          // a pair that hits an existing decode adds none, so only a miss finds the list full
          if (reason == umt_pkg::SKIP_NONE) begin
            foreach (outcome.decodes[k])
              if (outcome.decodes[k].same_pair(desc.cell_id, cand.first_cce, al, size, desc.cinit,
                                               desc.pbch, v))
                found = k;
            if (found < 0 && outcome.decodes.size() == umt_pkg::NUM_DECODES)
              reason = umt_pkg::SKIP_LIST_FULL;
          end

          if (reason != umt_pkg::SKIP_NONE) begin
            outcome.skips.push_back(skip_record(txn.slot, d, desc, i, cand, sel, reason, v));
            continue;
          end

          // merge or append
          if (found >= 0) begin
            outcome.merged++;
            outcome.merged_pbch += desc.pbch;
          end else begin
            umt_model_decode dec = new();
            dec.index = outcome.decodes.size();
            dec.cell_id = desc.cell_id;
            dec.first_cce = cand.first_cce;
            dec.al = al;
            dec.dci_size = size;
            dec.cinit = desc.cinit;
            dec.pbch = desc.pbch;
            dec.v = v;
            dec.desc = d;
            dec.rnti_mask = '0;
            dec.desc_mask = '0;
            foreach (dec.owner[r]) begin
              dec.owner[r] = 0;
              dec.multi[r] = 1'b0;
            end
            outcome.decodes.push_back(dec);
            found = dec.index;
          end
          outcome.decodes[found].desc_mask[d] = 1'b1;
          for (int r = 0; r < umt_pkg::NUM_RNTI; r++) begin
            umt_model_decode dec = outcome.decodes[found];
            if (!mask[r]) continue;
            if (!dec.rnti_mask[r]) dec.owner[r] = d;
            else if (dec.owner[r] != d) dec.multi[r] = 1'b1;
            dec.rnti_mask[r] = 1'b1;
          end
        end
      end
    end
    return outcome;
  endfunction

  // verdict of one decode
  function void run_decode(umt_slot_txn txn, umt_model_decode dec);
    umt_pkg::coreset_t coreset = txn.coreset[dec.cell_id];
    byte rx[$];
    byte ch[umt_scl_model::MAX_N];
    bit frozen[umt_scl_model::MAX_N];
    bit any_dci = 1'b0;

    dec.code = umt_scl_model::code_params(dec.dci_size, dec.al);
    if (dec.pbch) begin
      umt_scl_model::pbch_gather(global_cce(coreset, dec.first_cce), bank, rx);
      umt_scl_model::rate_recover(dec.code, dec.cinit, rx, dec.quality, ch,
                                  umt_pkg::PBCH_E * dec.v);
    end else begin
      umt_scl_model::gather_llrs(coreset, dec.first_cce, dec.al, bank, rx);
      umt_scl_model::rate_recover(dec.code, dec.cinit, rx, dec.quality, ch);
    end
    umt_scl_model::frozen_mask(dec.code, frozen);
    dec.result = scl.decode(dec.code.n_log2, dec.code.k, frozen, ch);
    if (dec.pbch) dec.pbch_decision = umt_scl_model::pbch_decide(dec.result);
    else dec.decision = umt_scl_model::rnti_decide(dec.code.k, dec.result, dec.rnti_mask, txn.pool);

    dec.cce_zero_any = 1'b0;
    dec.cce_sat_any = 1'b0;
    for (int unsigned j = 0; j < (1 << int'(dec.al)); j++) begin
      int unsigned g = global_cce(coreset, dec.first_cce + j);
      dec.cce_zero_any |= cce_zero[g];
      dec.cce_sat_any |= cce_sat[g];
    end
    dec.best_metric = umt_scl_model::METRIC_MAX;
    for (int unsigned l = 0; l < umt_pkg::LIST_SIZE; l++) begin
      if (!dec.result.active[l]) continue;
      if (umt_scl_model::reported_metric(dec.result, l) < dec.best_metric)
        dec.best_metric = umt_scl_model::reported_metric(dec.result, l);
    end

    dec.records.delete();
    dec.num_dci = 0;
    dec.num_dtx = 0;
    dec.num_pbch = 0;
    if (dec.pbch) begin
      dec.records.push_back(pbch_record(txn, dec));
      dec.num_pbch = 1;
      return;
    end
    for (int r = 0; r < umt_pkg::NUM_RNTI; r++) begin
      umt_pkg::rec_dci_t rec;
      umt_scl_model::screen_result_t verdict;
      int unsigned path = dec.decision.path[r];
      int unsigned metric;
      if (!dec.decision.match[r]) continue;
      metric = umt_scl_model::reported_metric(dec.result, path);
      verdict = umt_scl_model::screen(txn.screen, dec.al, metric, dec.quality);
      if (verdict.fail != 0) continue;
      rec = '0;
      rec.hdr.rec_type = umt_pkg::REC_DCI;
      rec.hdr.flag = dec.multi[r];
      rec.hdr.slot = umt_pkg::SLOT_W'(txn.slot);
      rec.cand = dec.cand_field(dec.owner[r]);
      rec.rnti_idx = umt_pkg::RNTI_IDX_W'(r);
      rec.rnti = txn.pool[r].value;
      rec.metric = (metric > umt_scl_model::PM_MAX) ? '1 : umt_pkg::PM_W'(metric);
      rec.reliability = umt_pkg::RELIAB_W'(verdict.reliability);
      rec.sat_frac = umt_pkg::SATFRAC_W'(verdict.sat_frac);
      rec.cce_zero_any = dec.cce_zero_any;
      rec.cce_sat_any = dec.cce_sat_any;
      for (int unsigned i = 0; i < dec.dci_size; i++) rec.payload[i] = dec.decision.block[path][i];
      dec.records.push_back(umt_pkg::rec_t'(rec));
      dec.num_dci++;
      any_dci = 1'b1;
    end

    if (!any_dci && txn.screen.dtx_enable) begin
      umt_pkg::rec_dtx_t rec;
      umt_scl_model::screen_result_t verdict;
      verdict = umt_scl_model::screen(txn.screen, dec.al, dec.best_metric, dec.quality);
      rec = '0;
      rec.hdr.rec_type = umt_pkg::REC_DTX;
      rec.hdr.slot = umt_pkg::SLOT_W'(txn.slot);
      rec.cand = dec.cand_field(dec.desc);
      rec.metric = umt_pkg::METRIC_W'(dec.best_metric);
      rec.abs_sum = umt_pkg::ABS_SUM_W'(dec.quality.abs_sum);
      rec.zero_count = umt_pkg::LLR_CNT_W'(dec.quality.zero_count);
      rec.neg_count = umt_pkg::LLR_CNT_W'(dec.quality.neg_count);
      rec.crc_match = dec.decision.match != 0;
      rec.fail = verdict.fail;
      rec.desc_mask = dec.desc_mask;
      dec.records.push_back(umt_pkg::rec_t'(rec));
      dec.num_dtx = 1;
    end
  endfunction

  // one record whatever DTX_EN says, with the winner's metric or the smallest one
  function umt_pkg::rec_t pbch_record(umt_slot_txn txn, umt_model_decode dec);
    umt_pkg::rec_pbch_t rec;
    umt_scl_model::screen_result_t verdict;
    int unsigned metric = dec.best_metric;
    if (dec.pbch_decision.match)
      metric = umt_scl_model::reported_metric(dec.result, dec.pbch_decision.path);
    verdict = umt_scl_model::screen(txn.screen, umt_pkg::PBCH_AL, metric, dec.quality);
    rec = '0;
    rec.hdr.rec_type = umt_pkg::REC_PBCH;
    rec.hdr.slot = umt_pkg::SLOT_W'(txn.slot);
    rec.cand = dec.cand_field(dec.desc);
    rec.metric = umt_pkg::METRIC_W'(metric);
    rec.abs_sum = umt_pkg::ABS_SUM_W'(dec.quality.abs_sum);
    rec.zero_count = umt_pkg::LLR_CNT_W'(dec.quality.zero_count);
    rec.neg_count = umt_pkg::LLR_CNT_W'(dec.quality.neg_count);
    rec.fail = verdict.fail;
    rec.desc_mask = dec.desc_mask;
    rec.v = umt_pkg::V_W'(dec.v);
    rec.sat_frac = umt_pkg::SATFRAC_W'(verdict.sat_frac);
    rec.cce_zero_any = dec.cce_zero_any;
    rec.cce_sat_any = dec.cce_sat_any;
    rec.n_id = dec.cinit;
    if (!dec.pbch_decision.match) rec.result = umt_pkg::PBCH_CRC_FAILED;
    else if (verdict.fail != 0) rec.result = umt_pkg::PBCH_SCREENED_OUT;
    else begin
      rec.result = umt_pkg::PBCH_DECODED;
      rec.reliability = umt_pkg::RELIAB_W'(verdict.reliability);
      for (int unsigned i = 0; i < umt_pkg::PBCH_A; i++)
        rec.payload[i] = dec.pbch_decision.block[dec.pbch_decision.path][i];
    end
    return umt_pkg::rec_t'(rec);
  endfunction

  // every record of a slot apart from sequence numbers and deadline aborts
  function umt_model_slot predict(umt_slot_txn txn);
    umt_model_slot outcome;
    fill_bank(txn);
    outcome = enumerate(txn);
    foreach (outcome.decodes[k]) run_decode(txn, outcome.decodes[k]);
    return outcome;
  endfunction

  // a slot that was not decoded (enable low or overrun) writes nothing
  static function umt_model_slot not_decoded(int unsigned slot);
    umt_model_slot outcome = new();
    outcome.slot = slot;
    outcome.decoded = 1'b0;
    return outcome;
  endfunction
endclass

`endif
