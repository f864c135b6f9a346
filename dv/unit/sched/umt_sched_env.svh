class umt_sched_env;
  virtual umt_sched_if vif;
  umt_sched_rng rng;
  umt_sched_engine engines[NUM_ENGINES];

  int unsigned cycle;
  int unsigned errors;
  string first_error;
  int unsigned kinds[string];
  typedef struct {
    int unsigned cycle;
    screen_cfg_t value;
  } screen_change_t;
  screen_change_t screen_history[$];
  umt_sched_slot tick_slot;
  slot_t tick_cur_slot;
  int unsigned tick_cycle;

  // model state
  umt_sched_slot live[$];
  umt_sched_slot running;
  umt_sched_slot latest;
  slot_t counter;
  int unsigned overrun_due[$];
  int unsigned overrun_err_due[$];
  int unsigned carried_overrun;
  umt_sched_slot overrun_undecided;
  int unsigned abort_pulses;
  int unsigned abort_records;
  bit prev_valid;
  bit prev_ready;
  rec_t prev_rec;
  int unsigned dispatch_idle;
  bit in_reset;
  bit class_budget;
  bit trace;
  slot_t trace_cur_slot;
  bit trace_cur_valid;

  // inputs for the next cycle
  bit reset_next;
  bit tick_next;
  bit enable_next;
  bit tables_due;
  umt_sched_tables tables_next;
  slot_t act_slot_next;
  bit rec_ready_next;
  screen_cfg_t screen_next;
  bit late_valid_next;
  slot_t late_slot_next;

  // tick plan
  int unsigned ticks;
  int unsigned ticks_wanted;
  int unsigned reset_after;
  int unsigned next_tick;
  bit wait_quiet;
  int unsigned last_tick;
  int unsigned bp_mode;
  int unsigned bp_run;
  int unsigned min_gap;
  bit draining;

  // coverage tallies for the log
  int unsigned count_slots;
  int unsigned count_overrun;
  int unsigned count_early;
  int unsigned count_deadline;
  int unsigned count_jobs;
  int unsigned count_records;
  int unsigned count_reason[16];
  int unsigned count_pbch_reason[16];
  int unsigned count_stage[3];
  int unsigned count_list_full;
  int unsigned count_budget;
  int unsigned count_two_live;
  int unsigned count_merged;
  int unsigned count_merged_full;
  int unsigned count_past_bank_end;
  int unsigned count_merge_slots;
  int unsigned count_multi;
  int unsigned count_owner_other;
  int unsigned count_pbch_jobs;
  int unsigned count_pbch_merged;
  int unsigned count_pbch_after_pdcch;
  int unsigned count_pbch_aborts;
  int unsigned count_v[NUM_V];
  int unsigned count_shape[string];

  function new(virtual umt_sched_if bus, longint unsigned seed, int unsigned slots);
    vif = bus;
    rng = new(seed);
    for (int e = 0; e < NUM_ENGINES; e++) engines[e] = new(e, rng);
    ticks_wanted = slots;
    reset_after = slots / 2 + rng.below(slots / 4 + 1);
    min_gap = 2 * NUM_CAND + 4 * NUM_DESC + 100;
    counter = slot_t'(rng.next());
    if (rng.chance(30)) counter = slot_t'(16'hFFFF - rng.below(4));
    screen_next = screen_cfg_t'(rng.next());
    screen_history.push_back('{0, screen_next});
    late_valid_next = rng.chance(50);
    late_slot_next = slot_t'(rng.next());
    enable_next = 1'b1;
    rec_ready_next = 1'b1;
    tables_next = new();
    tables_next.fill(rng, 1'b1);
    tables_due = 1'b1;
    act_slot_next = slot_t'(rng.next());
    clear_model();
  endfunction

  function string kind_of(string message);
    string kind = "";
    for (int i = 0; i < message.len() && i < 64; i++) begin
      if (message[i] == "\n" || message[i] == ":") break;
      kind = {kind, (message[i] >= "0" && message[i] <= "9") ? "#" : string'(message[i])};
    end
    return kind;
  endfunction

  function void fail(string message);
    string kind = kind_of(message);
    errors++;
    if (!kinds.exists(kind)) begin
      kinds[kind] = 0;
      $display("ERROR cycle %0d: %s", cycle, message);
    end else if (errors <= 25) $display("ERROR cycle %0d: %s", cycle, message);
    kinds[kind]++;
    if (first_error == "") begin
      first_error = $sformatf("cycle %0d: %s", cycle, message);
      for (int i = 0; i < first_error.len(); i++) begin
        if (first_error[i] == "\n") begin
          first_error = first_error.substr(0, i - 1);
          break;
        end
      end
    end
  endfunction

  function void clear_model();
    live.delete();
    running = null;
    latest = null;
    overrun_due.delete();
    overrun_err_due.delete();
    carried_overrun = 0;
    overrun_undecided = null;
    abort_pulses = 0;
    abort_records = 0;
    prev_valid = 0;
    prev_ready = 0;
    dispatch_idle = 0;
    for (int e = 0; e < NUM_ENGINES; e++) engines[e].clear();
  endfunction

  function string describe(rec_t r);
    rec_hdr_t hdr = r[35:0];
    rec_skip_t skip = r;
    rec_abort_t abort_rec = r;
    rec_slot_end_t slot_end = r;
    string head = $sformatf("%s slot %0d seq %0d flag %0d", hdr.rec_type.name(), hdr.slot,
                            hdr.seq, hdr.flag);
    case (hdr.rec_type)
      REC_SKIP:
      return $sformatf("%s desc %0d cand %0d size_sel %0d pbch %0d v %0d reason %s cell %0d al %0d cce %0d A %0d",
                       head, skip.cand.desc, skip.cand_idx, skip.size_sel, skip.pbch, skip.v,
                       skip.reason.name(), skip.cand.cell_id, skip.cand.al, skip.cand.first_cce,
                       skip.cand.dci_size);
      REC_ABORT:
      return $sformatf("%s desc %0d cell %0d al %0d cce %0d A %0d pbch %0d v %0d stage %0d mask %h desc_mask %h",
                       head, abort_rec.cand.desc, abort_rec.cand.cell_id, abort_rec.cand.al,
                       abort_rec.cand.first_cce, abort_rec.cand.dci_size, abort_rec.pbch,
                       abort_rec.v, abort_rec.stage, abort_rec.rnti_mask, abort_rec.desc_mask);
      REC_SLOT_END:
      return $sformatf("%s decodes %0d dcis %0d dtxs %0d pbchs %0d skips %0d aborts %0d pairs %0d merged %0d overrun %0d flags %b",
                       head, slot_end.decodes, slot_end.dcis, slot_end.dtxs, slot_end.pbchs,
                       slot_end.skips, slot_end.aborts, slot_end.pairs, slot_end.merged,
                       slot_end.overrun, slot_end.flags);
      default: return $sformatf("%s raw %h", head, r);
    endcase
  endfunction

  function string describe_job(job_t j);
    return $sformatf({"slot %0d dec %0d cell %0d cce %0d global %0d al %0d A %0d cinit %h pbch %0d v %0d ",
                      "desc %0d desc_mask %h mask %h multi %h owners %h zero %0d sat %0d screen %h coreset %h"},
                     j.slot, j.dec_idx, j.cell_id, j.first_cce, j.global_cce, int'(j.al), j.dci_size,
                     j.cinit, j.pbch, j.v, j.desc, j.desc_mask, j.rnti_mask, j.rnti_multi, j.rnti_owner,
                     j.cce_zero_any, j.cce_sat_any, j.screen, j.coreset);
  endfunction

  // drive the inputs of the coming cycle
  function void drive();
    vif.rst_n = !reset_next;
    vif.slot_tick = tick_next;
    vif.enable = enable_next;
    if (tables_due) begin
      for (int d = 0; d < NUM_DESC; d++) vif.desc_table[d] = tables_next.desc[d];
      for (int i = 0; i < NUM_CAND; i++) vif.cand_table[i] = tables_next.cand[i];
      vif.rnti_set_table = tables_next.rnti_set;
      vif.rnti_pool_table = tables_next.rnti_pool;
      vif.dec_coreset = tables_next.coreset;
      vif.cce_valid = tables_next.cce_valid;
      vif.cce_zero = tables_next.cce_zero;
      vif.cce_sat = tables_next.cce_sat;
      vif.act_valid = tables_next.act_valid;
      vif.act_slot = act_slot_next;
      tables_due = 0;
    end
    vif.late_valid = late_valid_next;
    vif.late_slot = late_slot_next;
    vif.screen = screen_next;
    vif.rec_ready = rec_ready_next;
    for (int e = 0; e < NUM_ENGINES; e++) begin
      vif.job_ready[e] = engines[e].ready && !reset_next;
      for (int lane = 0; lane < 3; lane++) begin
        vif.report_valid[e][lane] = engines[e].rep_valid[lane] && !reset_next;
        vif.report[e][lane] = engines[e].rep[lane];
      end
    end
  endfunction

  function umt_sched_slot find_live(slot_t number);
    foreach (live[i]) if (live[i].slot == number) return live[i];
    return null;
  endfunction

  function bit slot_end_offered(umt_sched_slot closing);
    rec_hdr_t hdr = vif.rec[$bits(rec_hdr_t)-1:0];
    return vif.rec_valid && hdr.rec_type == REC_SLOT_END && hdr.slot == closing.slot;
  endfunction

  // an overrun counted in or after the cycle in which the closing slot's SLOT_END was
  // queued goes into the following SLOT_END, that of the next live slot or of the next
  // slot started. rec_o is a register, so a SLOT_END queued in the tick's cycle is seen
  // only in the cycle after it, and the decision waits for that cycle.
  function void credit_overrun(umt_sched_slot closing, bit decide_now);
    if (closing == null) return;
    if (!slot_end_offered(closing)) begin
      if (decide_now) closing.overrun++;
      else overrun_undecided = closing;
      return;
    end
    foreach (live[i]) begin
      if (live[i] == closing && i + 1 < live.size()) begin
        live[i+1].overrun++;
        return;
      end
    end
    carried_overrun++;
  endfunction

  function bit certainly_unqueued(umt_sched_slot s);
    if (cycle <= s.start_cycle + 2) return 0;
    return !s.closable(cycle);
  endfunction

  function bit certainly_queued(umt_sched_slot s);
    return s.slot_end_shown && cycle > s.slot_end_shown_cycle;
  endfunction

  // reports driven in this cycle
  function void take_reports();
    umt_sched_slot ctx;
    int n;
    for (int e = 0; e < NUM_ENGINES; e++) begin
      for (int lane = 0; lane < 3; lane++) begin
        if (!engines[e].rep_valid[lane]) continue;
        ctx = engines[e].rep_ctx[lane];
        n = engines[e].rep_dec[lane];
        if (ctx == null) continue;
        if (ctx.state[n] != DEC_DISPATCHED) begin
          fail($sformatf("model: decode %0d of slot %0d reported twice", n, ctx.slot));
          continue;
        end
        ctx.state[n] = lane == 0 ? DEC_DONE : lane == 1 ? DEC_ABORT_SETUP : DEC_ABORT_DECODE;
        ctx.outstanding--;
        if (lane == 0) ctx.done_count++;
        ctx.last_report_cycle = cycle;
      end
    end
  endfunction

  function void take_tick();
    umt_sched_slot ctx;
    umt_sched_slot deadline_slot = running;
    bit overrun_expected;

    if (vif.abort !== 1'b1) fail("abort_o is low in a tick's cycle");
    if (vif.job_valid != 0) fail("job offered in a tick's cycle");

    if (deadline_slot != null) begin
      deadline_slot.deadline = 1;
      deadline_slot.deadline_cycle = cycle;
      if (deadline_slot.all_done()) count_early++;
      else count_deadline++;
      running = null;
    end

    // the register block flips its tables and the bank at every tick. Tables run a cell
    // past the bank's end until a started slot has skipped a pair there, because the
    // shape is drawn too rarely to reach every run.
    tables_next = new();
    tables_next.fill(rng, count_past_bank_end == 0);
    tables_due = 1;

    overrun_expected = vif.enable && vif.cur_slot_valid
        && (deadline_slot == null || vif.cur_slot != deadline_slot.slot);
    foreach (live[i]) begin
      if (live[i] != deadline_slot && certainly_unqueued(live[i]) && vif.enable
          && !overrun_expected)
        fail($sformatf("model: slot %0d is still closing at a tick, but cur_slot_o says otherwise",
                       live[i].slot));
    end

    tick_slot = null;
    tick_cur_slot = vif.cur_slot;
    tick_cycle = cycle;
    if (vif.enable) begin
      if (overrun_expected) begin
        ctx = find_live(vif.cur_slot);
        if (ctx == null) fail($sformatf("cur_slot_o names slot %0d, which is not live", vif.cur_slot));
        else credit_overrun(ctx, 1'b0);
        overrun_due.push_back(cycle);
        overrun_err_due.push_back(cycle);
        count_overrun++;
      end else begin
        ctx = new(counter, cycle, tables_next, class_budget);
        ctx.overrun += carried_overrun;
        carried_overrun = 0;
        running = ctx;
        latest = ctx;
        tick_slot = ctx;
        live.push_back(ctx);
        count_slots++;
        if (!count_shape.exists(ctx.tables.shape)) count_shape[ctx.tables.shape] = 0;
        count_shape[ctx.tables.shape]++;
        if (live.size() > 1) count_two_live++;
        if (ctx.budget) count_budget++;
        if (ctx.decodes.size() == NUM_DECODES && ctx.expect_list_full) count_list_full++;
        count_merged += ctx.merged;
        for (int n = 0; n < ctx.decodes.size(); n++)
          if (ctx.decodes[n].pbch && $countones(ctx.desc_mask[n]) > 1) count_pbch_merged++;
        count_merged_full += ctx.merged_full;
        count_past_bank_end += ctx.past_bank_end;
        if (ctx.merged != 0) count_merge_slots++;
        for (int n = 0; n < ctx.decodes.size(); n++) begin
          for (int r = 0; r < NUM_RNTI; r++) begin
            if (!ctx.decodes[n].rnti_mask[r]) continue;
            if (ctx.multi[n][r]) count_multi++;
            if (ctx.owner[n][r] != ctx.decodes[n].desc) count_owner_other++;
          end
        end
        foreach (ctx.skips[i]) begin
          rec_skip_t skip = ctx.skips[i];
          count_reason[skip.reason]++;
          if (skip.pbch) count_pbch_reason[skip.reason]++;
        end
      end
    end

    act_slot_next = counter;
    counter++;
    ticks++;
    plan_tick();
  endfunction

  function void plan_tick();
    int unsigned roll = rng.below(100);
    int unsigned speed;

    last_tick = cycle;
    wait_quiet = 0;
    if (ticks > ticks_wanted) begin
      draining = 1;
      next_tick = 0;
      return;
    end
    enable_next = ticks < ticks_wanted && !rng.chance(6);

    roll = rng.below(100);
    bp_mode = roll < 30 ? 0 : roll < 55 ? 1 : roll < 78 ? 2 : roll < 88 ? 3 : 4;

    roll = rng.below(100);
    if (roll < 12) next_tick = cycle + min_gap;
    else if (roll < 40) next_tick = cycle + min_gap + rng.below(400);
    else if (roll < 72) next_tick = cycle + min_gap + rng.below(6000);
    else begin
      wait_quiet = 1;
      next_tick = 0;
      if (bp_mode == 3) bp_mode = 1;
    end

    roll = rng.below(100);
    speed = roll < 25 ? 0 : roll < 85 ? 1 : 2;
    for (int e = 0; e < NUM_ENGINES; e++) begin
      engines[e].speed = speed;
      engines[e].idle_rate = rng.below(30);
    end
  endfunction

  function void check_dispatch();
    logic [NUM_ENGINES-1:0] offered = vif.job_valid;
    job_t got = vif.job;
    job_t want;
    int e = -1;
    int n;
    umt_sched_slot ctx = running;
    bit accepted[NUM_ENGINES];

    for (int i = 0; i < NUM_ENGINES; i++) accepted[i] = 0;

    if ($countones(offered) > 1) fail($sformatf("job offered to several engines (%b)", offered));
    for (int i = NUM_ENGINES - 1; i >= 0; i--) if (offered[i]) e = i;

    if (e >= 0) begin
      if (!vif.job_ready[e]) fail($sformatf("job offered to engine %0d, which is not ready", e));
      for (int lower = 0; lower < e; lower++)
        if (vif.job_ready[lower])
          fail($sformatf("job offered to engine %0d while engine %0d is ready", e, lower));
      if (ctx == null || ctx.next_dispatch >= ctx.order.size()) begin
        fail($sformatf("unexpected job: %s", describe_job(got)));
        accepted[e] = vif.job_ready[e];
        ctx = null;
      end else begin
        n = ctx.order[ctx.next_dispatch];
        if (cycle <= ctx.start_cycle + ctx.pairs)
          fail($sformatf("slot %0d: job at cycle %0d, before its %0d pairs can be enumerated",
                         ctx.slot, cycle, ctx.pairs));
        want = '0;
        want.slot = ctx.slot;
        want.slot_parity = got.slot_parity;
        want.dec_idx = DEC_W'(n);
        want.cell_id = ctx.decodes[n].cell_id;
        want.first_cce = ctx.decodes[n].first_cce;
        want.global_cce = ctx.decodes[n].global_cce;
        want.al = ctx.decodes[n].al;
        want.dci_size = ctx.decodes[n].dci_size;
        want.cinit = ctx.decodes[n].cinit;
        want.pbch = ctx.decodes[n].pbch;
        want.v = ctx.decodes[n].v;
        want.desc = ctx.decodes[n].desc;
        want.desc_mask = ctx.desc_mask[n];
        want.rnti_mask = ctx.decodes[n].rnti_mask;

        // owners and flags of rntis outside the merged mask are never used
        for (int r = 0; r < NUM_RNTI; r++) begin
          want.rnti_owner[r] = want.rnti_mask[r] ? ctx.owner[n][r] : got.rnti_owner[r];
          want.rnti_multi[r] = want.rnti_mask[r] ? ctx.multi[n][r] : got.rnti_multi[r];
          want.rnti_value[r] = ctx.tables.rnti_pool[r].value;
        end
        want.coreset = ctx.tables.coreset[ctx.decodes[n].cell_id];
        want.screen = vif.screen;
        want.cce_zero_any = ctx.decodes[n].cce_zero_any;
        want.cce_sat_any = ctx.decodes[n].cce_sat_any;
        if (got.screen != want.screen) begin
          string when = "never applied";
          foreach (screen_history[i])
            if (screen_history[i].value == got.screen)
              when = $sformatf("applied at cycle %0d", screen_history[i].cycle);
          fail($sformatf("slot %0d dispatch %0d: job screen settings %h are not those of the dispatch cycle (%h, applied at cycle %0d), they are the value %s",
                         ctx.slot, ctx.next_dispatch, got.screen, want.screen,
                         screen_history[$].cycle, when));
          want.screen = got.screen;
        end
        if (got != want) begin
          fail($sformatf("slot %0d dispatch %0d to engine %0d:\n  want %s\n  got  %s%s%s%s",
                         ctx.slot, ctx.next_dispatch, e, describe_job(want), describe_job(got),
                         got.rnti_value != want.rnti_value ? " (rnti values differ)" : "",
                         got.rnti_owner != want.rnti_owner ? " (rnti owners differ)" : "",
                         got.desc_mask != want.desc_mask ? " (descriptor masks differ)" : ""));
        end

        if (ctx.parity < 0) ctx.parity = int'(got.slot_parity);
        else if (ctx.parity != int'(got.slot_parity))
          fail($sformatf("slot %0d: slot parity changed between jobs", ctx.slot));
        foreach (live[i]) begin
          if (live[i] != ctx && live[i].parity == int'(got.slot_parity) && live[i].outstanding > 0)
            fail($sformatf("slot %0d: parity %0d is still in use by slot %0d", ctx.slot,
                           got.slot_parity, live[i].slot));
        end

        if (vif.job_ready[e]) begin
          accepted[e] = 1;
          ctx.state[n] = DEC_DISPATCHED;
          ctx.engine[n] = e;
          ctx.outstanding++;
          ctx.dispatched++;
          ctx.next_dispatch++;
          count_jobs++;
          if (got.pbch) begin
            count_pbch_jobs++;
            count_v[got.v]++;
            if (ctx.next_dispatch > 1 && !ctx.decodes[ctx.order[ctx.next_dispatch-2]].pbch)
              count_pbch_after_pdcch++;
          end
        end
      end
    end

    // a ready engine must not wait long while decodes are queued
    if (ctx != null && ctx.next_dispatch < ctx.order.size() && e < 0 && vif.job_ready != 0
        && !vif.slot_tick && cycle > ctx.start_cycle + 2 * ctx.pairs + 2 * NUM_DESC + 64)
      dispatch_idle++;
    else dispatch_idle = 0;
    if (dispatch_idle == 64)
      fail($sformatf("slot %0d: decodes queued and an engine ready for 64 cycles", ctx.slot));

    for (int i = 0; i < NUM_ENGINES; i++)
      engines[i].step(accepted[i], got, ctx, n, vif.abort === 1'b1);
  endfunction

  function void check_records();
    bit valid = vif.rec_valid;
    bit ready = vif.rec_ready;
    rec_t got = vif.rec;
    rec_hdr_t hdr = got[35:0];
    rec_t want;
    umt_sched_slot head;
    bit shown;

    if (prev_valid && !prev_ready && (!valid || got != prev_rec))
      fail("record output changed while stalled");
    shown = valid && !(prev_valid && !prev_ready);
    prev_valid = valid;
    prev_ready = ready;
    prev_rec = got;

    head = live.size() > 0 ? live[0] : null;
    if (shown && head != null && !head.built) begin
      if (!head.closable(cycle))
        fail($sformatf("slot %0d: closing record (%s) before the slot can close: %0d of %0d decodes done, deadline %0d, outstanding %0d",
                       head.slot, describe(got), head.done_count, head.decodes.size(),
                       head.deadline, head.outstanding));
      head.build();
      head.built = 1;
    end
    if (shown && head != null && hdr.rec_type == REC_SLOT_END && !head.slot_end_shown) begin
      head.slot_end_shown = 1;
      head.slot_end_shown_cycle = cycle;
    end

    if (!(valid && ready)) return;
    count_records++;
    if (hdr.rec_type == REC_ABORT) begin
      rec_abort_t abort_rec = got;
      abort_records++;
      if (abort_rec.pbch) count_pbch_aborts++;
    end
    if (head == null) begin
      fail($sformatf("record with no slot open: %s", describe(got)));
      return;
    end
    if (!head.built) begin
      head.build();
      head.built = 1;
    end

    if (head.consumed < head.records.size()) begin
      want = head.records[head.consumed];
      if (hdr.rec_type == REC_SLOT_END) begin
        fail($sformatf("slot %0d: SLOT_END with %0d closing records missing, next expected %s",
                       head.slot, head.records.size() - head.consumed, describe(want)));
        head.consumed = head.records.size();
      end else begin
        if (got != want)
          fail($sformatf("slot %0d record %0d:\n  want %s\n  got  %s", head.slot, head.consumed,
                         describe(want), describe(got)));
        head.consumed++;
        return;
      end
    end

    head.late = vif.late_valid && vif.late_slot == head.slot;
    want = head.slot_end();
    if (got != want)
      fail($sformatf("slot %0d SLOT_END:\n  want %s\n  got  %s", head.slot, describe(want),
                     describe(got)));
    if (head.seen_desc_invalid != head.expect_desc_invalid)
      fail($sformatf("slot %0d: DESC_INVALID error pulse %0d, expected %0d", head.slot,
                     head.seen_desc_invalid, head.expect_desc_invalid));
    if (head.seen_list_full != head.expect_list_full)
      fail($sformatf("slot %0d: LIST_FULL error pulse %0d, expected %0d", head.slot,
                     head.seen_list_full, head.expect_list_full));
    if (head.seen_budget != head.budget)
      fail($sformatf("slot %0d: ENUM_BUDGET error pulse %0d, expected %0d", head.slot,
                     head.seen_budget, head.budget));
    for (int n = 0; n < head.decodes.size(); n++) begin
      if (head.state[n] == DEC_ABORT_SETUP) count_stage[1]++;
      else if (head.state[n] == DEC_ABORT_DECODE) count_stage[2]++;
      else if (head.state[n] != DEC_DONE) count_stage[0]++;
    end
    void'(live.pop_front());
  endfunction

  function void match_pulse(ref int unsigned due[$], input string what);
    if (due.size() == 0 || cycle > due[0] + 2) fail($sformatf("unexpected %s pulse", what));
    else void'(due.pop_front());
  endfunction

  function void check_status();
    logic [NUM_ERR-1:0] err = vif.err_set;
    umt_sched_slot s;
    int idx = -1;
    bit must_busy = 0;

    // an overrun the model did not expect drops the slot it started, to keep checking
    if (vif.overrun && overrun_due.size() == 0 && tick_slot != null && cycle <= tick_cycle + 2) begin
      fail($sformatf("overrun_o at the tick that should start slot %0d (cur_slot_o %0d at the tick)",
                     tick_slot.slot, tick_cur_slot));
      foreach (live[i]) if (live[i] == tick_slot) live.delete(i);
      if (running == tick_slot) running = null;
      if (latest == tick_slot) latest = null;
      credit_overrun(find_live(tick_cur_slot), 1'b1);
      tick_slot = null;
      overrun_err_due.push_back(tick_cycle);
    end else if (vif.overrun) match_pulse(overrun_due, "overrun_o");
    if (err[ERR_OVERRUN]) match_pulse(overrun_err_due, "ERR_OVERRUN");
    if (overrun_due.size() > 0 && cycle > overrun_due[0] + 2) begin
      fail("overrun_o did not pulse after an overrun tick");
      void'(overrun_due.pop_front());
    end
    if (overrun_err_due.size() > 0 && cycle > overrun_err_due[0] + 2) begin
      fail("ERR_OVERRUN did not pulse after an overrun tick");
      void'(overrun_err_due.pop_front());
    end

    for (int b = 0; b < NUM_ERR; b++) begin
      if (!err[b] || b == ERR_OVERRUN) continue;
      if (b != ERR_DESC_INVALID && b != ERR_LIST_FULL && b != ERR_ENUM_BUDGET)
        fail($sformatf("scheduler set error %s", err_e'(b)));
      else if (latest == null || cycle <= latest.start_cycle)
        fail($sformatf("error %s with no slot enumerating", err_e'(b)));
      else if (b == ERR_DESC_INVALID) latest.seen_desc_invalid = 1;
      else if (b == ERR_LIST_FULL) latest.seen_list_full = 1;
      else latest.seen_budget = 1;
    end

    if (vif.abort_rec) abort_pulses++;
    if (abort_pulses < abort_records)
      fail($sformatf("%0d ABORT records written but abort_rec_o pulsed %0d times", abort_records,
                     abort_pulses));

    if (!vif.slot_tick && vif.abort) fail("abort_o outside a tick's cycle");

    // cur_slot_o within what the record stream allows
    if (vif.cur_slot_valid) begin
      foreach (live[i]) if (live[i].slot == vif.cur_slot) idx = i;
      if (idx < 0) fail($sformatf("cur_slot_o names slot %0d, which is not open", vif.cur_slot));
      else begin
        for (int i = 0; i < idx; i++)
          if (certainly_unqueued(live[i]))
            fail($sformatf("cur_slot_o is %0d while older slot %0d cannot have closed",
                           vif.cur_slot, live[i].slot));
        if (certainly_queued(live[idx]))
          fail($sformatf("cur_slot_o still names slot %0d after its SLOT_END was written",
                         vif.cur_slot));
      end
    end else begin
      foreach (live[i])
        if (certainly_unqueued(live[i]))
          fail($sformatf("cur_slot_valid_o is low while slot %0d is open", live[i].slot));
    end

    foreach (live[i]) if (certainly_unqueued(live[i])) must_busy = 1;
    if (must_busy && !vif.busy) fail("busy_o is low while a slot is open");
  endfunction

  function void check_reset();
    if (vif.job_valid != 0 || vif.rec_valid || vif.cur_slot_valid || vif.err_set != 0
        || vif.abort_rec || vif.overrun || vif.busy || vif.abort)
      fail("an output is high during reset");
  endfunction

  // choose the inputs of the next cycle
  function void plan_inputs();
    bit clash = 0;
    bit late_valid;
    slot_t late_slot;

    tick_next = 0;
    if (!draining && !reset_next && !in_reset) begin
      if (wait_quiet) begin
        if ((live.size() == 0 && quiet_engines()) || cycle > last_tick + 150000) begin
          wait_quiet = 0;
          next_tick = cycle + 1 + rng.below(40);
          if (next_tick < last_tick + min_gap) next_tick = last_tick + min_gap;
        end
      end
      if (!wait_quiet && cycle + 1 == next_tick) tick_next = 1;
    end

    case (bp_mode)
      0: rec_ready_next = 1;
      1: rec_ready_next = rng.chance(70);
      2: rec_ready_next = rng.chance(25);
      3: rec_ready_next = 0;
      default: begin
        if (bp_run == 0) begin
          bp_run = rng.between(1, 300);
          rec_ready_next = !rec_ready_next;
        end else bp_run--;
      end
    endcase
    if (draining) rec_ready_next = rng.chance(80);

    if (rng.chance(1)) begin
      screen_next = screen_cfg_t'(rng.next());
      screen_history.push_back('{cycle + 1, screen_next});
      if (screen_history.size() > 16) void'(screen_history.pop_front());
    end

    // late-commit status changes only while it cannot touch an open slot
    if (rng.below(1500) == 0 && !tick_next && !vif.slot_tick) begin
      late_valid = rng.chance(75);
      late_slot = rng.chance(70) ? counter : slot_t'(rng.next());
      foreach (live[i]) begin
        if (late_valid_next && late_slot_next == live[i].slot) clash = 1;
        if (late_valid && late_slot == live[i].slot) clash = 1;
      end
      if (!clash) begin
        late_valid_next = late_valid;
        late_slot_next = late_slot;
      end
    end
  endfunction

  function bit quiet_engines();
    for (int e = 0; e < NUM_ENGINES; e++) if (!engines[e].idle()) return 0;
    return 1;
  endfunction

  function void show_trace();
    if (vif.slot_tick) $display("%0d tick enable %0d cur %0d/%0d", cycle, vif.enable, vif.cur_slot_valid, vif.cur_slot);
    if (vif.cur_slot_valid != trace_cur_valid || vif.cur_slot != trace_cur_slot)
      $display("%0d cur_slot %0d/%0d", cycle, vif.cur_slot_valid, vif.cur_slot);
    trace_cur_valid = vif.cur_slot_valid;
    trace_cur_slot = vif.cur_slot;
    if (vif.job_valid != 0) $display("%0d job %b %s", cycle, vif.job_valid, describe_job(vif.job));
    if (vif.rec_valid && vif.rec_ready) $display("%0d record %s", cycle, describe(vif.rec));
    if (vif.overrun) $display("%0d overrun", cycle);
    for (int e = 0; e < NUM_ENGINES; e++)
      for (int lane = 0; lane < 3; lane++)
        if (vif.report_valid[e][lane])
          $display("%0d report engine %0d lane %0d dec %0d parity %0d", cycle, e, lane,
                   vif.report[e][lane].dec_idx, vif.report[e][lane].slot_parity);
  endfunction

  function void observe();
    if (trace) show_trace();
    if (in_reset) begin
      check_reset();
      return;
    end
    take_reports();
    if (overrun_undecided != null) begin
      umt_sched_slot closing = overrun_undecided;
      overrun_undecided = null;
      credit_overrun(closing, 1'b1);
    end
    if (vif.slot_tick) take_tick();
    check_dispatch();
    check_records();
    check_status();
  endfunction

  function void report_counts();
    $display("slots %0d, overrun ticks %0d, closed early %0d, at deadline %0d, two open %0d",
             count_slots, count_overrun, count_early, count_deadline, count_two_live);
    $display("jobs %0d, records %0d, list full %0d, budget %0d, aborts queued/setup/decode %0d/%0d/%0d",
             count_jobs, count_records, count_list_full, count_budget, count_stage[0],
             count_stage[1], count_stage[2]);
    $display("merged pairs %0d in %0d slots, %0d of them with the list full; masked rntis with the multiple flag %0d, owned by a later descriptor %0d",
             count_merged, count_merge_slots, count_merged_full, count_multi, count_owner_other);
    foreach (count_shape[shape]) $display("slots of shape %s: %0d", shape, count_shape[shape]);
    $display("pbch jobs %0d (v 0 to 7: %0d %0d %0d %0d %0d %0d %0d %0d), after a pdcch job %0d, decodes merged across descriptors %0d, ABORT records %0d",
             count_pbch_jobs, count_v[0], count_v[1], count_v[2], count_v[3], count_v[4],
             count_v[5], count_v[6], count_v[7], count_pbch_after_pdcch, count_pbch_merged,
             count_pbch_aborts);
    $display("skip SKIP_CCE_RANGE past the bank's end: %0d", count_past_bank_end);
    for (int r = 1; r < 12; r++)
      $display("skip %s: %0d, of them pbch %0d", skip_e'(r), count_reason[r], count_pbch_reason[r]);
  endfunction

  task run();
    int unsigned reset_cycles;
    int unsigned drain_start = 0;
    int unsigned quiet_since = 0;
    bit reset_done = 0;

    reset_next = 1;
    in_reset = 1;
    reset_cycles = rng.between(3, 12);
    bp_mode = 1;
    next_tick = reset_cycles + 1 + rng.below(200);
    last_tick = 0;

    forever begin
      @(posedge vif.clk);
      #0.1;
      in_reset = reset_next;
      drive();
      @(negedge vif.clk);
      cycle++;
      observe();

      // reset release, and one reset in the middle of the run
      if (reset_next && cycle >= reset_cycles) begin
        reset_next = 0;
        clear_model();
        for (int e = 0; e < NUM_ENGINES; e++) engines[e].ready = 1;
        if (next_tick <= cycle) next_tick = cycle + min_gap;
      end else if (!reset_done && !reset_next && ticks >= reset_after && live.size() > 0
                   && cycle > last_tick + rng.below(min_gap)) begin
        reset_done = 1;
        reset_next = 1;
        reset_cycles = cycle + rng.between(2, 10);
        next_tick = reset_cycles + min_gap / 2 + rng.below(min_gap);
        $display("reset at cycle %0d with %0d slots open", cycle, live.size());
      end

      plan_inputs();

      if (draining) begin
        if (drain_start == 0) drain_start = cycle;
        if (live.size() == 0 && quiet_engines() && cycle > drain_start + 40) begin
          if (quiet_since == 0) quiet_since = cycle;
          if (cycle > quiet_since + 20) break;
        end else quiet_since = 0;
        if (cycle > drain_start + 400000) begin
          fail($sformatf("%0d slots still open long after the last tick", live.size()));
          break;
        end
      end
      if (cycle > 30_000_000) begin
        fail("run did not finish");
        break;
      end
    end

    // final state
    if (vif.busy) fail("busy_o is high after every slot closed");
    if (vif.cur_slot_valid) fail("cur_slot_valid_o is high after every slot closed");
    if (vif.rec_valid) fail($sformatf("record left after the last slot: %s", describe(vif.rec)));
    if (abort_pulses != abort_records)
      fail($sformatf("abort_rec_o pulsed %0d times for %0d ABORT records", abort_pulses,
                     abort_records));
    if (overrun_due.size() != 0) fail("overrun pulse missing at the end");
    if (count_past_bank_end == 0)
      fail("no pair was skipped with SKIP_CCE_RANGE past the bank's end, so the bank_end case did not run");
    report_counts();
    foreach (kinds[kind]) $display("failure kind %0d x: %s", kinds[kind], kind);
  endtask
endclass
