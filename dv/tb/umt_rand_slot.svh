`ifndef UMT_RAND_SLOT_SVH
`define UMT_RAND_SLOT_SVH

// CORESET of one cell, TS 38.211 clause 7.3.2.2 as the interface specification restricts it
class umt_rand_coreset;
  rand int unsigned num_cce;
  rand int unsigned duration;
  rand bit interleaved;
  rand int unsigned bundle_size;
  rand int unsigned il_size;
  rand int unsigned shift_index;
  int unsigned min_cce = 1;
  int unsigned max_cce = 48;

  constraint shape_c {
    duration inside {[1 : 3]};
    num_cce inside {[min_cce : max_cce]};
    shift_index inside {[0 : 274]};
    il_size inside {2, 3, 6};
    interleaved dist {1'b0 := 2, 1'b1 := 3};
    !interleaved -> bundle_size == 6;
    interleaved && duration == 1 -> bundle_size inside {2, 6};
    interleaved && duration == 2 -> bundle_size inside {2, 6};
    interleaved && duration == 3 -> bundle_size inside {3, 6};
  }

  // whole RB groups of six over the symbols, so NUM_CCE is a multiple of the duration
  constraint rb_groups_c {
    duration == 2 -> num_cce % 2 == 0;
    duration == 3 -> num_cce % 3 == 0;
  }

  // L R divides the REG count, written out per bundle size to keep the solver linear
  constraint interleaver_c {
    interleaved && bundle_size == 6 && il_size == 2 -> num_cce % 2 == 0;
    interleaved && bundle_size == 6 && il_size == 3 -> num_cce % 3 == 0;
    interleaved && bundle_size == 6 && il_size == 6 -> num_cce % 6 == 0;
    interleaved && bundle_size == 2 && il_size != 3 -> num_cce % 2 == 0;
    interleaved && bundle_size == 3 && il_size != 2 -> num_cce % 3 == 0;
  }

  function umt_pkg::coreset_t value(int unsigned base16);
    umt_pkg::coreset_t cs;
    cs = '0;
    cs.base16 = 4'(base16);
    cs.num_cce = umt_pkg::CCE_CNT_W'(num_cce);
    cs.duration = 2'(duration);
    cs.interleaved = interleaved;
    cs.bundle_size = 3'(bundle_size);
    cs.il_size = interleaved ? 3'(il_size) : 3'd2;
    cs.shift_index = interleaved ? 9'(shift_index) : 9'd0;
    return cs;
  endfunction
endclass

// noise level of one cell and the special CCEs in it
class umt_rand_channel;
  rand int esn0_tenths;
  rand int unsigned special_percent;
  rand bit partial;

  // Es/N0 of 12 dB or more decodes every code of the specification
  localparam int CLEAN_TENTHS = 120;

  constraint level_c {
    esn0_tenths dist {
      [120 : 200] :/ 45,
      [20 : 119] :/ 35,
      [-40 : 19] :/ 20
    };
    special_percent dist {
      0 :/ 50,
      [1 : 30] :/ 50
    };
    partial dist {
      1'b0 := 9,
      1'b1 := 1
    };
  }

  function real esn0_db();
    return real'(esn0_tenths) / 10.0;
  endfunction

  function bit clean();
    return esn0_tenths >= CLEAN_TENTHS;
  endfunction
endclass

// one search-space set; candidate positions are drawn after the solver
class umt_rand_search_space;
  rand bit own_scrambling;
  rand bit two_sizes;
  rand bit share_cands;
  rand bit align_size;
  rand int unsigned size0;
  rand int unsigned size1;
  rand int unsigned cands_al1;
  rand int unsigned cands_al2;
  rand int unsigned cands_al4;
  rand int unsigned cands_al8;
  rand int unsigned cands_al16;
  rand int unsigned set_members;
  rand bit empty_set;
  int unsigned num_cce;
  int unsigned max_cands = 8;

  constraint sizes_c {
    size0 dist {
      [1 : 12] :/ 15,
      [13 : 70] :/ 45,
      [71 : 140] :/ 40
    };
    size1 dist {
      [1 : 12] :/ 15,
      [13 : 70] :/ 45,
      [71 : 140] :/ 40
    };
    two_sizes -> size1 != size0;
  }

  constraint cands_c {
    cands_al1 inside {[0 : 3]};
    cands_al2 inside {[0 : 3]};
    cands_al4 inside {[0 : 2]};
    cands_al8 inside {[0 : 2]};
    cands_al16 inside {[0 : 1]};
    num_cce < 2 -> cands_al2 == 0;
    num_cce < 4 -> cands_al4 == 0;
    num_cce < 8 -> cands_al8 == 0;
    num_cce < 16 -> cands_al16 == 0;
    cands_al1 + cands_al2 + cands_al4 + cands_al8 + cands_al16 inside {[1 : max_cands]};
  }

  constraint set_c {
    set_members inside {[1 : 6]};
    empty_set dist {
      1'b0 := 19,
      1'b1 := 1
    };
  }

  function int unsigned cands_at(int unsigned al);
    case (al)
      0: return cands_al1;
      1: return cands_al2;
      2: return cands_al4;
      3: return cands_al8;
      default: return cands_al16;
    endcase
  endfunction
endclass

// output backpressure and firmware pace, redrawn per slot
class umt_rand_traffic;
  rand int unsigned aw_ready_percent;
  rand int unsigned w_ready_percent;
  rand int unsigned max_resp_delay;
  rand int unsigned fw_max_delay;
  rand int unsigned fw_max_batch;

  // firmware keeps up with a slot's records on average, so no slot overruns
  constraint pace_c {
    aw_ready_percent dist {
      100 :/ 30,
      [10 : 99] :/ 70
    };
    w_ready_percent dist {
      100 :/ 30,
      [10 : 99] :/ 70
    };
    max_resp_delay inside {[0 : 40]};
    fw_max_delay inside {[60 : 2000]};
    fw_max_batch inside {[4 : 64]};
  }

  function void apply(umt_env env);
    env.mem.aw_ready_percent = aw_ready_percent;
    env.mem.w_ready_percent = w_ready_percent;
    env.mem.max_resp_delay = max_resp_delay;
    env.fw_min_delay = 20;
    env.fw_max_delay = fw_max_delay;
    env.fw_max_batch = fw_max_batch;
  endfunction

  function string convert2string();
    return $sformatf("aw ready %0d%%, w ready %0d%%, response delay 0 to %0d, firmware delay up to %0d, batch %0d",
                     aw_ready_percent, w_ready_percent, max_resp_delay, fw_max_delay,
                     fw_max_batch);
  endfunction
endclass

// a random slot: CORESETs, search-space sets, RNTI pool and sets, coded DCIs and noise
class umt_rand_slot_builder;
  rand int unsigned num_cells;
  rand int unsigned max_desc_per_cell;
  rand int unsigned tx_percent;
  rand int unsigned invalid_rntis;
  rand bit css_present;

  int unsigned max_cells = umt_pkg::NUM_CELLS;
  int unsigned max_cce_per_cell = (umt_pkg::NUM_CELLS == 8) ? 48 : 96;

  // pairs per slot, kept below what the engines finish before the deadline
  int unsigned max_pairs = (umt_pkg::NUM_ENGINES == 4) ? 120 : 36;

  // PBCH cells in percent of the cells drawn, and random V_MASK bits on PDCCH descriptors;
  // both are off unless a test asks for them
  int unsigned pbch_percent = 0;
  bit pdcch_v_mask = 1'b0;

  // a PDCCH candidate shared by two descriptors of one cell, so that the slot merges at
  // least one pair, off unless a test asks for it
  bit shared_pdcch = 1'b0;

  // a PBCH cell on a clean channel, fully streamed, that carries at least one PBCH that a
  // descriptor asks for, off unless a test asks for it
  bit clean_pbch = 1'b0;

  int unsigned slots_built;
  int unsigned pairs;
  int unsigned must_decode;
  int unsigned pbch_must_decode;
  int unsigned pbch_empty_sets;
  string error;

  local umt_rand_coreset coreset_gen;
  local umt_rand_channel channel_gen;
  local umt_rand_search_space space_gen;

  constraint slot_c {
    num_cells inside {[1 : max_cells]};
    max_desc_per_cell inside {[1 : 4]};
    tx_percent inside {[20 : 90]};
    invalid_rntis inside {[0 : 3]};
    css_present dist {
      1'b1 := 4,
      1'b0 := 1
    };
  }

  function new();
    coreset_gen = new();
    channel_gen = new();
    space_gen = new();
  endfunction

  local function void random_pool(umt_slot_txn txn);
    logic [15:0] used[$];
    foreach (txn.pool[r]) begin
      logic [15:0] value;
      do value = 16'($urandom_range(16'hFFEF, 1)); while (value inside {used});
      used.push_back(value);
      txn.pool[r].value = value;
      txn.pool[r].valid = 1'b1;
    end
    repeat (invalid_rntis) txn.pool[$urandom_range(umt_pkg::NUM_RNTI - 1, 0)].valid = 1'b0;
  endfunction

  local function logic [umt_pkg::NUM_RNTI-1:0] effective_mask(umt_slot_txn txn,
                                                              int unsigned set_index);
    logic [umt_pkg::NUM_RNTI-1:0] mask;
    foreach (txn.pool[r]) mask[r] = txn.rnti_set[set_index][r] && txn.pool[r].valid;
    return mask;
  endfunction

  // AL-aligned first CCEs of one level, some taken from a shared list, none repeated
  local function void draw_positions(int unsigned num_cce, int unsigned al, int unsigned count,
                                     int unsigned shared[$], ref int unsigned chosen[$]);
    int unsigned free[$];
    int unsigned step = 1 << al;
    chosen.delete();
    shared.shuffle();
    foreach (shared[i]) begin
      if (chosen.size() >= count) break;
      if ($urandom_range(1, 0) != 0) chosen.push_back(shared[i]);
    end
    for (int unsigned cce = 0; cce + step <= num_cce; cce += step)
      if (!(cce inside {chosen})) free.push_back(cce);
    free.shuffle();
    foreach (free[i]) begin
      if (chosen.size() >= count) break;
      chosen.push_back(free[i]);
    end
  endfunction

  // one cell's CCE-ordered stream
  local function void render_cell(umt_slot_txn txn, int unsigned cell_id, int unsigned cces_sent,
                                  real n0, int unsigned special_percent,
                                  ref bit special[int unsigned]);
    byte values[$];
    umt_pkg::coreset_t cs = txn.coreset[cell_id];
    for (int unsigned i = 0; i < cces_sent * umt_pkg::LLRS_PER_CCE; i++)
      values.push_back(umt_encoder::channel_llr(0, n0));

    foreach (txn.pbch_tx[t]) begin
      if (txn.pbch_tx[t].cell_id != cell_id) continue;
      if (txn.pbch_tx[t].first_cce + umt_pkg::PBCH_CCES > cces_sent) continue;
      umt_encoder::place_pbch(txn.pbch_tx[t], n0, values);
    end

    foreach (txn.tx[t]) begin
      umt_dci_tx tx = txn.tx[t];
      bit bits[$];
      int unsigned slots[$];
      if (tx.cell_id != cell_id) continue;
      umt_encoder::encode(tx.payload, tx.rnti, tx.al, tx.cinit, bits);
      umt_encoder::candidate_slots(cs, tx.first_cce, tx.al, slots);
      foreach (bits[i]) begin
        int unsigned index = slots[i/umt_pkg::LLRS_PER_REG] * umt_pkg::LLRS_PER_REG +
            i % umt_pkg::LLRS_PER_REG;
        if (index < values.size()) values[index] = umt_encoder::channel_llr(bits[i] ? -1 : 1, n0);
      end
    end

    // all-zero and saturated CCEs
    for (int unsigned cce = 0; cce < cces_sent; cce++) begin
      int unsigned kind;
      if ($urandom_range(99, 0) >= special_percent) continue;
      kind = $urandom_range(4, 1);
      special[cce] = 1'b1;
      for (int unsigned i = cce * umt_pkg::LLRS_PER_CCE; i < (cce + 1) * umt_pkg::LLRS_PER_CCE; i++) begin
        case (kind)
          1: values[i] = 0;
          2: values[i] = ($urandom_range(2, 0) == 0) ? -8'sd128 :
                         (($urandom_range(1, 0) != 0) ? 8'sd127 : -8'sd127);
          3: values[i] = 8'sd127;
          default: values[i] = -8'sd127;
        endcase
      end
    end
    txn.set_cell_llrs(cell_id, values);
  endfunction

  // PBCH descriptors of one cell, all with the cell's N_ID, candidates on the PBCH
  // positions and now and then one off them; RNTI_SET, sizes and AL are drawn although the
  // block ignores them, and PBCHs are sent on some positions with a hypothesis that a
  // descriptor asks for
  local function void pbch_descriptors(umt_slot_txn txn, int unsigned c, logic [30:0] n_id,
                                       ref int unsigned next_desc, ref int unsigned next_cand,
                                       ref int unsigned next_set, input bit sure = 1'b0);
    int unsigned positions = int'(txn.coreset[c].num_cce) / umt_pkg::PBCH_CCES;
    logic [umt_pkg::V_MASK_W-1:0] asked[int unsigned];
    bit sent = 1'b0;
    for (int unsigned s = 0; s < max_desc_per_cell && next_desc < umt_pkg::NUM_DESC; s++) begin
      umt_pkg::desc_t desc = '0;
      int unsigned count = $urandom_range(positions + 1, 1);
      int unsigned per_cand;
      desc.valid = 1'b1;
      desc.pbch = 1'b1;
      desc.cell_id = umt_pkg::CELL_W'(c);
      desc.cinit = n_id;
      desc.v_mask = ($urandom_range(19, 0) == 0) ? '0 : umt_pkg::V_MASK_W'($urandom_range(255, 1));
      desc.rnti_set = umt_pkg::RNTI_SET_W'($urandom_range(umt_pkg::NUM_RNTI_SETS - 1, 0));
      desc.two_sizes = 1'($urandom);
      desc.dci_size0 = umt_pkg::A_W'($urandom);
      desc.dci_size1 = umt_pkg::A_W'($urandom);
      if (sure && s == 0 && desc.v_mask == 0) desc.v_mask = umt_pkg::V_MASK_W'($urandom_range(255, 1));

      // a set that exists on no pool entry, which a PDCCH descriptor would skip
      if (next_set < umt_pkg::NUM_RNTI_SETS && $urandom_range(2, 0) == 0) begin
        desc.rnti_set = umt_pkg::RNTI_SET_W'(next_set++);
        txn.rnti_set[desc.rnti_set] = '0;
        pbch_empty_sets++;
      end
      per_cand = $countones(desc.v_mask);
      desc.cand_first = umt_pkg::CAND_W'(next_cand);
      for (int unsigned k = 0; k < count; k++) begin
        int unsigned position = $urandom_range(positions - 1, 0);
        if (next_cand >= umt_pkg::NUM_CAND || pairs + per_cand > max_pairs) break;
        txn.cand[next_cand].first_cce = umt_pkg::CCE_W'(umt_pkg::PBCH_CCES * position);
        if ($urandom_range(9, 0) == 0 && !(sure && s == 0 && k == 0))
          txn.cand[next_cand].first_cce = umt_pkg::CCE_W'($urandom_range(int'(txn.coreset[c].num_cce) + 8, 0));
        txn.cand[next_cand].al = umt_pkg::al_e'($urandom_range(7, 0));
        if (txn.cand[next_cand].first_cce % umt_pkg::PBCH_CCES == 0) begin
          int unsigned at = txn.cand[next_cand].first_cce / umt_pkg::PBCH_CCES;
          if (!asked.exists(at)) asked[at] = '0;
          asked[at] |= desc.v_mask;
        end
        next_cand++;
        desc.cand_count++;
        pairs += per_cand;
      end
      if (desc.cand_count == 0) continue;
      txn.desc[next_desc++] = desc;
    end

    foreach (asked[position]) begin
      int unsigned hypotheses[$];
      umt_pbch_tx tx;
      if (position >= positions || asked[position] == 0 ||
          ($urandom_range(99, 0) >= tx_percent && !(sure && !sent)))
        continue;
      sent = 1'b1;
      for (int unsigned v = 0; v < umt_pkg::NUM_V; v++) if (asked[position][v]) hypotheses.push_back(v);
      tx = new();
      tx.cell_id = c;
      tx.first_cce = umt_pkg::PBCH_CCES * position;
      tx.n_id = n_id;
      tx.v = hypotheses[$urandom_range(hypotheses.size() - 1, 0)];
      repeat (umt_pkg::PBCH_A) tx.payload.push_back(1'($urandom));
      txn.pbch_tx.push_back(tx);
    end
  endfunction

  // a fresh RNTI set of one to six valid pool entries
  local function int unsigned valid_set(umt_slot_txn txn, ref int unsigned next_set);
    int unsigned valid[$];
    int unsigned set_index = next_set++;
    foreach (txn.pool[r]) if (txn.pool[r].valid) valid.push_back(r);
    repeat ($urandom_range(6, 1)) txn.rnti_set[set_index][valid[$urandom_range(valid.size() - 1, 0)]] = 1'b1;
    return set_index;
  endfunction

  // Two descriptors of one PDCCH cell that both hold a candidate on streamed CCEs, with one
  // size that fits it, one c_init and RNTI sets with valid members. Every check passes for
  // both pairs, so the second merges into the first. Each descriptor has up to two more
  // random candidates of that size. With V_MASK bits asked for, both carry some.
  local function void shared_descriptors(umt_slot_txn txn, int unsigned c, ref int unsigned next_desc,
                                         ref int unsigned next_cand, ref int unsigned next_set);
    int unsigned num_cce = txn.coreset[c].num_cce;
    int unsigned most = (num_cce < 3) ? num_cce : 3;
    logic [30:0] cinit = 31'($urandom_range(1007, 0));
    int unsigned al;
    int unsigned first;
    int unsigned size;
    umt_scl_model::code_t code;
    do al = $urandom_range(4, 0); while ((1 << al) > txn.cces_sent[c]);
    first = $urandom_range(txn.cces_sent[c] / (1 << al) - 1, 0) << al;
    do begin
      size = $urandom_range(umt_pkg::MAX_A, umt_pkg::MIN_A);
      code = umt_scl_model::code_params(size, umt_pkg::al_e'(al));
    end while (code.k > code.e);

    repeat (2) begin
      umt_pkg::desc_t desc = '0;
      int unsigned count = $urandom_range(most, 1);
      int unsigned shared_at = $urandom_range(count - 1, 0);
      int unsigned taken[$];
      desc.valid = 1'b1;
      desc.cell_id = umt_pkg::CELL_W'(c);
      desc.rnti_set = umt_pkg::RNTI_SET_W'(valid_set(txn, next_set));
      if (pdcch_v_mask) desc.v_mask = umt_pkg::V_MASK_W'($urandom_range(255, 1));
      desc.dci_size0 = umt_pkg::A_W'(size);
      desc.cinit = cinit;
      desc.cand_first = umt_pkg::CAND_W'(next_cand);
      desc.cand_count = umt_pkg::CAND_CNT_W'(count);
      taken.push_back(first);
      for (int unsigned k = 0; k < count; k++) begin
        int unsigned level = al;
        int unsigned position = first;
        if (k != shared_at) begin
          do begin
            do level = $urandom_range(4, 0); while ((1 << level) > num_cce);
            position = $urandom_range(num_cce / (1 << level) - 1, 0) << level;
          end while (position inside {taken});
          taken.push_back(position);
        end
        txn.cand[next_cand].first_cce = umt_pkg::CCE_W'(position);
        txn.cand[next_cand].al = umt_pkg::al_e'(level);
        next_cand++;
        pairs++;
      end
      txn.desc[next_desc++] = desc;
    end
  endfunction

  function umt_slot_txn build();
    umt_slot_txn txn = new();
    umt_rand_channel channels[umt_pkg::NUM_CELLS];
    int unsigned cells[$];
    int unsigned base16;
    int unsigned next_desc;
    int unsigned next_cand;
    int unsigned next_set;
    int unsigned desc_order[$];
    int unsigned shared_cells[$];
    int unsigned shared_cell;
    int unsigned pbch_cells[$];
    int unsigned clean_cell;
    bit used[int unsigned][int unsigned];

    error = "";
    pairs = 0;
    must_decode = 0;
    pbch_must_decode = 0;
    if (!this.randomize()) begin
      error = "slot constraints failed";
      return txn;
    end
    txn.name = $sformatf("random_%0d", slots_built++);
    random_pool(txn);

    // coresets at bases kept apart, drawn again while a shared candidate has no PDCCH cell
    // with a streamed CCE or a clean PBCH has no PBCH cell
    do begin
      foreach (txn.coreset[c]) begin
        txn.coreset[c] = '0;
        txn.cces_sent[c] = 0;
      end
      cells.delete();
      base16 = $urandom_range(1, 0);
      for (int unsigned c = 0; c < num_cells; c++) begin
        int unsigned room = umt_pkg::BANK_CCES - 16 * base16;
        if (room > max_cce_per_cell) room = max_cce_per_cell;
        if (16 * base16 >= umt_pkg::BANK_CCES || room < 6) break;
        coreset_gen.max_cce = room;
        coreset_gen.min_cce = (room >= 12) ? 6 : 1;
        if (!coreset_gen.randomize()) begin
          error = "coreset constraints failed";
          return txn;
        end
        txn.coreset[c] = coreset_gen.value(base16);

        // a PBCH cell holds one to four PBCHs of eight CCEs; its mapping fields are ignored
        if ($urandom_range(99, 0) < pbch_percent && room >= umt_pkg::PBCH_CCES) begin
          int unsigned most = room / umt_pkg::PBCH_CCES;
          txn.coreset[c].pbch = 1'b1;
          txn.coreset[c].num_cce = umt_pkg::CCE_CNT_W'(umt_pkg::PBCH_CCES *
                                                       $urandom_range((most < 4) ? most : 4, 1));
          coreset_gen.num_cce = txn.coreset[c].num_cce;
        end
        channels[c] = new();
        if (!channels[c].randomize()) begin
          error = "channel constraints failed";
          return txn;
        end
        txn.cces_sent[c] = coreset_gen.num_cce;
        if (channels[c].partial) txn.cces_sent[c] = $urandom_range(coreset_gen.num_cce - 1, 0);
        cells.push_back(c);
        base16 += (coreset_gen.num_cce + 15) / 16 + $urandom_range(1, 0);
      end
      shared_cells.delete();
      pbch_cells.delete();
      foreach (cells[i]) begin
        if (txn.coreset[cells[i]].pbch) pbch_cells.push_back(cells[i]);
        else if (txn.cces_sent[cells[i]] != 0) shared_cells.push_back(cells[i]);
      end
    end while ((shared_pdcch && shared_cells.size() == 0) || (clean_pbch && pbch_cells.size() == 0));

    // search-space sets per cell: a common set and UE-specific sets, which may reuse the
    // common set's c_init and candidates
    next_desc = 0;
    next_cand = 0;
    next_set = 0;
    if (shared_pdcch) begin
      shared_cell = shared_cells[$urandom_range(shared_cells.size() - 1, 0)];
      shared_descriptors(txn, shared_cell, next_desc, next_cand, next_set);
    end

    // the clean PBCH cell gets its descriptors first, so the pair budget cannot run out
    if (clean_pbch) begin
      clean_cell = pbch_cells[$urandom_range(pbch_cells.size() - 1, 0)];
      channels[clean_cell].esn0_tenths = $urandom_range(200, umt_rand_channel::CLEAN_TENTHS);
      channels[clean_cell].special_percent = 0;
      channels[clean_cell].partial = 1'b0;
      txn.cces_sent[clean_cell] = txn.coreset[clean_cell].num_cce;
      pbch_descriptors(txn, clean_cell, 31'($urandom_range(1007, 0)), next_desc, next_cand, next_set,
                       1'b1);
    end
    foreach (cells[i]) begin
      int unsigned c = cells[i];
      int unsigned num_cce = txn.coreset[c].num_cce;
      logic [30:0] cell_cinit = 31'($urandom_range(1007, 0));
      int unsigned css_cands[5][$];
      int unsigned css_size = 0;
      int unsigned sets = max_desc_per_cell;
      if (txn.coreset[c].pbch) begin
        if (!(clean_pbch && c == clean_cell)) pbch_descriptors(txn, c, cell_cinit, next_desc, next_cand, next_set);
        continue;
      end

      // the shared pair takes one class of the cell, so three sets of two sizes keep it
      // within eight
      if (shared_pdcch && c == shared_cell && sets > 3) sets = 3;
      for (int unsigned s = 0; s < sets; s++) begin
        bit common = css_present && s == 0;
        umt_pkg::desc_t desc;
        int unsigned count = 0;
        int unsigned set_index;
        if (next_desc >= umt_pkg::NUM_DESC) break;
        space_gen.num_cce = num_cce;
        space_gen.max_cands = (umt_pkg::NUM_CAND - next_cand < 8) ? umt_pkg::NUM_CAND - next_cand : 8;
        if (space_gen.max_cands == 0) break;
        if (!space_gen.randomize()) begin
          error = "search-space constraints failed";
          return txn;
        end

        // rnti set: a fresh set while there are any, else one already in use
        if (next_set < umt_pkg::NUM_RNTI_SETS) begin
          set_index = next_set++;
          repeat (space_gen.set_members)
            txn.rnti_set[set_index][$urandom_range(umt_pkg::NUM_RNTI - 1, 0)] = 1'b1;

          // a set of invalid pool entries only, which firmware may leave behind
          if (space_gen.empty_set) begin
            txn.rnti_set[set_index] = '0;
            foreach (txn.pool[r]) if (!txn.pool[r].valid) txn.rnti_set[set_index][r] = 1'b1;
          end
        end else begin
          set_index = $urandom_range(umt_pkg::NUM_RNTI_SETS - 1, 0);
        end

        desc = '0;
        desc.valid = 1'b1;
        desc.cell_id = umt_pkg::CELL_W'(c);
        desc.rnti_set = umt_pkg::RNTI_SET_W'(set_index);
        if (pdcch_v_mask) desc.v_mask = umt_pkg::V_MASK_W'($urandom);
        desc.two_sizes = space_gen.two_sizes;
        desc.dci_size0 = umt_pkg::A_W'(space_gen.size0);
        desc.dci_size1 = umt_pkg::A_W'(space_gen.two_sizes ? space_gen.size1 : 0);
        if (!common && css_size != 0 && space_gen.align_size) desc.dci_size0 = umt_pkg::A_W'(css_size);
        if (desc.two_sizes && desc.dci_size1 == desc.dci_size0) desc.two_sizes = 1'b0;
        if (!desc.two_sizes) desc.dci_size1 = '0;
        if (common || !space_gen.own_scrambling) begin
          desc.cinit = cell_cinit;
        end else begin
          int unsigned r = $urandom_range(umt_pkg::NUM_RNTI - 1, 0);
          desc.cinit = 31'((longint'(txn.pool[r].value) * 65536 + $urandom_range(16'hFFFF, 0)) %
                           (64'd1 << 31));
        end

        // candidates per level, a USS set sharing some of the common set's
        desc.cand_first = umt_pkg::CAND_W'(next_cand);
        for (int unsigned al = 0; al <= 4; al++) begin
          int unsigned chosen[$];
          int unsigned shared[$];
          if (!common && space_gen.share_cands) shared = css_cands[al];
          draw_positions(num_cce, al, space_gen.cands_at(al), shared, chosen);
          foreach (chosen[k]) begin
            if (next_cand >= umt_pkg::NUM_CAND || pairs + 1 + desc.two_sizes > max_pairs) break;
            txn.cand[next_cand].first_cce = umt_pkg::CCE_W'(chosen[k]);
            txn.cand[next_cand].al = umt_pkg::al_e'(al);
            if (common) css_cands[al].push_back(chosen[k]);
            next_cand++;
            count++;
            pairs += 1 + desc.two_sizes;
          end
        end
        if (count == 0) continue;
        if (common) css_size = desc.dci_size0;
        desc.cand_count = umt_pkg::CAND_CNT_W'(count);
        txn.desc[next_desc] = desc;
        next_desc++;
      end
    end

    // dcis on free candidates, descriptors in random order
    for (int unsigned d = 0; d < next_desc; d++) desc_order.push_back(d);
    desc_order.shuffle();
    foreach (desc_order[o]) begin
      umt_pkg::desc_t desc = txn.desc[desc_order[o]];
      logic [umt_pkg::NUM_RNTI-1:0] mask = effective_mask(txn, desc.rnti_set);
      int unsigned members[$];
      if (desc.pbch) continue;
      foreach (mask[r]) if (mask[r]) members.push_back(r);
      if (members.size() == 0) continue;
      for (int unsigned i = desc.cand_first; i < desc.cand_first + desc.cand_count; i++) begin
        umt_pkg::cand_t cand = txn.cand[i];
        int unsigned cces = 1 << int'(cand.al);
        int unsigned sizes[$];
        bit busy = 1'b0;
        umt_dci_tx tx;
        if ($urandom_range(99, 0) >= tx_percent) continue;
        for (int unsigned j = cand.first_cce; j < cand.first_cce + cces; j++)
          if (used.exists(desc.cell_id) && used[desc.cell_id].exists(j)) busy = 1'b1;
        if (busy || cand.first_cce + cces > txn.cces_sent[desc.cell_id]) continue;
        sizes.push_back(desc.dci_size0);
        if (desc.two_sizes) sizes.push_back(desc.dci_size1);
        sizes.shuffle();
        if (umt_scl_model::code_params(sizes[0], cand.al).k > 108 * cces) continue;
        tx = new();
        tx.cell_id = desc.cell_id;
        tx.first_cce = cand.first_cce;
        tx.al = cand.al;
        tx.dci_size = sizes[0];
        tx.rnti = txn.pool[members[$urandom_range(members.size() - 1, 0)]].value;
        tx.cinit = desc.cinit;
        repeat (tx.dci_size) tx.payload.push_back(1'($urandom));
        txn.tx.push_back(tx);
        for (int unsigned j = cand.first_cce; j < cand.first_cce + cces; j++) used[desc.cell_id][j] = 1'b1;
      end
    end

    // llrs per cell, then which dcis must be decoded
    foreach (cells[i]) begin
      int unsigned c = cells[i];
      bit special[int unsigned];
      render_cell(txn, c, txn.cces_sent[c], umt_encoder::esn0_to_n0(channels[c].esn0_db()),
                  channels[c].special_percent, special);
      foreach (txn.pbch_tx[t]) begin
        bit clean = channels[c].clean();
        if (txn.pbch_tx[t].cell_id != c) continue;
        for (int unsigned j = 0; j < umt_pkg::PBCH_CCES; j++)
          if (special.exists(txn.pbch_tx[t].first_cce + j)) clean = 1'b0;
        if (txn.pbch_tx[t].first_cce + umt_pkg::PBCH_CCES > txn.cces_sent[c]) clean = 1'b0;
        txn.pbch_tx[t].ref_ok = clean;
        pbch_must_decode += clean;
      end
      foreach (txn.tx[t]) begin
        bit clean = channels[c].clean();
        if (txn.tx[t].cell_id != c) continue;
        for (int unsigned j = 0; j < (1 << int'(txn.tx[t].al)); j++)
          if (special.exists(txn.tx[t].first_cce + j)) clean = 1'b0;
        txn.tx[t].ref_ok = clean;
        must_decode += clean;
      end
    end
    return txn;
  endfunction

  function string summary(umt_slot_txn txn);
    int unsigned num_desc = 0;
    int unsigned num_cells = 0;
    foreach (txn.desc[d]) num_desc += txn.desc[d].valid;
    foreach (txn.coreset[c]) num_cells += (txn.coreset[c].num_cce != 0);
    return $sformatf("%s: %0d cells, %0d descriptors, %0d pairs, %0d DCIs sent, %0d of them clean, %0d PBCHs sent, %0d of them clean",
                     txn.name, num_cells, num_desc, pairs, txn.tx.size(), must_decode,
                     txn.pbch_tx.size(), pbch_must_decode);
  endfunction
endclass

`endif
