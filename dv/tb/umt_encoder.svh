`ifndef UMT_ENCODER_SVH
`define UMT_ENCODER_SVH

// PDCCH transmitter of the testbench, TS 38.212 clauses 7.3.2, 5.3.1 and 5.4.1 and
// TS 38.211 clauses 7.3.2.2 to 7.3.2.5
class umt_encoder;
  localparam int unsigned MAX_N = umt_pkg::MAX_N;
  localparam int unsigned MAX_E = 108 * umt_pkg::MAX_AL;
  localparam logic [23:0] CRC24C_POLY = 24'hB2B117;
  localparam int unsigned SUBBLOCK_PERM[32] = '{
      0, 1, 2, 4, 3, 5, 6, 7, 8, 16, 9, 17, 10, 18, 11, 19,
      12, 20, 13, 21, 14, 22, 15, 23, 24, 25, 26, 28, 27, 29, 30, 31
  };
  localparam real LLR_SCALE = 8.0;
  localparam real PI = 3.14159265358979323846;

  // payload padded to 12 bits, CRC-24C over 24 ones and the payload, RNTI on the last 16
  static function void crc_attach(input bit payload[$], input logic [15:0] rnti, output bit c[$]);
    logic [23:0] parity = '0;
    bit a[$];
    a = payload;
    while (a.size() < 12) a.push_back(1'b0);
    for (int i = 0; i < 24 + a.size(); i++) begin
      bit feedback = parity[23] ^ ((i < 24) ? 1'b1 : a[i-24]);
      parity = {parity[22:0], 1'b0};
      if (feedback) parity ^= CRC24C_POLY;
    end
    c = a;
    for (int i = 0; i < 24; i++) c.push_back(parity[23-i] ^ ((i >= 8) ? rnti[23-i] : 1'b0));
  endfunction

  // u = G_N applied in place
  static function void polar_transform(ref bit bits[MAX_N], input int unsigned n);
    for (int unsigned step = 1; step < n; step *= 2)
      for (int unsigned i = 0; i < n; i++)
        if ((i & step) == 0) bits[i] ^= bits[i+step];
  endfunction

  static function int unsigned subblock_source(int unsigned n, int unsigned index);
    int unsigned size = n / 32;
    return SUBBLOCK_PERM[index/size] * size + index % size;
  endfunction

  static function void gold(input logic [30:0] cinit, input int unsigned length, output bit c[$],
                            input int unsigned offset = 0);
    logic [30:0] x1 = 31'd1;
    logic [30:0] x2 = cinit;
    int start = 1600 + int'(offset);
    c.delete();
    for (int i = 0; i < start + int'(length); i++) begin
      if (i >= start) c.push_back(x1[0] ^ x2[0]);
      x1 = {x1[3] ^ x1[0], x1[30:1]};
      x2 = {x2[3] ^ x2[2] ^ x2[1] ^ x2[0], x2[30:1]};
    end
  endfunction

  // the E scrambled bits of one dci on a candidate of the given level
  static function void encode(input bit payload[$], input logic [15:0] rnti,
                              input umt_pkg::al_e al, input logic [30:0] cinit,
                              output bit bits[$]);
    umt_scl_model::code_t code;
    bit frozen[MAX_N];
    bit c[$];
    bit u[MAX_N];
    bit scramble[$];
    int unsigned pattern[$];
    int unsigned next;

    code = umt_scl_model::code_params(payload.size(), al);
    crc_attach(payload, rnti, c);
    umt_scl_model::il_pattern(code.k, pattern);
    umt_scl_model::frozen_mask(code, frozen);

    // interleaved block on the information positions
    foreach (u[i]) u[i] = 1'b0;
    next = 0;
    for (int unsigned i = 0; i < code.n; i++) begin
      if (frozen[i]) continue;
      u[i] = c[pattern[next]];
      next++;
    end
    polar_transform(u, code.n);

    // sub-block interleaving and bit selection
    bits.delete();
    for (int unsigned k = 0; k < code.e; k++) begin
      int unsigned index;
      case (code.mode)
        umt_pkg::RM_REPETITION: index = k % code.n;
        umt_pkg::RM_PUNCTURING: index = k + code.n - code.e;
        default: index = k;
      endcase
      bits.push_back(u[subblock_source(code.n, index)]);
    end

    gold(cinit, code.e, scramble);
    foreach (bits[i]) bits[i] ^= scramble[i];
  endfunction

  // the 864 scrambled bits b~ of one PBCH, TS 38.212 clauses 7.1.3 to 7.1.5 and TS 38.211
  // clause 7.3.3.1: CRC-24C over a' alone, K = 56, N = 512 by repetition, scrambled from
  // c(864 v) with c_init = N_ID
  static function void encode_pbch(input bit payload[$], input logic [30:0] n_id,
                                   input int unsigned v, output bit bits[$]);
    umt_scl_model::code_t code = umt_scl_model::pbch_code();
    logic [23:0] parity = '0;
    bit frozen[MAX_N];
    bit c[$];
    bit u[MAX_N];
    bit scramble[$];
    int unsigned pattern[$];
    int unsigned next;

    for (int i = 0; i < int'(umt_pkg::PBCH_A); i++) begin
      bit feedback = parity[23] ^ payload[i];
      parity = {parity[22:0], 1'b0};
      if (feedback) parity ^= CRC24C_POLY;
    end
    c = payload;
    for (int i = 0; i < 24; i++) c.push_back(parity[23-i]);

    umt_scl_model::il_pattern(code.k, pattern);
    umt_scl_model::frozen_mask(code, frozen);
    foreach (u[i]) u[i] = 1'b0;
    next = 0;
    for (int unsigned i = 0; i < code.n; i++) begin
      if (frozen[i]) continue;
      u[i] = c[pattern[next]];
      next++;
    end
    polar_transform(u, code.n);

    bits.delete();
    for (int unsigned k = 0; k < code.e; k++) bits.push_back(u[subblock_source(code.n, k % code.n)]);
    gold(n_id, code.e, scramble, umt_pkg::PBCH_E * v);
    foreach (bits[i]) bits[i] ^= scramble[i];
  endfunction

  // a PBCH over the LLRs of its cell's block, CCEs first_cce to first_cce + 7 in stream order
  static function void place_pbch(umt_pbch_tx tx, real n0, ref byte values[$]);
    bit bits[$];
    encode_pbch(tx.payload, tx.n_id, tx.v, bits);
    foreach (bits[i])
      values[tx.first_cce*umt_pkg::LLRS_PER_CCE+i] = channel_llr(bits[i] ? -1 : 1, n0);
  endfunction

  // stream REG slots (cce x 6 + place in the cce's stream order) of a candidate, in the
  // order its bits are mapped: symbol by symbol, then by RB
  static function void candidate_slots(input umt_pkg::coreset_t coreset,
                                       input int unsigned first_cce, input umt_pkg::al_e al,
                                       output int unsigned slots[$]);
    int unsigned duration = coreset.duration;
    int unsigned bundle = coreset.interleaved ? coreset.bundle_size : 6;
    int unsigned num_bundles = 6 * coreset.num_cce / bundle;
    int unsigned keys[$];
    slots.delete();
    for (int unsigned cce = first_cce; cce < first_cce + (1 << int'(al)); cce++) begin
      for (int unsigned x = 0; x < 6 / bundle; x++) begin
        int unsigned position = cce * 6 / bundle + x;
        int unsigned target = position;
        if (coreset.interleaved) begin
          int unsigned rows = coreset.il_size;
          int unsigned columns = num_bundles / rows;
          target = ((position % rows) * columns + position / rows + coreset.shift_index) %
              num_bundles;
        end
        for (int unsigned t = 0; t < bundle; t++) begin
          int unsigned reg_index = target * bundle + t;
          keys.push_back((reg_index % duration) * 4096 + reg_index / duration);
          slots.push_back(cce * 6 + x * bundle + t);
        end
      end
    end

    // insertion sort on (symbol, rb)
    for (int i = 1; i < keys.size(); i++) begin
      int j = i;
      while (j > 0 && keys[j-1] > keys[j]) begin
        int unsigned key = keys[j];
        int unsigned slot = slots[j];
        keys[j] = keys[j-1];
        slots[j] = slots[j-1];
        keys[j-1] = key;
        slots[j-1] = slot;
        j--;
      end
    end
  endfunction

  static function real gaussian();
    real u1 = (real'($urandom) + 1.0) / 4294967297.0;
    real u2 = real'($urandom) / 4294967296.0;
    return $sqrt(-2.0 * $ln(u1)) * $cos(2.0 * PI * u2);
  endfunction

  static function byte quantize(real llr);
    real scaled = llr * LLR_SCALE;
    if (scaled >= 127.0) return 8'sd127;
    if (scaled <= -128.0) return -8'sd128;
    return byte'($rtoi(scaled + ((scaled < 0.0) ? -0.5 : 0.5)));
  endfunction

  // QPSK component of amplitude 1/sqrt(2) plus noise of variance n0/2, as a quantized LLR;
  // sign 0 gives noise alone
  static function byte channel_llr(int sign, real n0);
    real received = real'(sign) / $sqrt(2.0) + gaussian() * $sqrt(n0 / 2.0);
    return quantize(2.0 * $sqrt(2.0) * received / n0);
  endfunction

  static function real esn0_to_n0(real esn0_db);
    return 10.0 ** (-esn0_db / 10.0);
  endfunction
endclass

// the transmitter against the vectors of gen_vectors.py encoder
class umt_encoder_check;
  int unsigned codes_checked;
  int unsigned maps_checked;
  bit al_seen[umt_pkg::al_e];
  bit mode_seen[umt_pkg::rm_mode_e];
  string error;

  static function int unsigned hex_value(byte digit);
    if (digit >= "0" && digit <= "9") return digit - "0";
    if (digit >= "a" && digit <= "f") return digit - "a" + 10;
    if (digit >= "A" && digit <= "F") return digit - "A" + 10;
    return 16;
  endfunction

  static function bit hex_bits(string text, int unsigned count, output bit bits[$]);
    bits.delete();
    if (text.len() != (count + 3) / 4) return 1'b0;
    for (int i = 0; i < text.len(); i++) begin
      int unsigned value = hex_value(text[i]);
      if (value > 15) return 1'b0;
      for (int b = 3; b >= 0; b--) if (bits.size() < count) bits.push_back(value[b]);
    end
    return 1'b1;
  endfunction

  local function void fail(string text);
    if (error == "") error = text;
  endfunction

  local function void check_code(string text, int unsigned line_number);
    int unsigned size;
    int unsigned level;
    int unsigned rnti;
    int unsigned cinit;
    string payload_hex;
    string bits_hex;
    bit payload[$];
    bit expected[$];
    bit bits[$];
    umt_pkg::al_e al;
    umt_scl_model::code_t code;
    if ($sscanf(text, "code %d %d %h %h %s %s", size, level, rnti, cinit, payload_hex, bits_hex)
        != 6) begin
      fail($sformatf("line %0d: bad code line", line_number));
      return;
    end
    case (level)
      1: al = umt_pkg::AL1;
      2: al = umt_pkg::AL2;
      4: al = umt_pkg::AL4;
      8: al = umt_pkg::AL8;
      default: al = umt_pkg::AL16;
    endcase
    if (!hex_bits(payload_hex, size, payload) || !hex_bits(bits_hex, 108 * level, expected)) begin
      fail($sformatf("line %0d: bad hex field", line_number));
      return;
    end
    code = umt_scl_model::code_params(size, al);
    umt_encoder::encode(payload, 16'(rnti), al, 31'(cinit), bits);
    al_seen[al] = 1'b1;
    mode_seen[code.mode] = 1'b1;
    codes_checked++;
    if (bits != expected) begin
      int first = -1;
      foreach (bits[i]) if (first < 0 && bits[i] != expected[i]) first = i;
      fail($sformatf("A %0d AL%0d: %0d encoded bits, first difference at bit %0d", size, level,
                     bits.size(), first));
    end
  endfunction

  local function void check_map(string text, int unsigned line_number);
    int unsigned v[8];
    int unsigned expected[$];
    int unsigned slots[$];
    umt_pkg::coreset_t coreset;
    int offset;
    string rest;
    if ($sscanf(text, "map %d %d %d %d %d %d %d %d", v[0], v[1], v[2], v[3], v[4], v[5], v[6],
                v[7]) != 8) begin
      fail($sformatf("line %0d: bad map line", line_number));
      return;
    end

    // the REG slots follow the keyword and eight fields
    offset = 0;
    for (int field = 0; field < 10 && offset < text.len(); field++) begin
      while (offset < text.len() && text[offset] == " ") offset++;
      if (field == 9) break;
      while (offset < text.len() && text[offset] != " ") offset++;
    end
    rest = text.substr(offset, text.len() - 1);
    while (rest.len() != 0) begin
      int unsigned value;
      int position = 0;
      if ($sscanf(rest, "%d", value) != 1) break;
      expected.push_back(value);
      while (position < rest.len() && rest[position] != " ") position++;
      while (position < rest.len() && rest[position] == " ") position++;
      rest = (position < rest.len()) ? rest.substr(position, rest.len() - 1) : "";
    end

    coreset = '0;
    coreset.num_cce = umt_pkg::CCE_CNT_W'(v[0]);
    coreset.duration = 2'(v[1]);
    coreset.interleaved = v[2][0];
    coreset.bundle_size = 3'(v[3]);
    coreset.il_size = 3'(v[4]);
    coreset.shift_index = 9'(v[5]);
    umt_encoder::candidate_slots(coreset, v[6], umt_pkg::al_e'($clog2(v[7])), slots);
    maps_checked++;
    if (slots != expected)
      fail($sformatf("line %0d: candidate REG order differs (%0d slots, %0d expected)",
                     line_number, slots.size(), expected.size()));
  endfunction

  function bit run(string path);
    int file;
    int unsigned line_number = 0;
    error = "";
    file = $fopen(path, "r");
    if (file == 0) begin
      error = $sformatf("cannot open %s", path);
      return 1'b0;
    end
    while (!$feof(file)) begin
      string text;
      string word;
      if ($fgets(text, file) == 0) break;
      line_number++;
      while (text.len() != 0 && (text[text.len()-1] == "\n" || text[text.len()-1] == 8'd13))
        text = text.substr(0, text.len() - 2);
      if (text.len() == 0 || text[0] == "#") continue;
      void'($sscanf(text, "%s", word));
      if (word == "code") check_code(text, line_number);
      else if (word == "map") check_map(text, line_number);
      else fail($sformatf("line %0d: unknown line '%s'", line_number, word));
    end
    $fclose(file);
    if (error == "" && al_seen.num() != 5) error = "the vectors do not cover every aggregation level";
    if (error == "" && mode_seen.num() != 3)
      error = "the vectors do not cover repetition, puncturing and shortening";
    if (error == "" && maps_checked == 0) error = "the vectors hold no candidate map";
    return error == "";
  endfunction
endclass

`endif
