`ifndef UMT_SLOT_TXN_SVH
`define UMT_SLOT_TXN_SVH

// failures that drivers and monitors see; the testbench ends the run at the first one
class umt_error_log;
  int unsigned count;
  string first;

  function void add(string source, string text);
    $display("error: %s: %s", source, text);
    if (count == 0) first = {source, ": ", text};
    count++;
  endfunction
endclass

// reports to the log when there is one, else to the transcript
function automatic void umt_report_error(umt_error_log log, string source, string text);
  if (log != null) log.add(source, text);
  else $display("error: %s: %s", source, text);
endfunction

class umt_dci_tx;
  int unsigned cell_id;
  int unsigned first_cce;
  umt_pkg::al_e al;
  int unsigned dci_size;
  logic [umt_pkg::RNTI_W-1:0] rnti;
  bit payload[$];
  logic [umt_pkg::CINIT_W-1:0] cinit;
  bit ref_ok;

  function string convert2string();
    string text;
    string bits;
    bits = "";
    foreach (payload[i]) bits = {bits, payload[i] ? "1" : "0"};
    text = $sformatf(
        "cell %0d cce %0d al %0d size %0d rnti %04h cinit %08h ref %0b payload %s",
        cell_id,
        first_cce,
        1 << al,
        dci_size,
        rnti,
        cinit,
        ref_ok,
        bits
    );
    return text;
  endfunction
endclass

// a PBCH as sent: a'_0 to a'_31 on the PBCH cell's CCEs from first_cce, scrambled for v
class umt_pbch_tx;
  int unsigned cell_id;
  int unsigned first_cce;
  logic [umt_pkg::CINIT_W-1:0] n_id;
  int unsigned v;
  bit payload[$];
  bit ref_ok;

  function string convert2string();
    string bits = "";
    foreach (payload[i]) bits = {bits, payload[i] ? "1" : "0"};
    return $sformatf("PBCH cell %0d cce %0d N_ID %0d v %0d ref %0b payload %s", cell_id, first_cce,
                     n_id, v, ref_ok, bits);
  endfunction
endclass

class umt_slot_txn;
  int unsigned slot;
  umt_pkg::coreset_t coreset[umt_pkg::NUM_CELLS];
  umt_pkg::desc_t desc[umt_pkg::NUM_DESC];
  umt_pkg::cand_t cand[umt_pkg::NUM_CAND];
  umt_pkg::rnti_entry_t pool[umt_pkg::NUM_RNTI];
  logic [umt_pkg::NUM_RNTI-1:0] rnti_set[umt_pkg::NUM_RNTI_SETS];
  umt_pkg::screen_cfg_t screen;
  bit tables_applied;
  bit late_commit;
  // pairs enumerated before the deadline cut the walk short, -1 when the walk ended
  int enum_pairs;
  int unsigned cces_sent[umt_pkg::NUM_CELLS];
  byte llr[umt_pkg::NUM_CELLS][$];
  umt_dci_tx tx[$];
  umt_pbch_tx pbch_tx[$];

  // stimulus side: raw stream values before clamping, and which cells are streamed
  string name;
  bit cell_streamed[umt_pkg::NUM_CELLS];
  byte stream_llr[umt_pkg::NUM_CELLS][$];
  // a block streamed ahead of the cell's own in the same slot, which that one overwrites
  byte early_llr[umt_pkg::NUM_CELLS][$];

  function new();
    clear();
  endfunction

  function void clear();
    slot = 0;
    foreach (coreset[c]) coreset[c] = '0;
    foreach (desc[d]) desc[d] = '0;
    foreach (cand[i]) cand[i] = '0;
    foreach (pool[r]) pool[r] = '0;
    foreach (rnti_set[s]) rnti_set[s] = '0;
    screen = '0;
    tables_applied = 1'b0;
    late_commit = 1'b0;
    enum_pairs = -1;
    foreach (cces_sent[c]) begin
      cces_sent[c] = 0;
      llr[c].delete();
      stream_llr[c].delete();
      early_llr[c].delete();
      cell_streamed[c] = 1'b0;
    end
    tx.delete();
    pbch_tx.delete();
    name = "";
  endfunction

  // one cell's block as streamed; the model sees it clamped, cut to whole cces and to the
  // cell's cce count, so set the coreset first
  function void set_cell_llrs(int unsigned cell_id, const ref byte values[$]);
    int unsigned complete;
    complete = 32'(values.size()) / umt_pkg::LLRS_PER_CCE;
    if (complete > 32'(coreset[cell_id].num_cce)) complete = 32'(coreset[cell_id].num_cce);
    llr[cell_id].delete();
    stream_llr[cell_id] = values;
    for (int unsigned i = 0; i < complete * umt_pkg::LLRS_PER_CCE; i++) begin
      llr[cell_id].push_back((values[i] == -128) ? byte'(-127) : values[i]);
    end
    cces_sent[cell_id] = complete;
    cell_streamed[cell_id] = 1'b1;
  endfunction

  // two blocks for one cell in the slot: the second overwrites the first from CCE 0, and
  // CCEs that only the first carried stay valid
  function void set_cell_blocks(int unsigned cell_id, const ref byte first[$],
                                const ref byte second[$]);
    byte merged[$];
    int unsigned first_cces = 32'(first.size()) / umt_pkg::LLRS_PER_CCE;
    int unsigned second_cces = 32'(second.size()) / umt_pkg::LLRS_PER_CCE;
    for (int unsigned i = 0; i < umt_pkg::LLRS_PER_CCE * ((first_cces > second_cces) ? first_cces : second_cces); i++)
      merged.push_back((i < second_cces * umt_pkg::LLRS_PER_CCE) ? second[i] : first[i]);
    set_cell_llrs(cell_id, merged);
    stream_llr[cell_id] = second;
    early_llr[cell_id] = first;
  endfunction

  function int unsigned cand_cces(int unsigned index);
    return 1 << cand[index].al;
  endfunction

  function string convert2string();
    string text;
    text = $sformatf("slot %0d %s applied %0b late %0b\n", slot, name, tables_applied, late_commit);
    foreach (coreset[c]) begin
      if (coreset[c].num_cce == 0) continue;
      text = {
        text,
        $sformatf(
            "  cell %0d%s base16 %0d cces %0d dur %0d il %0b L %0d R %0d shift %0d sent %0d\n",
            c,
            coreset[c].pbch ? " pbch" : "",
            coreset[c].base16,
            coreset[c].num_cce,
            coreset[c].duration,
            coreset[c].interleaved,
            coreset[c].bundle_size,
            coreset[c].il_size,
            coreset[c].shift_index,
            cces_sent[c]
        )
      };
    end
    foreach (desc[d]) begin
      if (!desc[d].valid) continue;
      text = {
        text,
        $sformatf(
            "  desc %0d%s cell %0d set %0d sizes %0d/%0d two %0b v_mask %02h cinit %08h cand %0d+%0d\n",
            d,
            desc[d].pbch ? " pbch" : "",
            desc[d].cell_id,
            desc[d].rnti_set,
            desc[d].dci_size0,
            desc[d].dci_size1,
            desc[d].two_sizes,
            desc[d].v_mask,
            desc[d].cinit,
            desc[d].cand_first,
            desc[d].cand_count
        )
      };
      for (int i = 0; i < int'(desc[d].cand_count); i++) begin
        int index = int'(desc[d].cand_first) + i;
        if (index >= umt_pkg::NUM_CAND) break;
        text = {
          text,
          $sformatf(
              "    cand %0d cce %0d al %0d\n", index, cand[index].first_cce, 1 << cand[index].al
          )
        };
      end
    end
    foreach (pool[r]) begin
      if (pool[r].valid) text = {text, $sformatf("  rnti %0d %04h\n", r, pool[r].value)};
    end
    foreach (rnti_set[s]) begin
      if (rnti_set[s] != 0) text = {text, $sformatf("  set %0d mask %04h\n", s, rnti_set[s])};
    end
    text = {
      text,
      $sformatf(
          "  screen thresh %0d mean %0d zero %0d band %0d dtx %0b\n",
          screen.thresh,
          screen.min_mean,
          screen.zero_max,
          screen.bal_band,
          screen.dtx_enable
      )
    };
    foreach (tx[i]) text = {text, "  tx ", tx[i].convert2string(), "\n"};
    foreach (pbch_tx[i]) text = {text, "  tx ", pbch_tx[i].convert2string(), "\n"};
    return text;
  endfunction

  function void print();
    $display("%s", convert2string());
  endfunction
endclass

`endif
