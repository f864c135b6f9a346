`ifndef UMT_SCOREBOARD_SVH
`define UMT_SCOREBOARD_SVH

// scheduler-to-engine job handshakes as the monitor saw them, stamped with the testbench
// cycle and cleared at every reset; the scoreboard checks each slot's jobs once, and the
// throughput test reads them again for its timing
typedef struct {
  longint unsigned cycle;
  int unsigned engine;
  umt_pkg::job_t job;
  bit checked;
} umt_job_entry_t;

// one verdict of an engine, whether a slot tick came while it ran, whether it ended, and
// the cycles of its start and end
typedef struct {
  int unsigned engine;
  umt_pkg::job_t job;
  bit ticked;
  bit done;
  longint unsigned start;
  longint unsigned finish;
} umt_verdict_entry_t;

class umt_job_log;
  static umt_job_entry_t entries[$];
  static umt_verdict_entry_t verdicts[$];
  static int open_verdict[umt_pkg::NUM_ENGINES] = '{default: -1};
  // entries before it are all checked
  static int unsigned first_open;
  // testbench cycle of the last clock
  static longint unsigned now;

  static function void clear();
    entries.delete();
    verdicts.delete();
    foreach (open_verdict[e]) open_verdict[e] = -1;
    first_open = 0;
  endfunction

  static function void verdict_start(int unsigned engine, umt_pkg::job_t job, longint unsigned cycle);
    open_verdict[engine] = verdicts.size();
    verdicts.push_back('{engine, job, 1'b0, 1'b0, cycle, 0});
  endfunction

  // a tick in the last cycle of a verdict does not count, since the verdict is then over
  static function void verdict_cycle(int unsigned engine, bit tick, bit done, longint unsigned cycle);
    int index = open_verdict[engine];
    if (index < 0) return;
    if (done) begin
      verdicts[index].done = 1'b1;
      verdicts[index].finish = cycle;
      open_verdict[engine] = -1;
    end else if (tick) begin
      verdicts[index].ticked = 1'b1;
    end
  endfunction

  // every verdict of the slot since the last reset
  static function void select_verdicts(int unsigned slot, ref umt_verdict_entry_t found[$]);
    found.delete();
    foreach (verdicts[i]) if (verdicts[i].job.slot == umt_pkg::SLOT_W'(slot)) found.push_back(verdicts[i]);
  endfunction

  static function void add(longint unsigned cycle, int unsigned engine, umt_pkg::job_t job);
    entries.push_back('{cycle, engine, job, 1'b0});
  endfunction

  // the slot's jobs that were not checked yet, marked as checked
  static function void take(int unsigned slot, ref umt_job_entry_t jobs[$]);
    jobs.delete();
    for (int unsigned i = first_open; i < entries.size(); i++) begin
      if (entries[i].checked || entries[i].job.slot != umt_pkg::SLOT_W'(slot)) continue;
      entries[i].checked = 1'b1;
      jobs.push_back(entries[i]);
    end
    while (first_open < entries.size() && entries[first_open].checked) first_open++;
  endfunction

  // every job of the slot since the last reset
  static function void select(int unsigned slot, ref umt_job_entry_t jobs[$]);
    jobs.delete();
    foreach (entries[i]) if (entries[i].job.slot == umt_pkg::SLOT_W'(slot)) jobs.push_back(entries[i]);
  endfunction
endclass

// records against the model, slot by slot, and dci payloads against the transmitter
class umt_scoreboard;
  umt_model model;
  umt_sw_view sw;

  int unsigned errors;
  string first_error;
  bit verbose;

  // expected overruns reported by the next slot end
  int unsigned expected_overrun;

  // results
  int unsigned slots_checked;
  int unsigned dci_matched;
  int unsigned dtx_matched;
  int unsigned pbch_matched;
  int unsigned skips_matched;
  int unsigned aborts_seen;
  int unsigned tx_total;
  int unsigned tx_found;
  int unsigned tx_reference_ok;
  int unsigned tx_reference_missed;
  int unsigned pbch_total;
  int unsigned pbch_found;
  int unsigned pbch_reference_ok;
  int unsigned pbch_reference_missed;
  int unsigned jobs_matched;
  int unsigned pairs_merged;
  int unsigned pbch_pairs_merged;

  // records of every closed slot, kept for tests that check them on their own
  bit keep_records;
  umt_pkg::rec_t kept[int unsigned][$];

  local umt_model_slot expected[int unsigned];
  local umt_slot_txn transmitted[int unsigned];
  local umt_pkg::rec_t actual[int unsigned][$];

  // slots whose deadline came inside the walk, with the pair counts it allows
  local int unsigned cut_min_pairs[int unsigned];
  local int unsigned cut_max_pairs[int unsigned];

  // SLOT_END flags that the deadline's cycle leaves open, taken from the record; with
  // ENUM_DEADLINE open the slot is predicted as cut only when the record has the flag
  local logic [7:0] open_flags[int unsigned];

  function new();
    model = new();
    sw = new();
  endfunction

  // the record as firmware decodes it, field by field against the model record
  local function void check_software_view(int unsigned slot, umt_pkg::rec_t seen,
                                          umt_pkg::rec_t model_record);
    string problems = sw.check_record(seen, model_record);
    if (problems != "")
      fail($sformatf("slot %0d: record read through the register header differs from the model: %s\n  seen  %s",
                     slot, problems, describe(seen)));
  endfunction

  local function void fail(string text);
    errors++;
    if (first_error == "") first_error = text;
    $display("error: scoreboard: %s", text);
  endfunction

  static function umt_pkg::rec_t without_seq(umt_pkg::rec_t rec);
    umt_pkg::rec_hdr_t hdr = rec[$bits(umt_pkg::rec_hdr_t)-1:0];
    hdr.seq = '0;
    rec[$bits(umt_pkg::rec_hdr_t)-1:0] = hdr;
    return rec;
  endfunction

  static function string describe(umt_pkg::rec_t rec);
    umt_pkg::rec_hdr_t hdr = rec[$bits(umt_pkg::rec_hdr_t)-1:0];
    umt_pkg::rec_dci_t dci = umt_pkg::rec_dci_t'(rec);
    umt_pkg::rec_dtx_t dtx = umt_pkg::rec_dtx_t'(rec);
    umt_pkg::rec_skip_t skip = umt_pkg::rec_skip_t'(rec);
    umt_pkg::rec_abort_t abort_rec = umt_pkg::rec_abort_t'(rec);
    string cand = $sformatf(
        "cell %0d cce %0d al %0d size %0d desc %0d",
        dci.cand.cell_id,
        dci.cand.first_cce,
        1 << int'(dci.cand.al),
        dci.cand.dci_size,
        dci.cand.desc
    );
    case (hdr.rec_type)
      umt_pkg::REC_DCI:
      return $sformatf(
          "DCI slot %0d seq %0d %s flag %0b rnti %0d=%04h metric %0d rel %0d sat %0d z %0b s %0b payload %h",
          hdr.slot,
          hdr.seq,
          cand,
          hdr.flag,
          dci.rnti_idx,
          dci.rnti,
          dci.metric,
          dci.reliability,
          dci.sat_frac,
          dci.cce_zero_any,
          dci.cce_sat_any,
          dci.payload
      );
      umt_pkg::REC_DTX:
      return $sformatf(
          "DTX slot %0d seq %0d %s metric %0d abs %0d zero %0d neg %0d crc %0b fail %b desc_mask %08h",
          hdr.slot,
          hdr.seq,
          cand,
          dtx.metric,
          dtx.abs_sum,
          dtx.zero_count,
          dtx.neg_count,
          dtx.crc_match,
          dtx.fail,
          dtx.desc_mask
      );
      umt_pkg::REC_SKIP:
      return $sformatf(
          "SKIP slot %0d seq %0d %s cand %0d size %0d pbch %0b v %0d reason %0d",
          hdr.slot,
          hdr.seq,
          cand,
          skip.cand_idx,
          skip.size_sel,
          skip.pbch,
          skip.v,
          skip.reason
      );
      umt_pkg::REC_ABORT:
      return $sformatf(
          "ABORT slot %0d seq %0d %s stage %0d mask %04h desc_mask %08h pbch %0b v %0d",
          hdr.slot,
          hdr.seq,
          cand,
          abort_rec.stage,
          abort_rec.rnti_mask,
          abort_rec.desc_mask,
          abort_rec.pbch,
          abort_rec.v
      );
      umt_pkg::REC_PBCH: begin
        umt_pkg::rec_pbch_t pbch = umt_pkg::rec_pbch_t'(rec);
        return $sformatf(
            "PBCH slot %0d seq %0d %s N_ID %0d v %0d result %0d metric %0d abs %0d zero %0d neg %0d fail %b rel %0d sat %0d z %0b s %0b desc_mask %08h payload %h",
            hdr.slot, hdr.seq, cand, pbch.n_id, pbch.v, pbch.result, pbch.metric, pbch.abs_sum,
            pbch.zero_count, pbch.neg_count, pbch.fail, pbch.reliability, pbch.sat_frac,
            pbch.cce_zero_any, pbch.cce_sat_any, pbch.desc_mask, pbch.payload);
      end
      umt_pkg::REC_SLOT_END: begin
        umt_pkg::rec_slot_end_t slot_end = umt_pkg::rec_slot_end_t'(rec);
        return $sformatf(
            "SLOT_END slot %0d seq %0d decodes %0d dci %0d dtx %0d pbch %0d skip %0d abort %0d pairs %0d merged %0d overrun %0d flags %b",
            hdr.slot, hdr.seq, slot_end.decodes, slot_end.dcis, slot_end.dtxs, slot_end.pbchs,
            slot_end.skips, slot_end.aborts, slot_end.pairs, slot_end.merged, slot_end.overrun,
            slot_end.flags);
      end
      default:
      return $sformatf("type %0d slot %0d seq %0d raw %h", hdr.rec_type, hdr.slot, hdr.seq, rec);
    endcase
  endfunction

  function void add_slot(umt_slot_txn txn);
    if (expected.exists(txn.slot)) fail($sformatf("slot %0d issued twice", txn.slot));
    expected[txn.slot] = model.predict(txn);
    transmitted[txn.slot] = txn;
    if (verbose)
      $display(
          "scoreboard: slot %0d %s expects %0d decodes, %0d skips",
          txn.slot,
          txn.name,
          expected[txn.slot].decodes.size(),
          expected[txn.slot].skips.size()
      );
  endfunction

  // the deadline of an issued slot came before the end of its enumeration; the slot is
  // predicted again at its SLOT_END with the PAIRS it reports, which must lie in the window
  function void cut_enumeration(int unsigned slot, int unsigned min_pairs, int unsigned max_pairs);
    if (!expected.exists(slot)) begin
      fail($sformatf("enumeration cut in slot %0d, which was not issued", slot));
      return;
    end
    cut_min_pairs[slot] = min_pairs;
    cut_max_pairs[slot] = max_pairs;
  endfunction

  function void leave_flags_open(int unsigned slot, logic [7:0] flags);
    if (!expected.exists(slot)) begin
      fail($sformatf("SLOT_END flags left open in slot %0d, which was not issued", slot));
      return;
    end
    open_flags[slot] = flags;
  endfunction

  local function void predict_cut(int unsigned slot, umt_pkg::rec_t slot_end);
    umt_pkg::rec_slot_end_t fields = umt_pkg::rec_slot_end_t'(slot_end);
    int unsigned pairs = int'(fields.pairs);
    umt_slot_txn txn = transmitted[slot];
    if (pairs < cut_min_pairs[slot] || pairs > cut_max_pairs[slot])
      fail($sformatf("slot %0d: deadline inside the walk after %0d pairs, the walk timing allows %0d to %0d",
                     slot, pairs, cut_min_pairs[slot], cut_max_pairs[slot]));
    if (pairs > cut_max_pairs[slot]) pairs = cut_max_pairs[slot];
    if (pairs < cut_min_pairs[slot]) pairs = cut_min_pairs[slot];
    txn.enum_pairs = int'(pairs);
    expected[slot] = model.predict(txn);
    cut_min_pairs.delete(slot);
    cut_max_pairs.delete(slot);
  endfunction

  function int unsigned pending();
    return expected.num();
  endfunction

  // slots issued before a reset never close
  function void drop_pending();
    expected.delete();
    transmitted.delete();
    actual.delete();
    cut_min_pairs.delete();
    cut_max_pairs.delete();
    open_flags.delete();
    umt_job_log::clear();
  endfunction

  function void add_record(umt_pkg::rec_t rec);
    umt_pkg::rec_hdr_t hdr = rec[$bits(umt_pkg::rec_hdr_t)-1:0];
    int unsigned slot = hdr.slot;
    if (!expected.exists(slot)) begin
      fail($sformatf("record for a slot that was not issued: %s", describe(rec)));
      return;
    end
    actual[slot].push_back(rec);
    if (hdr.rec_type == umt_pkg::REC_SLOT_END) close_slot(slot);
  endfunction

  local function void close_slot(int unsigned slot);
    umt_model_slot outcome;
    umt_slot_txn txn = transmitted[slot];
    umt_pkg::rec_t records[$] = actual[slot];
    umt_pkg::rec_t slot_end = records[records.size()-1];
    umt_pkg::rec_t skips[$];
    umt_pkg::rec_t aborts[$];
    umt_pkg::rec_t verdicts[$];
    int unsigned aborted[$];
    umt_pkg::abort_stage_e abort_stage[int unsigned];
    bit verdict_seen[int unsigned];
    umt_pkg::rec_slot_end_t end_fields = umt_pkg::rec_slot_end_t'(slot_end);

    if (open_flags.exists(slot) && open_flags[slot][umt_pkg::SE_ENUM_DEADLINE] &&
        !end_fields.flags[umt_pkg::SE_ENUM_DEADLINE]) begin
      cut_min_pairs.delete(slot);
      cut_max_pairs.delete(slot);
    end
    if (cut_min_pairs.exists(slot)) predict_cut(slot, slot_end);
    outcome = expected[slot];
    if (open_flags.exists(slot)) begin
      outcome.flags = (outcome.flags & ~open_flags[slot]) | (end_fields.flags & open_flags[slot]);
      open_flags.delete(slot);
    end

    for (int i = 0; i + 1 < records.size(); i++) begin
      umt_pkg::rec_hdr_t hdr = records[i][$bits(umt_pkg::rec_hdr_t)-1:0];
      case (hdr.rec_type)
        umt_pkg::REC_SKIP: skips.push_back(records[i]);
        umt_pkg::REC_ABORT: aborts.push_back(records[i]);
        default: verdicts.push_back(records[i]);
      endcase
    end

    // skip records in enumeration order
    if (skips.size() != outcome.skips.size())
      fail($sformatf(
           "slot %0d: %0d SKIP records, model %0d", slot, skips.size(), outcome.skips.size()));
    foreach (skips[i]) begin
      if (i >= outcome.skips.size()) break;
      check_software_view(slot, skips[i], outcome.skips[i]);
      if (without_seq(skips[i]) != outcome.skips[i])
        fail($sformatf(
             "slot %0d skip %0d:\n  seen  %s\n  model %s",
             slot,
             i,
             describe(
                 skips[i]
             ),
             describe(
                 outcome.skips[i]
             )
             ));
      else skips_matched++;
    end

    // each decode gives its verdict records or exactly one abort; identical decodes (the
    // same candidate listed twice) are matched as a multiset
    foreach (aborts[i]) begin
      umt_pkg::rec_abort_t abort_rec = umt_pkg::rec_abort_t'(aborts[i]);
      bit found = 1'b0;
      bit twice = 1'b0;
      aborts_seen++;
      if (!(abort_rec.stage inside {umt_pkg::ABORT_QUEUED, umt_pkg::ABORT_SETUP,
                                    umt_pkg::ABORT_DECODE}))
        fail($sformatf("slot %0d: abort_rec stage %0d", slot, abort_rec.stage));
      foreach (outcome.decodes[k]) begin
        if (without_seq(aborts[i]) != outcome.decodes[k].abort_record(slot, abort_rec.stage)) continue;
        if (outcome.decodes[k].index inside {aborted}) begin
          twice = 1'b1;
          continue;
        end
        aborted.push_back(outcome.decodes[k].index);
        abort_stage[outcome.decodes[k].index] = abort_rec.stage;
        check_software_view(slot, aborts[i], outcome.decodes[k].abort_record(slot, abort_rec.stage));
        found = 1'b1;
        break;
      end
      if (outcome.enum_cut && abort_rec.stage != umt_pkg::ABORT_QUEUED)
        fail($sformatf("slot %0d: enumeration cut by the deadline, yet a decode was dispatched: %s",
                       slot, describe(aborts[i])));
      if (!found && twice)
        fail($sformatf("slot %0d: decode aborted twice: %s", slot, describe(aborts[i])));
      else if (!found)
        fail($sformatf("slot %0d: abort_rec of no decode in the model: %s", slot, describe(aborts[i])));
    end

    // nothing of a slot cut inside its walk was dispatched
    if (outcome.enum_cut)
      foreach (outcome.decodes[k])
        if (!(outcome.decodes[k].index inside {aborted}))
          fail($sformatf("slot %0d: enumeration cut by the deadline, yet %s was not aborted", slot,
                         outcome.decodes[k].convert2string()));

    // verdict records, order among decodes free
    foreach (outcome.decodes[k]) begin
      int unsigned seen = 0;
      if (outcome.decodes[k].index inside {aborted}) continue;
      foreach (outcome.decodes[k].records[j]) begin
        foreach (verdicts[i]) begin
          if (verdict_seen.exists(i)) continue;
          if (without_seq(verdicts[i]) != outcome.decodes[k].records[j]) continue;
          verdict_seen[i] = 1'b1;
          seen++;
          check_software_view(slot, verdicts[i], outcome.decodes[k].records[j]);
          case (verdicts[i][2:0])
            umt_pkg::REC_DCI: dci_matched++;
            umt_pkg::REC_PBCH: pbch_matched++;
            default: dtx_matched++;
          endcase
          break;
        end
      end
      if (seen != outcome.decodes[k].records.size()) begin
        fail($sformatf(
             "slot %0d: %s gave %0d of its %0d records",
             slot,
             outcome.decodes[k].convert2string(),
             seen,
             outcome.decodes[k].records.size()
             ));
        foreach (outcome.decodes[k].records[j])
        $display("  model %s", describe(outcome.decodes[k].records[j]));
      end
    end
    foreach (verdicts[i]) begin
      if (verdict_seen.exists(i)) continue;
      fail($sformatf(
           "slot %0d: record not in the model, or from an aborted decode:\n  seen  %s%s",
           slot,
           describe(
               verdicts[i]
           ),
           nearest(
               outcome, without_seq(verdicts[i])
           )
           ));
    end

    // slot end with the counts of what was aborted
    begin
      umt_pkg::rec_t model_end = outcome.slot_end_record(aborted, expected_overrun);
      check_software_view(slot, slot_end, model_end);
      if (without_seq(slot_end) != model_end)
        fail($sformatf("slot %0d end:\n  seen  %s\n  model %s", slot, describe(slot_end),
                       describe(model_end)));
      expected_overrun = 0;
    end

    check_jobs(outcome, txn, abort_stage);
    check_reports(outcome, txn, verdicts);
    check_payloads(txn, verdicts);
    pairs_merged += outcome.merged;
    pbch_pairs_merged += outcome.merged_pbch;
    if (keep_records) kept[slot] = records;
    slots_checked++;
    expected.delete(slot);
    transmitted.delete(slot);
    actual.delete(slot);
  endfunction

  // every decode of the model dispatched once in the specification's order, unless it was
  // aborted before dispatch, and every job carrying the merged mask, owners and flags
  local function void check_jobs(umt_model_slot outcome, umt_slot_txn txn,
                                 umt_pkg::abort_stage_e abort_stage[int unsigned]);
    umt_job_entry_t jobs[$];
    int unsigned order[$];
    int unsigned job_count[int unsigned];
    int unsigned position = 0;

    umt_job_log::take(outcome.slot, jobs);
    outcome.dispatch_order(order);
    foreach (outcome.decodes[k]) job_count[outcome.decodes[k].index] = 0;

    foreach (jobs[i]) begin
      umt_pkg::job_t job = jobs[i].job;
      umt_model_decode dec = null;
      foreach (outcome.decodes[k])
        if (outcome.decodes[k].same_pair(int'(job.cell_id), int'(job.first_cce), job.al, int'(job.dci_size),
                                         job.cinit, job.pbch, int'(job.v)))
          dec = outcome.decodes[k];
      if (dec == null) begin
        fail($sformatf("slot %0d: job of no decode in the model: %s", outcome.slot, describe_job(job)));
        continue;
      end
      job_count[dec.index]++;
      if (job_count[dec.index] == 2)
        fail($sformatf("slot %0d: %s dispatched more than once", outcome.slot, dec.convert2string()));
      if (i > 0 && jobs[i].cycle == jobs[i-1].cycle)
        fail($sformatf("slot %0d: two jobs accepted in cycle %0d", outcome.slot, jobs[i].cycle));
      if (position < order.size() && order[position] != dec.index)
        fail($sformatf(
             "slot %0d: dispatch %0d is %s, the model dispatches %s",
             outcome.slot,
             position,
             dec.convert2string(),
             outcome.decodes[order[position]].convert2string()
             ));
      position++;
      check_job(outcome.slot, txn, dec, job);
      jobs_matched++;
    end

    foreach (outcome.decodes[k]) begin
      umt_model_decode dec = outcome.decodes[k];
      bit queued = abort_stage.exists(dec.index) && abort_stage[dec.index] == umt_pkg::ABORT_QUEUED;
      if (job_count[dec.index] == 0 && !queued)
        fail($sformatf("slot %0d: %s has records but was never dispatched", outcome.slot,
                       dec.convert2string()));
      if (job_count[dec.index] != 0 && queued)
        fail($sformatf("slot %0d: %s was dispatched but aborted as never dispatched", outcome.slot,
                       dec.convert2string()));
    end
  endfunction

  local function void check_job(int unsigned slot, umt_slot_txn txn, umt_model_decode dec,
                                umt_pkg::job_t job);
    string diff = "";
    int unsigned global = umt_model::global_cce(txn.coreset[dec.cell_id], dec.first_cce);
    if (job.desc != umt_pkg::DESC_W'(dec.desc)) diff = {diff, " desc"};
    if (job.desc_mask != dec.desc_mask) diff = {diff, " desc_mask"};
    if (job.rnti_mask != dec.rnti_mask) diff = {diff, " rnti_mask"};
    if (job.global_cce != umt_pkg::CCE_W'(global)) diff = {diff, " global_cce"};
    for (int r = 0; r < umt_pkg::NUM_RNTI; r++) begin
      if (!dec.rnti_mask[r]) continue;
      if (job.rnti_owner[r] != umt_pkg::DESC_W'(dec.owner[r]))
        diff = {diff, $sformatf(" owner[%0d]=%0d/%0d", r, job.rnti_owner[r], dec.owner[r])};
      if (job.rnti_multi[r] != dec.multi[r])
        diff = {diff, $sformatf(" multi[%0d]=%0b/%0b", r, job.rnti_multi[r], dec.multi[r])};
      if (job.rnti_value[r] != txn.pool[r].value) diff = {diff, $sformatf(" rnti_value[%0d]", r)};
    end
    if (diff != "")
      fail($sformatf("slot %0d: job of %s differs in%s\n  job   %s\n  model desc %0d desc_mask %08h",
                     slot, dec.convert2string(), diff, describe_job(job), dec.desc, dec.desc_mask));
  endfunction

  static function string describe_job(umt_pkg::job_t job);
    string owners = "";
    for (int r = umt_pkg::NUM_RNTI - 1; r >= 0; r--)
      owners = {owners, $sformatf("%0s%0d", (r == umt_pkg::NUM_RNTI - 1) ? "" : ",", job.rnti_owner[r])};
    return $sformatf(
        "slot %0d dec %0d cell %0d cce %0d al %0d size %0d cinit %08h pbch %0b v %0d desc %0d desc_mask %08h mask %04h multi %04h owners %s",
        job.slot, job.dec_idx, job.cell_id, job.first_cce, 1 << int'(job.al), job.dci_size,
        job.cinit, job.pbch, job.v, job.desc, job.desc_mask, job.rnti_mask, job.rnti_multi, owners);
  endfunction

  // at most one dci record per decode and rnti, and only for an rnti of the decode's mask
  local function void check_reports(umt_model_slot outcome, umt_slot_txn txn,
                                    umt_pkg::rec_t verdicts[$]);
    bit seen[string];
    foreach (verdicts[i]) begin
      umt_pkg::rec_dci_t dci = umt_pkg::rec_dci_t'(verdicts[i]);
      string key;
      umt_model_decode dec = null;
      if (dci.hdr.rec_type != umt_pkg::REC_DCI || int'(dci.cand.desc) >= umt_pkg::NUM_DESC) continue;
      foreach (outcome.decodes[k])
        if (outcome.decodes[k].same_pair(int'(dci.cand.cell_id), int'(dci.cand.first_cce), dci.cand.al,
                                         int'(dci.cand.dci_size), txn.desc[int'(dci.cand.desc)].cinit))
          dec = outcome.decodes[k];
      if (dec == null) continue;
      if (!dec.rnti_mask[dci.rnti_idx])
        fail($sformatf("slot %0d: DCI for an RNTI outside the merged mask: %s", outcome.slot,
                       describe(verdicts[i])));
      key = $sformatf("%0d/%0d", dec.index, dci.rnti_idx);
      if (seen.exists(key))
        fail($sformatf("slot %0d: RNTI %0d reported twice for %s", outcome.slot, dci.rnti_idx,
                       dec.convert2string()));
      seen[key] = 1'b1;
    end
  endfunction

  // the closest model record of the same candidate, for the failure message
  local function string nearest(umt_model_slot outcome, umt_pkg::rec_t plain);
    umt_pkg::rec_dci_t seen = umt_pkg::rec_dci_t'(plain);
    string text = "";
    foreach (outcome.decodes[k]) begin
      foreach (outcome.decodes[k].records[j]) begin
        umt_pkg::rec_dci_t model_rec = umt_pkg::rec_dci_t'(outcome.decodes[k].records[j]);
        if (model_rec.cand.cell_id != seen.cand.cell_id || model_rec.cand.first_cce != seen.cand.first_cce ||
            model_rec.cand.al != seen.cand.al || model_rec.cand.dci_size != seen.cand.dci_size)
          continue;
        text = {text, "\n  model ", describe(outcome.decodes[k].records[j])};
      end
    end
    if (text == "") text = "\n  model has no record of this candidate";
    return text;
  endfunction

  // every dci record that names a transmitted dci carries its payload
  local function void check_payloads(umt_slot_txn txn, umt_pkg::rec_t verdicts[$]);
    foreach (txn.tx[t]) begin
      umt_dci_tx tx = txn.tx[t];
      bit found = 1'b0;
      tx_total++;
      if (tx.ref_ok) tx_reference_ok++;
      foreach (verdicts[i]) begin
        umt_pkg::rec_dci_t dci = umt_pkg::rec_dci_t'(verdicts[i]);
        logic [umt_pkg::MAX_A-1:0] payload = '0;
        if (dci.hdr.rec_type != umt_pkg::REC_DCI) continue;
        if (dci.cand.cell_id != tx.cell_id || dci.cand.first_cce != tx.first_cce ||
            dci.cand.al != tx.al || dci.cand.dci_size != tx.dci_size || dci.rnti != tx.rnti)
          continue;
        foreach (tx.payload[b]) payload[b] = tx.payload[b];
        if (dci.payload != payload)
          fail($sformatf(
               "slot %0d: payload of %s\n  seen %h\n  sent %h",
               txn.slot,
               tx.convert2string(),
               dci.payload,
               payload
               ));
        found = 1'b1;
      end
      if (found) tx_found++;
      else if (tx.ref_ok) tx_reference_missed++;
    end

    // a decoded PBCH record of the sent candidate, N_ID and v carries the sent payload
    foreach (txn.pbch_tx[t]) begin
      umt_pbch_tx tx = txn.pbch_tx[t];
      bit found = 1'b0;
      pbch_total++;
      if (tx.ref_ok) pbch_reference_ok++;
      foreach (verdicts[i]) begin
        umt_pkg::rec_pbch_t pbch = umt_pkg::rec_pbch_t'(verdicts[i]);
        logic [umt_pkg::PBCH_A-1:0] payload = '0;
        if (pbch.hdr.rec_type != umt_pkg::REC_PBCH || pbch.result != umt_pkg::PBCH_DECODED) continue;
        if (int'(pbch.cand.cell_id) != tx.cell_id || int'(pbch.cand.first_cce) != tx.first_cce ||
            pbch.n_id != tx.n_id || int'(pbch.v) != tx.v)
          continue;
        foreach (tx.payload[b]) payload[b] = tx.payload[b];
        if (pbch.payload != payload)
          fail($sformatf("slot %0d: payload of %s\n  seen %h\n  sent %h", txn.slot,
                         tx.convert2string(), pbch.payload, payload));
        found = 1'b1;
      end
      if (found) pbch_found++;
      else if (tx.ref_ok) pbch_reference_missed++;
    end
  endfunction

  function string summary();
    return $sformatf(
        "%0d slots, %0d DCI, %0d DTX, %0d PBCH, %0d SKIP, %0d ABORT, %0d jobs, %0d merged pairs; %0d of %0d sent DCIs found, %0d that the float reference decoded were missed; %0d of %0d sent PBCHs decoded, %0d clean ones missed",
        slots_checked,
        dci_matched,
        dtx_matched,
        pbch_matched,
        skips_matched,
        aborts_seen,
        jobs_matched,
        pairs_merged,
        tx_found,
        tx_total,
        tx_reference_missed,
        pbch_found,
        pbch_total,
        pbch_reference_missed
    );
  endfunction
endclass

// passive monitor of the job handshake between the scheduler and the engines
`ifndef UMT_SCHED_JOB_PATH
`define UMT_SCHED_JOB_PATH umt_tb.dut
`endif

module umt_job_monitor (
    input logic clk,
    input logic rst_n,
    input longint unsigned cycle
);
  always @(posedge clk) begin
    umt_job_log::now = cycle;
    if (!rst_n) umt_job_log::clear();
    else begin
      for (int e = 0; e < umt_pkg::NUM_ENGINES; e++) begin
        if (`UMT_SCHED_JOB_PATH.job_valid[e] && `UMT_SCHED_JOB_PATH.job_ready[e])
          umt_job_log::add(cycle, e, `UMT_SCHED_JOB_PATH.job);
      end
    end
  end
endmodule

`endif
