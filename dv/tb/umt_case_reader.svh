`ifndef UMT_CASE_READER_SVH
`define UMT_CASE_READER_SVH

class umt_case_reader;
  string path;
  string error;
  string build;
  real scale;
  int unsigned line_number;
  local int file;

  function new();
    file = 0;
  endfunction

  static function string compiled_build();
    return (umt_pkg::NUM_CELLS == 8) ? "large" : "small";
  endfunction

  function bit open(string file_path);
    path = file_path;
    line_number = 0;
    error = "";
    file = $fopen(file_path, "r");
    if (file == 0) begin
      error = $sformatf("cannot open %s", file_path);
      return 1'b0;
    end
    return 1'b1;
  endfunction

  function void close();
    if (file != 0) $fclose(file);
    file = 0;
  endfunction

  local function bit fail(string text);
    error = $sformatf("%s:%0d: %s", path, line_number, text);
    return 1'b0;
  endfunction

  local function bit get_line(output string text);
    forever begin
      if ($feof(file) != 0) return 1'b0;
      text = "";
      if ($fgets(text, file) == 0) return 1'b0;
      line_number++;
      while (text.len() != 0 && (text[text.len()-1] == "\n" || text[text.len()-1] == 8'd13)) begin
        text = text.substr(0, text.len() - 2);
      end
      if (text.len() != 0 && text[0] != "#") return 1'b1;
    end
  endfunction

  // reads the next case of the file into txn, 0 at the end of the file or on an error
  function bit next(umt_slot_txn txn);
    string text;
    string word;
    bit in_case;
    if (file == 0) return fail("file not open");
    txn.clear();
    in_case = 1'b0;
    while (get_line(
        text
    )) begin
      int count;
      count = $sscanf(text, "%s", word);
      if (!in_case) begin
        if (word != "case") return fail($sformatf("expected case, got '%s'", text));
        if ($sscanf(text, "case %s", txn.name) != 1) return fail("bad case line");
        in_case = 1'b1;
        continue;
      end
      case (word)
        "build": begin
          if ($sscanf(text, "build %s", build) != 1) return fail("bad build line");
          if (build != compiled_build()) begin
            return fail($sformatf("case for the %s build, compiled %s", build, compiled_build()));
          end
        end
        "seed": ;
        "scale": if ($sscanf(text, "scale %f", scale) != 1) return fail("bad scale line");
        "coreset": if (!parse_coreset(text, txn)) return 1'b0;
        "desc": if (!parse_desc(text, txn)) return 1'b0;
        "cand": if (!parse_cand(text, txn)) return 1'b0;
        "rnti": if (!parse_rnti(text, txn)) return 1'b0;
        "set": if (!parse_set(text, txn)) return 1'b0;
        "tx": if (!parse_tx(text, txn)) return 1'b0;
        "pbch_cell": if (!parse_pbch_cell(text, txn)) return 1'b0;
        "pbch_desc": if (!parse_pbch_desc(text, txn)) return 1'b0;
        "pbch_tx": if (!parse_pbch_tx(text, txn)) return 1'b0;
        "block": if (!parse_block(text, txn)) return 1'b0;
        "end": return 1'b1;
        default: return fail($sformatf("unknown line '%s'", text));
      endcase
    end
    if (in_case) return fail("case without end");
    error = "";
    return 1'b0;
  endfunction

  local function bit parse_coreset(string text, umt_slot_txn txn);
    int unsigned v[8];
    if ($sscanf(
            text, "coreset %d %d %d %d %d %d %d %d", v[0], v[1], v[2], v[3], v[4], v[5], v[6], v[7]
        ) != 8)
      return fail("bad coreset line");
    if (v[0] >= umt_pkg::NUM_CELLS) return fail("cell out of range");
    txn.coreset[v[0]].base16 = 4'(v[1]);
    txn.coreset[v[0]].num_cce = umt_pkg::CCE_CNT_W'(v[2]);
    txn.coreset[v[0]].duration = 2'(v[3]);
    txn.coreset[v[0]].interleaved = v[4][0];
    txn.coreset[v[0]].bundle_size = 3'(v[5]);
    txn.coreset[v[0]].il_size = 3'(v[6]);
    txn.coreset[v[0]].shift_index = 9'(v[7]);
    return 1'b1;
  endfunction

  local function bit parse_desc(string text, umt_slot_txn txn);
    int unsigned v[10];
    if ($sscanf(
            text,
            "desc %d %d %d %d %d %d %h %d %d",
            v[0],
            v[1],
            v[2],
            v[3],
            v[4],
            v[5],
            v[6],
            v[7],
            v[8]
        ) != 9)
      return fail("bad desc line");
    if (v[0] >= umt_pkg::NUM_DESC) return fail("descriptor out of range");
    txn.desc[v[0]].valid = 1'b1;
    txn.desc[v[0]].cell_id = umt_pkg::CELL_W'(v[1]);
    txn.desc[v[0]].rnti_set = umt_pkg::RNTI_SET_W'(v[2]);
    txn.desc[v[0]].two_sizes = v[3][0];
    txn.desc[v[0]].dci_size0 = umt_pkg::A_W'(v[4]);
    txn.desc[v[0]].dci_size1 = umt_pkg::A_W'(v[5]);
    txn.desc[v[0]].cinit = umt_pkg::CINIT_W'(v[6]);
    txn.desc[v[0]].cand_first = umt_pkg::CAND_W'(v[7]);
    txn.desc[v[0]].cand_count = umt_pkg::CAND_CNT_W'(v[8]);
    return 1'b1;
  endfunction

  local function bit parse_cand(string text, umt_slot_txn txn);
    int unsigned index;
    int unsigned cce;
    int unsigned al;
    if ($sscanf(text, "cand %d %d %d", index, cce, al) != 3) return fail("bad cand line");
    if (index >= umt_pkg::NUM_CAND) return fail("candidate out of range");
    txn.cand[index].first_cce = umt_pkg::CCE_W'(cce);
    txn.cand[index].al = umt_pkg::al_e'(al);
    return 1'b1;
  endfunction

  local function bit parse_rnti(string text, umt_slot_txn txn);
    int unsigned index;
    int unsigned valid;
    int unsigned value;
    if ($sscanf(text, "rnti %d %d %h", index, valid, value) != 3) return fail("bad rnti line");
    if (index >= umt_pkg::NUM_RNTI) return fail("rnti index out of range");
    txn.pool[index].valid = valid[0];
    txn.pool[index].value = umt_pkg::RNTI_W'(value);
    return 1'b1;
  endfunction

  local function bit parse_set(string text, umt_slot_txn txn);
    int unsigned index;
    int unsigned mask;
    if ($sscanf(text, "set %d %h", index, mask) != 2) return fail("bad set line");
    if (index >= umt_pkg::NUM_RNTI_SETS) return fail("set index out of range");
    txn.rnti_set[index] = umt_pkg::NUM_RNTI'(mask);
    return 1'b1;
  endfunction

  local function bit parse_tx(string text, umt_slot_txn txn);
    int unsigned v[8];
    string bits;
    umt_dci_tx tx;
    if ($sscanf(
            text, "tx %d %d %d %d %h %h %d %s", v[0], v[1], v[2], v[3], v[4], v[5], v[6], bits
        ) != 8)
      return fail("bad tx line");
    if (bits.len() != int'(v[3])) return fail("payload length differs from the dci size");
    tx = new();
    tx.cell_id = v[0];
    tx.first_cce = v[1];
    tx.al = umt_pkg::al_e'(v[2]);
    tx.dci_size = v[3];
    tx.rnti = umt_pkg::RNTI_W'(v[4]);
    tx.cinit = umt_pkg::CINIT_W'(v[5]);
    tx.ref_ok = v[6][0];
    for (int i = 0; i < bits.len(); i++) begin
      if (bits[i] != "0" && bits[i] != "1") return fail("payload is not binary");
      tx.payload.push_back(bits[i] == "1");
    end
    txn.tx.push_back(tx);
    return 1'b1;
  endfunction

  local function bit parse_pbch_cell(string text, umt_slot_txn txn);
    int unsigned cell_index;
    if ($sscanf(text, "pbch_cell %d", cell_index) != 1) return fail("bad pbch_cell line");
    if (cell_index >= umt_pkg::NUM_CELLS) return fail("cell out of range");
    txn.coreset[cell_index].pbch = 1'b1;
    return 1'b1;
  endfunction

  local function bit parse_pbch_desc(string text, umt_slot_txn txn);
    int unsigned v[10];
    if ($sscanf(text, "pbch_desc %d %d %d %d %d %d %h %d %d %h", v[0], v[1], v[2], v[3], v[4], v[5],
                v[6], v[7], v[8], v[9]) != 10)
      return fail("bad pbch_desc line");
    if (v[0] >= umt_pkg::NUM_DESC) return fail("descriptor out of range");
    txn.desc[v[0]] = '0;
    txn.desc[v[0]].valid = 1'b1;
    txn.desc[v[0]].pbch = 1'b1;
    txn.desc[v[0]].cell_id = umt_pkg::CELL_W'(v[1]);
    txn.desc[v[0]].rnti_set = umt_pkg::RNTI_SET_W'(v[2]);
    txn.desc[v[0]].two_sizes = v[3][0];
    txn.desc[v[0]].dci_size0 = umt_pkg::A_W'(v[4]);
    txn.desc[v[0]].dci_size1 = umt_pkg::A_W'(v[5]);
    txn.desc[v[0]].cinit = umt_pkg::CINIT_W'(v[6]);
    txn.desc[v[0]].cand_first = umt_pkg::CAND_W'(v[7]);
    txn.desc[v[0]].cand_count = umt_pkg::CAND_CNT_W'(v[8]);
    txn.desc[v[0]].v_mask = umt_pkg::V_MASK_W'(v[9]);
    return 1'b1;
  endfunction

  local function bit parse_pbch_tx(string text, umt_slot_txn txn);
    int unsigned v[5];
    string bits;
    umt_pbch_tx tx;
    if ($sscanf(text, "pbch_tx %d %d %d %d %d %s", v[0], v[1], v[2], v[3], v[4], bits) != 6)
      return fail("bad pbch_tx line");
    if (bits.len() != umt_pkg::PBCH_A) return fail("PBCH payload is not 32 bits");
    if (v[3] >= umt_pkg::NUM_V) return fail("PBCH v out of range");
    tx = new();
    tx.cell_id = v[0];
    tx.first_cce = v[1];
    tx.n_id = umt_pkg::CINIT_W'(v[2]);
    tx.v = v[3];
    tx.ref_ok = v[4][0];
    for (int i = 0; i < bits.len(); i++) begin
      if (bits[i] != "0" && bits[i] != "1") return fail("payload is not binary");
      tx.payload.push_back(bits[i] == "1");
    end
    txn.pbch_tx.push_back(tx);
    return 1'b1;
  endfunction

  local function bit parse_block(string text, umt_slot_txn txn);
    int unsigned cell_index;
    int unsigned count;
    real esn0;
    byte values[$];
    if ($sscanf(text, "block %d %d %f", cell_index, count, esn0) != 3) begin
      return fail("bad block line");
    end
    if (cell_index >= umt_pkg::NUM_CELLS) return fail("cell out of range");
    for (int unsigned beat = 0; beat * umt_pkg::BEAT_LLRS < count; beat++) begin
      string line;
      logic [umt_pkg::BEAT_W-1:0] data;
      if (!get_line(line)) return fail("block ends early");
      if (line.len() != umt_pkg::BEAT_W / 4 || $sscanf(line, "%h", data) != 1) begin
        return fail("bad beat line");
      end
      for (int lane = 0; lane < umt_pkg::BEAT_LLRS; lane++) begin
        if (beat * umt_pkg::BEAT_LLRS + lane < count) values.push_back(byte'(data[lane*8+:8]));
      end
    end
    txn.set_cell_llrs(cell_index, values);
    return 1'b1;
  endfunction
endclass

`endif
