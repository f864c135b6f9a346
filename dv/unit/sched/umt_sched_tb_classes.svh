// xorshift generator, fast enough for per-cycle use
class umt_sched_rng;
  longint unsigned state;

  function new(longint unsigned seed);
    state = seed ^ 64'h9E37_79B9_7F4A_7C15;
    if (state == 0) state = 64'h1234_5678_9ABC_DEF1;
    repeat (4) void'(next());
  endfunction

  function longint unsigned next();
    state ^= state << 13;
    state ^= state >> 7;
    state ^= state << 17;
    return state;
  endfunction

  function int unsigned below(int unsigned limit);
    if (limit == 0) return 0;
    return int'(next() % longint'(limit));
  endfunction

  function int unsigned between(int unsigned low, int unsigned high);
    return low + below(high - low + 1);
  endfunction

  function bit chance(int unsigned percent);
    return below(100) < percent;
  endfunction
endclass

// one slot's view of the active tables and the decode bank
class umt_sched_tables;
  bit act_valid;
  desc_t desc[NUM_DESC];
  cand_t cand[NUM_CAND];
  logic [NUM_RNTI_SETS-1:0][NUM_RNTI-1:0] rnti_set;
  rnti_entry_t [NUM_RNTI-1:0] rnti_pool;
  coreset_t [NUM_CELLS-1:0] coreset;
  logic [BANK_CCES-1:0] cce_valid;
  logic [BANK_CCES-1:0] cce_zero;
  logic [BANK_CCES-1:0] cce_sat;
  string shape;

  function logic [A_W-1:0] pick_size(umt_sched_rng rng, bit clean);
    int unsigned roll = rng.below(100);
    if (clean) return A_W'(rng.between(1, 84));
    if (roll < 6) return '0;
    if (roll < 16) return A_W'(rng.between(MAX_A + 1, 255));
    if (roll < 30) return A_W'(rng.between(85, MAX_A));
    return A_W'(rng.between(1, 84));
  endfunction

  function cand_t pick_cand(umt_sched_rng rng, bit clean, int unsigned span);
    cand_t c;
    int unsigned al_code;
    int unsigned size;

    al_code = rng.below(5);
    if (!clean && rng.chance(6)) al_code = rng.between(5, 7);
    c.al = al_e'(al_code);
    size = 1 << (al_code > 4 ? 0 : al_code);
    if (!clean && rng.chance(12)) c.first_cce = CCE_W'(rng.below(256));
    else if (!clean && rng.chance(8)) c.first_cce = CCE_W'(rng.below(span) | 1);
    else c.first_cce = CCE_W'((rng.below(span) / size) * size);
    return c;
  endfunction

  // shapes: normal, merge (shared candidates), dense (list full), budget, class, empty, none,
  // light, bank_end (a cell running past the end of the bank), pbch (pbch cells and
  // descriptors) and mixed (both modes)
  function void fill(umt_sched_rng rng, bit force_bank_end = 1'b0);
    int unsigned roll = rng.below(100);
    int unsigned span;
    int unsigned base;
    int unsigned limit;
    int unsigned miss_rate;
    int unsigned class_cell;
    int unsigned window;
    int unsigned end_cell;
    logic [A_W-1:0] palette[3];
    bit shared;
    bit clean;

    if (roll < 21) shape = "normal";
    else if (roll < 34) shape = "merge";
    else if (roll < 43) shape = "dense";
    else if (roll < 49) shape = "budget";
    else if (roll < 55) shape = "class";
    else if (roll < 59) shape = "empty";
    else if (roll < 62) shape = "none";
    else if (roll < 69) shape = "light";
    else if (roll < 74) shape = "bank_end";
    else if (roll < 89) shape = "pbch";
    else shape = "mixed";
    if (force_bank_end) shape = "bank_end";
    clean = shape inside {"dense", "merge"};
    shared = shape == "merge" || (shape == "normal" && rng.chance(50));
    for (int i = 0; i < 3; i++) palette[i] = A_W'(rng.between(1, 84));
    act_valid = shape != "empty";

    // cells and bank
    for (int cell_index = 0; cell_index < NUM_CELLS; cell_index++) begin
      coreset[cell_index] = coreset_t'(rng.next());
      base = rng.below(12);
      if (clean) base = rng.below(8);
      limit = 256 - 16 * base;
      coreset[cell_index].base16 = 4'(base);
      coreset[cell_index].num_cce = CCE_CNT_W'(rng.between(limit > 64 ? 16 : 1, limit > 64 ? 64 : limit));
      if (!clean && rng.chance(8)) coreset[cell_index].num_cce = '0;
      if (!clean && rng.chance(10)) coreset[cell_index].num_cce = CCE_CNT_W'(limit);
    end
    miss_rate = clean ? 0 : (rng.chance(70) ? 2 : 25);
    for (int cce = 0; cce < BANK_CCES; cce++) begin
      cce_valid[cce] = rng.below(100) >= miss_rate;
      cce_zero[cce] = rng.chance(4);
      cce_sat[cce] = rng.chance(4);
    end

    // rnti pool and sets
    for (int r = 0; r < NUM_RNTI; r++) begin
      rnti_pool[r].value = rnti_t'(rng.next());
      rnti_pool[r].valid = clean || rng.chance(80);
    end
    for (int s = 0; s < NUM_RNTI_SETS; s++) begin
      rnti_set[s] = NUM_RNTI'(rng.next());
      if (!clean && rng.chance(12)) rnti_set[s] = '0;
      if (clean && rnti_set[s] == 0) rnti_set[s] = 1;
    end

    // candidates
    span = 64;
    for (int i = 0; i < NUM_CAND; i++) cand[i] = pick_cand(rng, clean, span);
    if (clean) begin
      for (int i = 0; i < NUM_CAND; i++) cand[i].first_cce = CCE_W'(
          (rng.below(shape == "dense" ? 32 : 16) >> cand[i].al) << cand[i].al);
    end
    if (shape == "dense")
      for (int cell_index = 0; cell_index < NUM_CELLS; cell_index++) coreset[cell_index].num_cce = CCE_CNT_W'(32);

    // descriptors
    class_cell = rng.below(NUM_CELLS);
    for (int d = 0; d < NUM_DESC; d++) begin
      desc[d] = desc_t'({rng.next(), rng.next()});
      desc[d].valid = rng.chance(70);
      desc[d].cell_id = CELL_W'(rng.chance(90) ? rng.below(NUM_CELLS) : rng.below(8));
      desc[d].rnti_set = RNTI_SET_W'(rng.below(NUM_RNTI_SETS));
      desc[d].dci_size0 = pick_size(rng, clean);
      desc[d].dci_size1 = pick_size(rng, clean);
      desc[d].cinit = CINIT_W'(rng.below(4));
      desc[d].cand_first = CAND_W'(rng.below(NUM_CAND));
      if (rng.chance(5)) desc[d].cand_first = CAND_W'(rng.below(256));
      desc[d].cand_count = CAND_CNT_W'(rng.below(9));
      if (rng.chance(5)) desc[d].cand_count = CAND_CNT_W'(rng.below(512));

      case (shape)
        "dense": begin
          desc[d].valid = 1'b1;
          desc[d].two_sizes = 1'b1;
          desc[d].cell_id = CELL_W'(rng.below(NUM_CELLS));
          desc[d].cand_first = CAND_W'(rng.below(NUM_CAND - 8));
          desc[d].cand_count = CAND_CNT_W'(8);
          desc[d].dci_size0 = A_W'(20 * rng.between(1, 3));
          desc[d].dci_size1 = A_W'(20 * rng.between(1, 3));
          desc[d].cinit = CINIT_W'(rng.below(2));

          // the last quarter repeats descriptor 0 under other rnti sets, so its pairs hit
          // decodes after the list has filled
          if (d >= NUM_DESC * 3 / 4) begin
            desc[d] = desc[0];
            desc[d].rnti_set = RNTI_SET_W'(rng.below(NUM_RNTI_SETS));
          end
        end
        "budget": begin
          if (d < 3) begin
            desc[d].valid = 1'b1;
            desc[d].two_sizes = 1'b1;
            desc[d].cand_first = '0;
            desc[d].cand_count = CAND_CNT_W'(NUM_CAND - rng.below(4));
          end
        end
        "class": begin
          desc[d].valid = rng.chance(90);
          desc[d].cell_id = CELL_W'(class_cell);
          desc[d].cinit = CINIT_W'(rng.below(6));
          desc[d].dci_size0 = A_W'(rng.between(1, 6));
          desc[d].dci_size1 = A_W'(rng.between(7, 12));
          desc[d].cand_count = CAND_CNT_W'(rng.between(1, 4));
        end
        "merge": begin
          desc[d].valid = rng.chance(90);
          desc[d].cell_id = CELL_W'(rng.below(2));
          desc[d].cand_count = CAND_CNT_W'(rng.between(1, 8));
          desc[d].cinit = CINIT_W'(rng.below(2));
        end
        "none": desc[d].valid = 1'b0;
        "light": begin
          desc[d].valid = rng.chance(25);
          desc[d].cand_count = CAND_CNT_W'(rng.below(3));
        end
        default: ;
      endcase
    end
    // descriptors over one window of the candidate table, whose entries repeat a few
    // candidates, with sizes from a small palette, so that pairs meet across descriptors
    if (shared) begin
      window = rng.between(4, 24);
      for (int i = 0; i < NUM_CAND; i++) begin
        if (i >= int'(window) && rng.chance(60)) cand[i] = cand[rng.below(window)];
      end
      for (int d = 0; d < NUM_DESC; d++) begin
        desc[d].cand_first = CAND_W'(rng.below(window));
        desc[d].dci_size0 = palette[rng.below(3)];
        desc[d].dci_size1 = rng.chance(10) ? desc[d].dci_size0 : palette[rng.below(3)];
      end
    end
    // cells must not overlap, as the interface specification requires of firmware, so
    // each is placed after the one before and cut at the bank's end
    base = 0;
    for (int cell_index = 0; cell_index < NUM_CELLS; cell_index++) begin
      if (coreset[cell_index].num_cce == 0) continue;
      if (base > 15) begin
        coreset[cell_index].num_cce = '0;
        continue;
      end
      if (16 * base + int'(coreset[cell_index].num_cce) > 256)
        coreset[cell_index].num_cce = CCE_CNT_W'(256 - 16 * base);
      coreset[cell_index].base16 = 4'(base);
      base += (int'(coreset[cell_index].num_cce) + 15) / 16;
    end
    // the last configured cell moves to CCE 240 and runs past the bank's end, as the
    // interface specification allows, and half the descriptors name it
    if (shape == "bank_end") begin
      end_cell = 0;
      for (int cell_index = 0; cell_index < NUM_CELLS; cell_index++)
        if (coreset[cell_index].num_cce != 0) end_cell = cell_index;
      coreset[end_cell].base16 = 4'd15;
      coreset[end_cell].num_cce = CCE_CNT_W'(rng.between(17, 64));
      for (int d = 0; d < NUM_DESC; d++)
        if (rng.chance(50)) desc[d].cell_id = CELL_W'(end_cell);
    end
    if (shape == "class") begin
      for (int cell_index = 0; cell_index < NUM_CELLS; cell_index++) coreset[cell_index].num_cce = '0;
      coreset[class_cell].base16 = '0;
      coreset[class_cell].num_cce = CCE_CNT_W'(256);
      for (int r = 0; r < NUM_RNTI; r++) rnti_pool[r].valid = 1'b1;
      for (int s = 0; s < NUM_RNTI_SETS; s++) if (rnti_set[s] == 0) rnti_set[s] = 1;
    end
    fill_modes(rng);
  endfunction

  // pbch cells and descriptors, with V_MASK left random in pdcch descriptors
  function void fill_modes(umt_sched_rng rng);
    logic [CINIT_W-1:0] n_id[3];
    int unsigned window;
    int unsigned last_cell;
    int unsigned base;
    bit pbch_slot = shape inside {"pbch", "mixed"};
    bit full;

    for (int cell_index = 0; cell_index < NUM_CELLS; cell_index++)
      coreset[cell_index].pbch = pbch_slot ? rng.chance(shape == "pbch" ? 75 : 45) : rng.chance(3);
    for (int d = 0; d < NUM_DESC; d++) desc[d].pbch = pbch_slot ? 1'b0 : rng.chance(3);
    if (!pbch_slot) return;

    // every pbch cell five pbchs deep and every hypothesis asked, to fill the decode list
    full = shape == "pbch" && rng.chance(25);
    if (full) begin
      for (int cell_index = 0; cell_index < NUM_CELLS; cell_index++) begin
        coreset[cell_index].pbch = 1'b1;
        if (coreset[cell_index].num_cce == 0) coreset[cell_index].num_cce = CCE_CNT_W'(40);
      end
      cce_valid = '1;
    end

    n_id[0] = '0;
    n_id[1] = CINIT_W'(1007);
    n_id[2] = CINIT_W'(rng.below(1008));
    window = rng.between(2, 12);

    // pbch candidates name multiples of 8, with a few misaligned or past the cell
    for (int i = 0; i < NUM_CAND; i++) begin
      if (shape == "pbch" || rng.chance(40)) begin
        cand[i].first_cce = CCE_W'(8 * rng.below(full ? 5 : 4));
        if (rng.chance(6)) cand[i].first_cce = CCE_W'(rng.below(64));
        if (rng.chance(4)) cand[i].first_cce = CCE_W'(rng.below(256));
      end
    end
    for (int d = 0; d < NUM_DESC; d++) begin
      if (desc[d].cell_id < CELL_W'(NUM_CELLS)) desc[d].pbch = coreset[desc[d].cell_id].pbch;
      if (!full && rng.chance(shape == "pbch" ? 10 : 6)) desc[d].pbch = !desc[d].pbch;
      if (!desc[d].pbch) continue;
      desc[d].cinit = n_id[rng.below(3)];
      desc[d].v_mask = V_MASK_W'(rng.next());
      if (rng.chance(10)) desc[d].v_mask = '0;
      if (rng.chance(15)) desc[d].v_mask = '1;
      if (rng.chance(25)) desc[d].v_mask = V_MASK_W'(1) << rng.below(NUM_V);
      desc[d].cand_first = CAND_W'(rng.below(window));
      desc[d].cand_count = CAND_CNT_W'(rng.between(1, 4));
      if (rng.chance(5)) desc[d].cand_count = CAND_CNT_W'(rng.below(512));
      if (full) begin
        desc[d].valid = 1'b1;
        desc[d].v_mask = '1;
        desc[d].cinit = n_id[desc[d].cell_id % 3];
        desc[d].cand_first = CAND_W'(rng.below(NUM_CAND - 8));
        desc[d].cand_count = CAND_CNT_W'(8);
      end
    end

    // pbch cells mostly in whole pbchs, and at times the last cell past the end of the bank
    last_cell = 0;
    for (int cell_index = 0; cell_index < NUM_CELLS; cell_index++) begin
      if (!coreset[cell_index].pbch || coreset[cell_index].num_cce == 0) continue;
      if (full) coreset[cell_index].num_cce = CCE_CNT_W'(40);
      else if (rng.chance(70)) coreset[cell_index].num_cce = CCE_CNT_W'(8 * rng.between(1, 4));
      else if (rng.chance(30)) coreset[cell_index].num_cce = CCE_CNT_W'(7);
      last_cell = cell_index;
    end
    base = 0;
    for (int cell_index = 0; cell_index < NUM_CELLS; cell_index++) begin
      if (coreset[cell_index].num_cce == 0) continue;
      if (base > 15) begin
        coreset[cell_index].num_cce = '0;
        continue;
      end
      coreset[cell_index].base16 = 4'(base);
      base += (int'(coreset[cell_index].num_cce) + 15) / 16;
    end
    if (rng.chance(20)) begin
      coreset[last_cell].base16 = 4'(15);
      coreset[last_cell].num_cce = CCE_CNT_W'(8 * rng.between(3, 4));
      for (int cell_index = 0; cell_index < NUM_CELLS; cell_index++)
        if (cell_index != int'(last_cell) &&
            16 * int'(coreset[cell_index].base16) + int'(coreset[cell_index].num_cce) > 240)
          coreset[cell_index].num_cce = '0;
    end
  endfunction
endclass

typedef enum int {
  DEC_QUEUED,
  DEC_DISPATCHED,
  DEC_DONE,
  DEC_ABORT_SETUP,
  DEC_ABORT_DECODE
} umt_sched_dec_state_e;

// expectation for one started slot, computed from the specification
class umt_sched_slot;
  slot_t slot;
  int unsigned start_cycle;
  umt_sched_tables tables;
  bit late;

  int unsigned pairs;
  bit budget;
  rec_t skips[$];
  dec_entry_t decodes[$];
  logic [DESC_MASK_W-1:0] desc_mask[$];
  logic [NUM_RNTI-1:0][DESC_W-1:0] owner[$];
  logic [NUM_RNTI-1:0] multi[$];
  int unsigned merged;
  int unsigned merged_full;
  int unsigned past_bank_end;
  umt_sched_dec_state_e state[$];
  int engine[$];
  int order[$];
  int next_dispatch;
  int dispatched;
  int outstanding;
  int done_count;
  int parity;
  int unsigned last_report_cycle;

  bit deadline;
  int unsigned deadline_cycle;
  int unsigned overrun;

  bit expect_desc_invalid;
  bit expect_list_full;
  bit seen_desc_invalid;
  bit seen_list_full;
  bit seen_budget;

  bit built;
  rec_t records[$];
  int consumed;
  bit slot_end_shown;
  int unsigned slot_end_shown_cycle;

  bit class_budget;

  function new(slot_t number, int unsigned cycle, umt_sched_tables t, bit budget_check);
    slot = number;
    start_cycle = cycle;
    tables = t;
    class_budget = budget_check;
    parity = -1;
    enumerate();
  endfunction

  function void add_skip(int d, int i, int size_sel, logic [A_W-1:0] size, int v, skip_e reason);
    rec_skip_t r = '0;
    bit pbch = tables.desc[d].pbch;
    r.hdr.rec_type = REC_SKIP;
    r.hdr.slot = slot;
    r.cand.cell_id = tables.desc[d].cell_id;
    r.cand.al = pbch ? AL8 : tables.cand[i].al;
    r.cand.first_cce = tables.cand[i].first_cce;
    r.cand.dci_size = size;
    r.cand.desc = DESC_W'(d);
    r.size_sel = pbch ? 1'b0 : size_sel[0];
    r.cand_idx = CAND_W'(i);
    r.pbch = pbch;
    r.v = V_W'(v);
    r.reason = reason;
    skips.push_back(rec_t'(r));
    if (reason == SKIP_LIST_FULL) expect_list_full = 1'b1;
    else if (reason != SKIP_CCE_MISSING) expect_desc_invalid = 1'b1;
  endfunction

  function void enumerate();
    int unsigned class_count[8];
    logic [1+A_W+CINIT_W+V_W-1:0] class_key[8][8];
    desc_t dd;
    cand_t cc;
    coreset_t cs;
    logic [A_W-1:0] size;
    logic [NUM_RNTI-1:0] mask;
    logic [NUM_RNTI-1:0] pool_valid;
    al_e al;
    int unsigned last;
    int unsigned al_size;
    int unsigned first_global;
    int unsigned k;
    int unsigned v;
    int subs[$];
    bit pbch;
    bit cell_pbch;
    bit found;
    int hit;
    skip_e reason;
    dec_entry_t entry;

    for (int cell_index = 0; cell_index < 8; cell_index++) class_count[cell_index] = 0;
    for (int r = 0; r < NUM_RNTI; r++) pool_valid[r] = tables.rnti_pool[r].valid;
    pairs = 0;
    budget = 0;
    merged = 0;
    merged_full = 0;
    past_bank_end = 0;
    if (!tables.act_valid) return;

    for (int d = 0; d < NUM_DESC && !budget; d++) begin
      dd = tables.desc[d];
      if (!dd.valid) continue;
      pbch = dd.pbch;

      // a pdcch candidate gives one pair per size, a pbch candidate one per set bit of V_MASK
      subs.delete();
      if (pbch) begin
        for (int n = 0; n < NUM_V; n++) if (dd.v_mask[n]) subs.push_back(n);
      end else begin
        subs.push_back(0);
        if (dd.two_sizes) subs.push_back(1);
      end

      last = int'(dd.cand_first) + int'(dd.cand_count);
      if (last > NUM_CAND) last = NUM_CAND;
      for (int i = int'(dd.cand_first); i < int'(last) && !budget; i++) begin
        foreach (subs[sub]) begin
          if (pairs == 2 * NUM_CAND) begin
            budget = 1;
            break;
          end
          pairs++;
          cc = tables.cand[i];
          v = pbch ? subs[sub] : 0;
          size = pbch ? A_W'(PBCH_A) : subs[sub] == 0 ? dd.dci_size0 : dd.dci_size1;
          al = pbch ? AL8 : cc.al;
          mask = pbch ? '0 : tables.rnti_set[dd.rnti_set] & pool_valid;
          reason = SKIP_NONE;
          al_size = 1 << (int'(al) > 4 ? 0 : int'(al));
          cs = int'(dd.cell_id) < NUM_CELLS ? tables.coreset[dd.cell_id] : '0;
          cell_pbch = int'(dd.cell_id) < NUM_CELLS && cs.pbch;
          first_global = 16 * int'(cs.base16) + int'(cc.first_cce);
          k = (size > 12 ? int'(size) : 12) + CRC_W;

          if (pbch != cell_pbch) reason = SKIP_CELL_MODE;
          else if (int'(al) > 4) reason = SKIP_AL_INVALID;
          else if (int'(dd.cell_id) >= NUM_CELLS || cs.num_cce == 0
                   || int'(cc.first_cce) + al_size > int'(cs.num_cce))
            reason = SKIP_CCE_RANGE;
          else if (first_global + al_size > BANK_CCES) begin
            reason = SKIP_CCE_RANGE;
            past_bank_end++;
          end
          else if (int'(cc.first_cce) % al_size != 0) reason = SKIP_ALIGN;
          else if (!pbch && (size == 0 || size > MAX_A)) reason = SKIP_A_RANGE;
          else if (!pbch && k > LLRS_PER_CCE * al_size) reason = SKIP_K_GT_E;
          else if (!pbch && mask == 0) reason = SKIP_EMPTY_SET;
          else begin
            for (int c = 0; c < al_size; c++)
              if (!tables.cce_valid[first_global+c]) reason = SKIP_CCE_MISSING;
          end

          if (reason == SKIP_NONE && class_budget) begin
            found = 0;
            for (int n = 0; n < class_count[dd.cell_id]; n++)
              if (class_key[dd.cell_id][n] == {pbch, size, dd.cinit, V_W'(v)}) found = 1;
            if (!found) begin
              if (class_count[dd.cell_id] == 8) reason = SKIP_CLASS_BUDGET;
              else begin
                class_key[dd.cell_id][class_count[dd.cell_id]] = {pbch, size, dd.cinit, V_W'(v)};
                class_count[dd.cell_id]++;
              end
            end
          end
          // a pair that hits an earlier decode adds none, so only a miss finds the list full
          hit = -1;
          if (reason == SKIP_NONE) begin
            for (int n = 0; n < decodes.size(); n++) begin
              if (decodes[n].pbch == pbch && decodes[n].cell_id == dd.cell_id &&
                  decodes[n].first_cce == cc.first_cce && decodes[n].al == al &&
                  decodes[n].dci_size == size && decodes[n].cinit == dd.cinit &&
                  decodes[n].v == V_W'(v))
                hit = n;
            end
            if (hit < 0 && decodes.size() == NUM_DECODES) reason = SKIP_LIST_FULL;
          end

          if (reason != SKIP_NONE) begin
            add_skip(d, i, subs[sub], size, v, reason);
            continue;
          end

          if (hit >= 0) begin
            merged++;
            if (decodes.size() == NUM_DECODES) merged_full++;
            desc_mask[hit][d] = 1'b1;
            for (int r = 0; r < NUM_RNTI; r++) begin
              if (!mask[r]) continue;
              if (!decodes[hit].rnti_mask[r]) owner[hit][r] = DESC_W'(d);
              else if (owner[hit][r] != DESC_W'(d)) multi[hit][r] = 1'b1;
            end
            decodes[hit].rnti_mask |= mask;
            continue;
          end

          entry = '0;
          entry.cell_id = dd.cell_id;
          entry.first_cce = cc.first_cce;
          entry.global_cce = CCE_W'(first_global);
          entry.al = al;
          entry.dci_size = size;
          entry.cinit = dd.cinit;
          entry.pbch = pbch;
          entry.v = V_W'(v);
          entry.desc = DESC_W'(d);
          entry.rnti_mask = mask;
          for (int c = 0; c < al_size; c++) begin
            if (tables.cce_zero[first_global+c]) entry.cce_zero_any = 1'b1;
            if (tables.cce_sat[first_global+c]) entry.cce_sat_any = 1'b1;
          end
          decodes.push_back(entry);
          desc_mask.push_back(DESC_MASK_W'(1) << d);
          owner.push_back({NUM_RNTI{DESC_W'(d)}});
          multi.push_back('0);
          state.push_back(DEC_QUEUED);
          engine.push_back(-1);
        end
      end
    end

    // dispatch order: highest aggregation level first, then the pbch decodes
    for (int level = 4; level >= 0; level--)
      for (int n = 0; n < decodes.size(); n++)
        if (!decodes[n].pbch && int'(decodes[n].al) == level) order.push_back(n);
    for (int n = 0; n < decodes.size(); n++) if (decodes[n].pbch) order.push_back(n);
  endfunction

  function bit all_done();
    return done_count == decodes.size();
  endfunction

  // closing records may be queued from the cycle after this condition first holds
  function bit closable(int unsigned cycle);
    if (cycle <= start_cycle + pairs + 1) return 0;
    if (outstanding != 0) return 0;
    if (!deadline && !all_done()) return 0;
    if (last_report_cycle >= cycle && (dispatched != 0)) return 0;
    return 1;
  endfunction

  function void build();
    rec_abort_t r;
    records = skips;
    if (!deadline) return;
    for (int n = 0; n < decodes.size(); n++) begin
      if (state[n] == DEC_DONE) continue;
      r = '0;
      r.hdr.rec_type = REC_ABORT;
      r.hdr.slot = slot;
      r.cand.cell_id = decodes[n].cell_id;
      r.cand.al = decodes[n].al;
      r.cand.first_cce = decodes[n].first_cce;
      r.cand.dci_size = decodes[n].dci_size;
      r.cand.desc = decodes[n].desc;
      r.stage = state[n] == DEC_ABORT_SETUP ? ABORT_SETUP :
                state[n] == DEC_ABORT_DECODE ? ABORT_DECODE : ABORT_QUEUED;
      r.rnti_mask = decodes[n].rnti_mask;
      r.desc_mask = desc_mask[n];
      r.pbch = decodes[n].pbch;
      r.v = decodes[n].v;
      records.push_back(rec_t'(r));
    end
  endfunction

  function rec_t slot_end();
    rec_slot_end_t r = '0;
    int unsigned aborts = records.size() - skips.size();
    r.hdr.rec_type = REC_SLOT_END;
    r.hdr.slot = slot;
    r.decodes = 10'(decodes.size());
    r.skips = 10'(skips.size());
    r.aborts = 10'(aborts);
    r.pairs = 10'(pairs);
    r.merged = 10'(merged);
    r.overrun = overrun > 255 ? 8'd255 : 8'(overrun);
    r.flags[SE_NO_TABLES] = !tables.act_valid;
    r.flags[SE_LATE_COMMIT] = late;
    r.flags[SE_ENUM_BUDGET] = budget;
    r.flags[SE_DEADLINE] = aborts != 0;
    return rec_t'(r);
  endfunction
endclass

// behavioural engine: setup, decode and verdict stages with random latency
class umt_sched_engine;
  int id;
  umt_sched_rng rng;
  bit busy[3];
  job_t job[3];
  umt_sched_slot ctx[3];
  int unsigned left[3];
  int unsigned stall;
  bit ready;
  logic [2:0] rep_valid;
  report_t rep[3];
  umt_sched_slot rep_ctx[3];
  int rep_dec[3];
  int dec[3];
  int unsigned speed;
  int unsigned idle_rate;

  function new(int index, umt_sched_rng generator);
    id = index;
    rng = generator;
    clear();
  endfunction

  function void clear();
    for (int s = 0; s < 3; s++) begin
      busy[s] = 0;
      ctx[s] = null;
      rep_ctx[s] = null;
    end
    rep_valid = '0;
    ready = 0;
    stall = 0;
    speed = 1;
    idle_rate = 10;
  endfunction

  function int unsigned latency(int stage);
    if (speed == 0) return rng.between(1, 4);
    case (stage)
      0: return rng.chance(20) ? rng.between(1, 3) : rng.between(8, 120);
      1: return rng.chance(20) ? rng.between(1, 3) : rng.between(20, 260);
      default: begin
        if (speed == 2 && rng.chance(4)) return rng.between(800, 4000);
        return rng.chance(30) ? rng.between(1, 2) : rng.between(3, 40);
      end
    endcase
  endfunction

  function bit idle();
    return !busy[0] && !busy[1] && !busy[2];
  endfunction

  function void report(int lane, int stage, bit aborted, abort_stage_e where);
    rep_valid[lane] = 1'b1;
    rep[lane].aborted = aborted;
    rep[lane].stage = where;
    rep[lane].slot_parity = job[stage].slot_parity;
    rep[lane].dec_idx = job[stage].dec_idx;
    rep_ctx[lane] = ctx[stage];
    rep_dec[lane] = dec[stage];
    busy[stage] = 0;
    ctx[stage] = null;
  endfunction

  // advance by one cycle, given what happened in the cycle just observed
  function void step(bit accepted, job_t offered, umt_sched_slot owner, int index, bit abort);
    rep_valid = '0;
    for (int lane = 0; lane < 3; lane++) begin
      rep[lane] = report_t'(rng.next());
      rep_ctx[lane] = null;
    end

    if (accepted) begin
      busy[0] = 1;
      job[0] = offered;
      ctx[0] = owner;
      dec[0] = index;
      left[0] = latency(0);
    end

    if (busy[2]) begin
      if (left[2] > 0) left[2]--;
      if (left[2] == 0) report(0, 2, 1'b0, ABORT_QUEUED);
    end

    if (abort) begin
      if (busy[0]) report(1, 0, 1'b1, ABORT_SETUP);
      if (busy[1]) report(2, 1, 1'b1, ABORT_DECODE);
      stall = rng.below(5);
    end else begin
      if (busy[1]) begin
        if (left[1] > 0) left[1]--;
        if (left[1] == 0 && !busy[2]) begin
          busy[2] = 1;
          job[2] = job[1];
          ctx[2] = ctx[1];
          dec[2] = dec[1];
          left[2] = latency(2);
          busy[1] = 0;
          ctx[1] = null;
        end
      end
      if (busy[0] && !accepted) begin
        if (left[0] > 0) left[0]--;
        if (left[0] == 0 && !busy[1]) begin
          busy[1] = 1;
          job[1] = job[0];
          ctx[1] = ctx[0];
          dec[1] = dec[0];
          left[1] = latency(1);
          busy[0] = 0;
          ctx[0] = null;
        end
      end
    end

    if (stall > 0) stall--;
    ready = !busy[0] && stall == 0 && !rng.chance(idle_rate);
  endfunction
endclass
