`ifndef UMT_SCL_MODEL_SVH
`define UMT_SCL_MODEL_SVH

`include "umt_model_tables.svh"

class umt_scl_model;

  // entry points
  //   code_params     (A, AL) to N, K, E and mode
  //   frozen_mask     frozen bit per u position
  //   node_classes    class tree, heap indexed from node 1
  //   candidate_regs  global REG addresses of a candidate in mapping order
  //   gather_llrs     a candidate's E received LLRs from a CCE-indexed bank
  //   rate_recover    quality sums and channel LLRs in code order
  //   decode          fixed-point SCL
  //   select          2L-to-L selection
  //   crc_syndrome    syndrome of one path and its block in natural order
  //   rnti_decide     winning path per RNTI
  //   pbch_gather     a PBCH candidate's 864 LLRs in bank order
  //   pbch_decide     winning path of a PBCH decode
  //   screen          screen tests, reliability and saturated fraction

  localparam int unsigned L = umt_pkg::LIST_SIZE;
  localparam int unsigned MAX_N = umt_pkg::MAX_N;
  localparam int unsigned MAX_K = umt_pkg::MAX_K;
  localparam int unsigned STAGES = umt_pkg::LOG_MAX_N + 1;
  localparam int unsigned PM_MAX = (1 << umt_pkg::PM_W) - 1;
  localparam int unsigned METRIC_MAX = (1 << umt_pkg::METRIC_W) - 1;
  localparam logic [24:0] CRC24C_POLY = 25'h1B2B117;
  localparam int unsigned SUBBLOCK_PATTERN[32] = '{
      0, 1, 2, 4, 3, 5, 6, 7, 8, 16, 9, 17, 10, 18, 11, 19,
      12, 20, 13, 21, 14, 22, 15, 23, 24, 25, 26, 28, 27, 29, 30, 31
  };

  // flip patterns as position bit masks, bit k-1 for position k
  localparam int unsigned NUM_PATTERNS = umt_pkg::NUM_FLIP_PATTERNS;
  localparam logic [7:0] RATE1_PATTERNS[NUM_PATTERNS] = '{
      8'h00, 8'h01, 8'h02, 8'h04, 8'h08, 8'h10, 8'h20, 8'h40,
      8'h03, 8'h05, 8'h09, 8'h06, 8'h07
  };
  localparam logic [7:0] SPC_EVEN_PATTERNS[NUM_PATTERNS] = '{
      8'h00, 8'h03, 8'h05, 8'h09, 8'h11, 8'h21, 8'h41, 8'h81,
      8'h06, 8'h0A, 8'h12, 8'h0C, 8'h0F
  };
  localparam logic [7:0] SPC_ODD_PATTERNS[NUM_PATTERNS] = '{
      8'h01, 8'h02, 8'h04, 8'h08, 8'h10, 8'h20, 8'h40, 8'h80,
      8'h07, 8'h0B, 8'h0D, 8'h0E, 8'h13
  };

  typedef struct {
    int unsigned n_log2;
    int unsigned n;
    int unsigned k;
    int unsigned e;
    umt_pkg::rm_mode_e mode;
  } code_t;

  typedef struct {
    int unsigned abs_sum;
    int unsigned zero_count;
    int unsigned neg_count;
    int unsigned sat_count;
  } quality_t;

  typedef struct {
    logic [L-1:0] active;
    umt_pkg::pm_t metric[L];
    umt_pkg::metric_t offset;
    logic [MAX_K-1:0] info[L];
  } scl_result_t;

  typedef struct {
    logic [L-1:0] active;
    umt_pkg::pm_t metric[L];
    int unsigned parent[L];
    int unsigned rank[L];
    umt_pkg::pm_t m0;
  } selection_t;

  typedef struct {
    logic [umt_pkg::NUM_RNTI-1:0] match;
    int unsigned path[umt_pkg::NUM_RNTI];
    logic [23:0] syndrome[L];
    logic [MAX_K-1:0] block[L];
  } rnti_result_t;

  typedef struct {
    logic [3:0] fail;
    int unsigned reliability;
    int unsigned sat_frac;
  } screen_result_t;

  typedef struct {
    bit match;
    int unsigned path;
    logic [23:0] syndrome[L];
    logic [MAX_K-1:0] block[L];
  } pbch_decision_t;

  // node visit counts of the last decode
  int unsigned visits[umt_pkg::node_class_e];
  int unsigned selections;

  // decoder state, one copy per path slot
  protected int alpha[L][STAGES][MAX_N];
  protected bit beta[L][STAGES][MAX_N];
  protected bit left_beta[L][STAGES][MAX_N];
  protected logic [MAX_K-1:0] info[L];
  protected int unsigned info_count;
  protected logic [L-1:0] active;
  protected int unsigned metric[L];
  protected int unsigned offset;
  protected int channel[MAX_N];
  protected umt_pkg::node_class_e classes[umt_pkg::NODE_IDS];
  protected int unsigned root_stage;

  // code parameters

  static function int unsigned ceil_log2(int unsigned value);
    int unsigned result = 0;
    while ((1 << result) < value) result++;
    return result;
  endfunction

  static function code_t code_params(int unsigned a, umt_pkg::al_e al);
    code_t code;
    int unsigned a_padded = (a < 12) ? 12 : a;
    int unsigned log_e;
    int unsigned n1;
    int unsigned n2;
    int unsigned n_log2;
    code.k = a_padded + umt_pkg::CRC_W;
    code.e = umt_pkg::LLRS_PER_CCE << int'(al);
    log_e = ceil_log2(code.e);
    if (8 * code.e <= 9 * (1 << (log_e - 1)) && 16 * code.k < 9 * code.e) n1 = log_e - 1;
    else n1 = log_e;
    n2 = ceil_log2(8 * code.k);
    n_log2 = n1;
    if (n2 < n_log2) n_log2 = n2;
    if (n_log2 > 9) n_log2 = 9;
    if (n_log2 < 5) n_log2 = 5;
    code.n_log2 = n_log2;
    code.n = 1 << n_log2;
    if (code.e >= code.n) code.mode = umt_pkg::RM_REPETITION;
    else if (16 * code.k <= 7 * code.e) code.mode = umt_pkg::RM_PUNCTURING;
    else code.mode = umt_pkg::RM_SHORTENING;
    return code;
  endfunction

  static function int unsigned subblock_index(int unsigned n, int unsigned m);
    int unsigned size = n / 32;
    return SUBBLOCK_PATTERN[m / size] * size + m % size;
  endfunction

  // frozen set

  static function void frozen_mask(input code_t code, output bit frozen[MAX_N]);
    bit excluded[MAX_N];
    int unsigned taken = 0;
    int limit = 0;
    foreach (excluded[i]) excluded[i] = 1'b0;
    case (code.mode)
      umt_pkg::RM_PUNCTURING: begin
        for (int unsigned m = 0; m < code.n - code.e; m++)
          excluded[subblock_index(code.n, m)] = 1'b1;
        if (4 * code.e >= 3 * code.n) limit = (3 * int'(code.n) - 2 * int'(code.e) + 3) / 4;
        else limit = (9 * int'(code.n) - 4 * int'(code.e) + 15) / 16;
        for (int i = 0; i < limit; i++) excluded[i] = 1'b1;
      end
      umt_pkg::RM_SHORTENING: begin
        for (int unsigned m = code.e; m < code.n; m++) excluded[subblock_index(code.n, m)] = 1'b1;
      end
      default: ;
    endcase
    foreach (frozen[i]) frozen[i] = 1'b1;
    for (int i = MAX_N - 1; i >= 0 && taken < code.k; i--) begin
      int unsigned position = umt_model_tables::RELIABILITY[i];
      if (position >= code.n || excluded[position]) continue;
      frozen[position] = 1'b0;
      taken++;
    end
    if (taken != code.k) $error("frozen_mask: only %0d of %0d positions usable", taken, code.k);
  endfunction

  // node classes

  static function void node_classes(input int unsigned n_log2, input bit frozen[MAX_N],
                                    output umt_pkg::node_class_e cls[umt_pkg::NODE_IDS]);
    foreach (cls[i]) cls[i] = umt_pkg::NC_SPLIT;
    for (int unsigned depth = 0; depth <= n_log2; depth++) begin
      int unsigned size = 1 << (n_log2 - depth);
      for (int unsigned node = 1 << depth; node < (2 << depth); node++) begin
        int unsigned first = (node - (1 << depth)) * size;
        int unsigned num_frozen = 0;
        bit first_frozen = frozen[first];
        bit last_frozen = frozen[first+size-1];
        for (int unsigned i = first; i < first + size; i++) num_frozen += frozen[i];
        if (num_frozen == size) cls[node] = umt_pkg::NC_RATE0;
        else if (size == 1) cls[node] = umt_pkg::NC_INFO_LEAF;
        else if (num_frozen == size - 1 && !last_frozen) cls[node] = umt_pkg::NC_REP;
        else if (num_frozen == 0 && size <= umt_pkg::NODE_MAX_R1) cls[node] = umt_pkg::NC_RATE1;
        else if (num_frozen == 1 && first_frozen && size >= umt_pkg::NODE_MIN_SPC &&
                 size <= umt_pkg::NODE_MAX_SPC)
          cls[node] = umt_pkg::NC_SPC;
        else cls[node] = umt_pkg::NC_SPLIT;
      end
    end
  endfunction

  // candidate mapping

  static function int unsigned bundle_of(umt_pkg::coreset_t coreset, int unsigned x);
    int unsigned num_regs = 6 * coreset.num_cce;
    int unsigned bundle = coreset.interleaved ? coreset.bundle_size : 6;
    int unsigned num_bundles = num_regs / bundle;
    int unsigned rows;
    int unsigned columns;
    if (!coreset.interleaved) return x;
    rows = coreset.il_size;
    columns = num_bundles / rows;
    return ((x % rows) * columns + x / rows + coreset.shift_index) % num_bundles;
  endfunction

  // global REG addresses (global CCE x 6 + REG slot) in the candidate's mapping order
  static function void candidate_regs(input umt_pkg::coreset_t coreset, input int unsigned first_cce,
                                      input umt_pkg::al_e al, output int unsigned reg_addr[$]);
    // the register map takes a DURATION of 0 as one symbol
    int unsigned duration = (coreset.duration == 0) ? 1 : coreset.duration;
    int unsigned bundle = coreset.interleaved ? coreset.bundle_size : 6;
    int unsigned per_cce = 6 / bundle;
    int unsigned reg_index[$];
    int unsigned address[$];
    reg_addr.delete();
    for (int unsigned j = first_cce; j < first_cce + (1 << int'(al)); j++) begin
      int unsigned slot = 0;
      for (int unsigned x = 0; x < per_cce; x++) begin
        int unsigned b = bundle_of(coreset, j * per_cce + x);
        for (int unsigned r = b * bundle; r < (b + 1) * bundle; r++) begin
          reg_index.push_back(r);
          address.push_back((16 * coreset.base16 + j) * 6 + slot);
          slot++;
        end
      end
    end

    // symbol first, then RB
    for (int unsigned symbol = 0; symbol < duration; symbol++) begin
      int unsigned best;
      forever begin
        int found = -1;
        foreach (reg_index[i]) begin
          if (reg_index[i] % duration != symbol) continue;
          if (found < 0 || reg_index[i] < reg_index[found]) found = i;
        end
        if (found < 0) break;
        reg_addr.push_back(address[found]);
        reg_index.delete(found);
        address.delete(found);
      end
    end
  endfunction

  // bank holds LLRS_PER_CCE LLRs per global CCE
  static function void gather_llrs(input umt_pkg::coreset_t coreset, input int unsigned first_cce,
                                   input umt_pkg::al_e al, const ref byte bank[],
                                   output byte rx[$]);
    int unsigned reg_addr[$];
    candidate_regs(coreset, first_cce, al, reg_addr);
    rx.delete();
    foreach (reg_addr[i])
      for (int t = 0; t < umt_pkg::LLRS_PER_REG; t++)
        rx.push_back(bank[reg_addr[i] * umt_pkg::LLRS_PER_REG + t]);
  endfunction

  // rate recovery

  // c(offset) to c(offset + length - 1)
  static function void gold_sequence(input logic [30:0] cinit, input int unsigned length,
                                     output bit c[$], input int unsigned offset = 0);
    bit x1[$];
    bit x2[$];
    int start = 1600 + int'(offset);
    c.delete();
    for (int i = 0; i < 31; i++) begin
      x1.push_back(i == 0);
      x2.push_back(cinit[i]);
    end
    for (int i = 0; i < start + int'(length); i++) begin
      x1.push_back(x1[i+3] ^ x1[i]);
      x2.push_back(x2[i+3] ^ x2[i+2] ^ x2[i+1] ^ x2[i]);
    end
    for (int i = 0; i < int'(length); i++) c.push_back(x1[i+start] ^ x2[i+start]);
  endfunction

  static function int saturate(int value, int limit);
    if (value > limit) return limit;
    if (value < -limit) return -limit;
    return value;
  endfunction

  // a PBCH starts its scrambling at c(864 v), a PDCCH candidate at c(0)
  static function void rate_recover(input code_t code, input logic [30:0] cinit, input byte rx[$],
                                    output quality_t quality, output byte ch[MAX_N],
                                    input int unsigned scramble_offset = 0);
    bit scramble[$];
    int y[MAX_N];
    quality = '{default: 0};
    foreach (ch[i]) ch[i] = 0;
    foreach (y[i]) y[i] = 0;
    if (rx.size() != code.e) $error("rate_recover: %0d LLRs for E = %0d", rx.size(), code.e);
    gold_sequence(cinit, code.e, scramble, scramble_offset);
    if (code.mode == umt_pkg::RM_SHORTENING)
      for (int unsigned m = code.e; m < code.n; m++) y[m] = umt_pkg::LLR_MAX;
    for (int unsigned i = 0; i < code.e; i++) begin
      int value = (rx[i] == -128) ? -127 : int'(rx[i]);
      int descrambled = scramble[i] ? -value : value;
      quality.abs_sum += (value < 0) ? -value : value;
      quality.zero_count += (value == 0);
      quality.neg_count += (value < 0);
      quality.sat_count += (value == 127 || value == -127);
      case (code.mode)
        umt_pkg::RM_REPETITION: y[i%code.n] += descrambled;
        umt_pkg::RM_PUNCTURING: y[i+code.n-code.e] = descrambled;
        default: y[i] = descrambled;
      endcase
    end
    for (int unsigned m = 0; m < code.n; m++)
      ch[subblock_index(code.n, m)] = byte'(saturate(y[m], umt_pkg::LLR_MAX));
  endfunction

  // selection

  static function int unsigned add_sat(int unsigned a, int unsigned b, int unsigned limit);
    longint unsigned sum = longint'(a) + longint'(b);
    return (sum > limit) ? limit : int'(sum);
  endfunction

  // penalty[path][rank] with num_proposals[path] ranks per active path
  static function selection_t select(input logic [L-1:0] parent_active,
                                     input umt_pkg::pm_t parent_metric[L],
                                     input int unsigned num_proposals[L],
                                     input int unsigned penalty[L][L]);
    selection_t result;
    int unsigned key_metric[$];
    int unsigned key_parent[$];
    int unsigned key_rank[$];
    bit taken[$];
    int unsigned count;
    for (int unsigned l = 0; l < L; l++) begin
      if (!parent_active[l]) continue;
      for (int unsigned r = 0; r < num_proposals[l]; r++) begin
        key_metric.push_back(add_sat(parent_metric[l], penalty[l][r], PM_MAX));
        key_parent.push_back(l);
        key_rank.push_back(r);
        taken.push_back(1'b0);
      end
    end
    result.active = '0;
    result.m0 = '0;
    count = (key_metric.size() < L) ? key_metric.size() : L;
    for (int unsigned j = 0; j < L; j++) begin
      int best = -1;
      result.metric[j] = '0;
      result.parent[j] = 0;
      result.rank[j] = 0;
      if (j >= count) continue;
      foreach (key_metric[i]) begin
        if (taken[i]) continue;
        if (best < 0 || key_metric[i] < key_metric[best] ||
            (key_metric[i] == key_metric[best] && (key_parent[i] < key_parent[best] ||
             (key_parent[i] == key_parent[best] && key_rank[i] < key_rank[best]))))
          best = i;
      end
      taken[best] = 1'b1;
      result.active[j] = 1'b1;
      result.metric[j] = umt_pkg::pm_t'(key_metric[best]);
      result.parent[j] = key_parent[best];
      result.rank[j] = key_rank[best];
    end
    if (count > 0) result.m0 = result.metric[0];
    for (int unsigned j = 0; j < count; j++) result.metric[j] -= result.m0;
    return result;
  endfunction

  // decode

  protected function int llr(int unsigned l, int unsigned stage, int unsigned i);
    return (stage == root_stage) ? channel[i] : alpha[l][stage][i];
  endfunction

  static function int unsigned magnitude(int value);
    return (value < 0) ? -value : value;
  endfunction

  // penalty of deciding bit value b on LLR x
  static function int unsigned bit_penalty(int x, bit b);
    return ((x < 0) != b) ? magnitude(x) : 0;
  endfunction

  static function void polar_transform(ref bit bits[MAX_N], input int unsigned size);
    for (int unsigned step = 1; step < size; step *= 2)
      for (int unsigned start = 0; start < size; start += 2 * step)
        for (int unsigned i = start; i < start + step; i++) bits[i] ^= bits[i+step];
  endfunction

  // survivors take over their parents' state for stages at and above the node
  protected function void apply_selection(selection_t sel, int unsigned stage);
    int saved_alpha[L][STAGES][MAX_N];
    bit saved_left[L][STAGES][MAX_N];
    logic [MAX_K-1:0] saved_info[L];
    for (int unsigned l = 0; l < L; l++) begin
      if (!active[l]) continue;
      saved_info[l] = info[l];
      for (int unsigned s = stage; s < root_stage; s++)
        for (int unsigned i = 0; i < (1 << s); i++) begin
          saved_alpha[l][s][i] = alpha[l][s][i];
          saved_left[l][s][i] = left_beta[l][s][i];
        end
    end
    for (int unsigned j = 0; j < L; j++) begin
      int unsigned p = sel.parent[j];
      if (!sel.active[j]) continue;
      info[j] = saved_info[p];
      metric[j] = sel.metric[j];
      for (int unsigned s = stage; s < root_stage; s++)
        for (int unsigned i = 0; i < (1 << s); i++) begin
          alpha[j][s][i] = saved_alpha[p][s][i];
          left_beta[j][s][i] = saved_left[p][s][i];
        end
    end
    active = sel.active;
    for (int unsigned j = 0; j < L; j++) if (!active[j]) metric[j] = 0;
    offset = add_sat(offset, sel.m0, METRIC_MAX);
    selections++;
  endfunction

  protected function void leaf_rate0(int unsigned stage);
    for (int unsigned l = 0; l < L; l++) begin
      int unsigned sum = 0;
      if (!active[l]) continue;
      for (int unsigned i = 0; i < (1 << stage); i++) begin
        sum += bit_penalty(llr(l, stage, i), 1'b0);
        beta[l][stage][i] = 1'b0;
      end
      metric[l] = add_sat(metric[l], sum, PM_MAX);
    end
  endfunction

  // info leaf and repetition node, rank 0 for value 0
  protected function void leaf_binary(int unsigned stage);
    int unsigned num_proposals[L];
    int unsigned penalty[L][L];
    umt_pkg::pm_t parent_metric[L];
    selection_t sel;
    for (int unsigned l = 0; l < L; l++) begin
      num_proposals[l] = 2;
      parent_metric[l] = umt_pkg::pm_t'(metric[l]);
      foreach (penalty[l][r]) penalty[l][r] = 0;
      if (!active[l]) continue;
      for (int unsigned i = 0; i < (1 << stage); i++) begin
        penalty[l][0] += bit_penalty(llr(l, stage, i), 1'b0);
        penalty[l][1] += bit_penalty(llr(l, stage, i), 1'b1);
      end
    end
    sel = select(active, parent_metric, num_proposals, penalty);
    apply_selection(sel, stage);
    for (int unsigned j = 0; j < L; j++) begin
      if (!active[j]) continue;
      for (int unsigned i = 0; i < (1 << stage); i++) beta[j][stage][i] = sel.rank[j][0];
      info[j][info_count] = sel.rank[j][0];
    end
    info_count++;
  endfunction

  // rate-1 and SPC nodes
  protected function void leaf_multi(int unsigned stage, bit spc);
    int unsigned size = 1 << stage;
    int unsigned num_proposals[L];
    int unsigned penalty[L][L];
    logic [7:0] chosen[L][L];
    int unsigned weakest[L][8];
    bit hard[L][MAX_N];
    umt_pkg::pm_t parent_metric[L];
    selection_t sel;
    bit node_beta[MAX_N];

    for (int unsigned l = 0; l < L; l++) begin
      int unsigned order[$];
      bit parity = 1'b0;
      int unsigned pattern_penalty[$];
      int unsigned pattern_place[$];
      logic [7:0] pattern_mask[$];
      num_proposals[l] = 0;
      parent_metric[l] = umt_pkg::pm_t'(metric[l]);
      foreach (penalty[l][r]) begin
        penalty[l][r] = 0;
        chosen[l][r] = '0;
      end
      if (!active[l]) continue;

      // least reliable positions
      for (int unsigned i = 0; i < size; i++) begin
        int unsigned at = order.size();
        hard[l][i] = llr(l, stage, i) < 0;
        parity ^= hard[l][i];
        for (int unsigned q = 0; q < order.size(); q++) begin
          if (magnitude(llr(l, stage, i)) < magnitude(llr(l, stage, order[q]))) begin
            at = q;
            break;
          end
        end
        order.insert(at, i);
      end
      for (int unsigned k = 0; k < 8; k++) weakest[l][k] = (k < size) ? order[k] : 0;

      // patterns that fit, ordered by penalty then list place
      for (int unsigned p = 0; p < NUM_PATTERNS; p++) begin
        logic [7:0] mask;
        int unsigned cost = 0;
        int unsigned at;
        if (!spc) mask = RATE1_PATTERNS[p];
        else if (parity) mask = SPC_ODD_PATTERNS[p];
        else mask = SPC_EVEN_PATTERNS[p];
        if (size < 8 && (mask >> size) != 0) continue;
        for (int unsigned k = 0; k < 8; k++)
          if (mask[k]) cost += magnitude(llr(l, stage, weakest[l][k]));
        at = pattern_penalty.size();
        for (int unsigned q = 0; q < pattern_penalty.size(); q++) begin
          if (cost < pattern_penalty[q]) begin
            at = q;
            break;
          end
        end
        pattern_penalty.insert(at, cost);
        pattern_place.insert(at, p);
        pattern_mask.insert(at, mask);
      end
      num_proposals[l] = (pattern_penalty.size() < L) ? pattern_penalty.size() : L;
      for (int unsigned r = 0; r < num_proposals[l]; r++) begin
        penalty[l][r] = pattern_penalty[r];
        chosen[l][r] = pattern_mask[r];
      end
    end

    sel = select(active, parent_metric, num_proposals, penalty);
    apply_selection(sel, stage);

    for (int unsigned j = 0; j < L; j++) begin
      int unsigned p = sel.parent[j];
      logic [7:0] mask = chosen[p][sel.rank[j]];
      if (!active[j]) continue;
      foreach (node_beta[i]) node_beta[i] = 1'b0;
      for (int unsigned i = 0; i < size; i++) node_beta[i] = hard[p][i];
      for (int unsigned k = 0; k < 8; k++) if (mask[k]) node_beta[weakest[p][k]] ^= 1'b1;
      for (int unsigned i = 0; i < size; i++) beta[j][stage][i] = node_beta[i];
      polar_transform(node_beta, size);
      for (int unsigned i = spc ? 1 : 0; i < size; i++) info[j][info_count+i-(spc?1:0)] = node_beta[i];
    end
    info_count += spc ? size - 1 : size;
  endfunction

  protected function void decode_node(int unsigned node, int unsigned stage);
    umt_pkg::node_class_e cls = classes[node];
    int unsigned half;
    visits[cls]++;
    case (cls)
      umt_pkg::NC_RATE0: leaf_rate0(stage);
      umt_pkg::NC_INFO_LEAF, umt_pkg::NC_REP: leaf_binary(stage);
      umt_pkg::NC_RATE1: leaf_multi(stage, 1'b0);
      umt_pkg::NC_SPC: leaf_multi(stage, 1'b1);
      default: begin
        half = 1 << (stage - 1);
        for (int unsigned l = 0; l < L; l++) begin
          if (!active[l]) continue;
          for (int unsigned i = 0; i < half; i++) begin
            int a = llr(l, stage, i);
            int b = llr(l, stage, i + half);
            int m = (magnitude(a) < magnitude(b)) ? magnitude(a) : magnitude(b);
            alpha[l][stage-1][i] = ((a < 0) != (b < 0)) ? -m : m;
          end
        end
        decode_node(2 * node, stage - 1);

        for (int unsigned l = 0; l < L; l++) begin
          if (!active[l]) continue;
          for (int unsigned i = 0; i < half; i++) begin
            int a = llr(l, stage, i);
            int b = llr(l, stage, i + half);
            left_beta[l][stage-1][i] = beta[l][stage-1][i];
            alpha[l][stage-1][i] = saturate(beta[l][stage-1][i] ? b - a : b + a,
                                             umt_pkg::INT_LLR_MAX);
          end
        end
        decode_node(2 * node + 1, stage - 1);

        for (int unsigned l = 0; l < L; l++) begin
          if (!active[l]) continue;
          for (int unsigned i = 0; i < half; i++) begin
            beta[l][stage][i] = left_beta[l][stage-1][i] ^ beta[l][stage-1][i];
            beta[l][stage][i+half] = beta[l][stage-1][i];
          end
        end
      end
    endcase
  endfunction

  // ch holds the channel LLRs in code order, frozen the u positions
  function scl_result_t decode(int unsigned n_log2, int unsigned k, bit frozen[MAX_N],
                               byte ch[MAX_N]);
    scl_result_t result;
    node_classes(n_log2, frozen, classes);
    root_stage = n_log2;
    foreach (channel[i]) channel[i] = (i < (1 << n_log2)) ? int'(ch[i]) : 0;
    foreach (visits[c]) visits[c] = 0;
    for (int c = 0; c <= int'(umt_pkg::NC_INFO_LEAF); c++) visits[umt_pkg::node_class_e'(c)] = 0;
    selections = 0;
    active = 1;
    foreach (metric[l]) metric[l] = 0;
    foreach (info[l]) info[l] = '0;
    offset = 0;
    info_count = 0;

    decode_node(1, n_log2);
    if (info_count != k) $error("decode: %0d information bits for K = %0d", info_count, k);

    result.active = active;
    result.offset = umt_pkg::metric_t'(offset);
    for (int unsigned l = 0; l < L; l++) begin
      result.metric[l] = active[l] ? umt_pkg::pm_t'(metric[l]) : '0;
      result.info[l] = active[l] ? info[l] : '0;
    end
    return result;
  endfunction

  static function int unsigned reported_metric(scl_result_t result, int unsigned path);
    return add_sat(result.offset, result.metric[path], METRIC_MAX);
  endfunction

  // crc and rnti decision

  // input-bit interleaver pattern for K, c'_k = c_pattern(k)
  static function void il_pattern(input int unsigned k, output int unsigned pattern[$]);
    pattern.delete();
    foreach (umt_model_tables::IL_PATTERN[i])
      if (umt_model_tables::IL_PATTERN[i] >= MAX_K - k)
        pattern.push_back(umt_model_tables::IL_PATTERN[i] - (MAX_K - k));
  endfunction

  // decided bits in c' order to the block c and its syndrome, s_0 in bit 23; a PBCH block
  // has no leading ones
  static function void crc_syndrome(input int unsigned k, input logic [MAX_K-1:0] decided,
                                    output logic [MAX_K-1:0] block, output logic [23:0] syndrome,
                                    input bit leading_ones = 1'b1);
    int unsigned pattern[$];
    logic [24:0] remainder = '0;
    int unsigned ones = leading_ones ? 24 : 0;
    il_pattern(k, pattern);
    block = '0;
    for (int unsigned i = 0; i < k; i++) block[pattern[i]] = decided[i];
    for (int unsigned i = 0; i < ones + k; i++) begin
      remainder = {remainder[23:0], (i < ones) ? 1'b1 : block[i-ones]};
      if (remainder[24]) remainder ^= CRC24C_POLY;
    end
    syndrome = remainder[23:0];
  endfunction

  static function rnti_result_t rnti_decide(input int unsigned k, input scl_result_t result,
                                            input logic [umt_pkg::NUM_RNTI-1:0] mask,
                                            input umt_pkg::rnti_entry_t pool[umt_pkg::NUM_RNTI]);
    rnti_result_t decision;
    decision.match = '0;
    for (int unsigned l = 0; l < L; l++) begin
      decision.syndrome[l] = '0;
      decision.block[l] = '0;
      if (result.active[l]) crc_syndrome(k, result.info[l], decision.block[l], decision.syndrome[l]);
    end
    for (int unsigned r = 0; r < umt_pkg::NUM_RNTI; r++) begin
      decision.path[r] = 0;
      if (!mask[r] || !pool[r].valid) continue;
      for (int unsigned l = 0; l < L; l++) begin
        if (!result.active[l]) continue;
        if (decision.syndrome[l] != {8'h00, pool[r].value}) continue;
        if (!decision.match[r] ||
            reported_metric(result, l) < reported_metric(result, decision.path[r])) begin
          decision.match[r] = 1'b1;
          decision.path[r] = l;
        end
      end
    end
    return decision;
  endfunction

  // pbch

  static function code_t pbch_code();
    return code_params(umt_pkg::PBCH_A, umt_pkg::PBCH_AL);
  endfunction

  // the eight CCEs from the global first CCE, each in stream order
  static function void pbch_gather(input int unsigned global_first, const ref byte bank[],
                                   output byte rx[$]);
    rx.delete();
    for (int unsigned i = 0; i < umt_pkg::PBCH_E; i++)
      rx.push_back(bank[global_first*umt_pkg::LLRS_PER_CCE+i]);
  endfunction

  // a path matches on a zero syndrome; the smallest reported metric wins, the lowest slot
  // on a tie
  static function pbch_decision_t pbch_decide(input scl_result_t result);
    pbch_decision_t decision;
    decision.match = 1'b0;
    decision.path = 0;
    for (int unsigned l = 0; l < L; l++) begin
      decision.syndrome[l] = '0;
      decision.block[l] = '0;
      if (!result.active[l]) continue;
      crc_syndrome(umt_pkg::PBCH_K, result.info[l], decision.block[l], decision.syndrome[l], 1'b0);
      if (decision.syndrome[l] != '0) continue;
      if (!decision.match ||
          reported_metric(result, l) < reported_metric(result, decision.path)) begin
        decision.match = 1'b1;
        decision.path = l;
      end
    end
    return decision;
  endfunction

  // screen, metric is the reported metric

  static function screen_result_t screen(input umt_pkg::screen_cfg_t cfg, input umt_pkg::al_e al,
                                         input int unsigned metric, input quality_t quality);
    screen_result_t result;
    longint e = umt_pkg::LLRS_PER_CCE << int'(al);
    longint limit = longint'(cfg.thresh) * e;
    longint imbalance = 2 * longint'(quality.neg_count) - e;
    longint sat_scaled;
    if (imbalance < 0) imbalance = -imbalance;
    result.fail[0] = !(16 * longint'(metric) <= limit);
    result.fail[1] = !(4 * longint'(quality.abs_sum) >= longint'(cfg.min_mean) * e);
    result.fail[2] = !(256 * longint'(quality.zero_count) <= longint'(cfg.zero_max) * e);
    result.fail[3] = !(256 * imbalance <= longint'(cfg.bal_band) * e);
    result.reliability = 0;
    if (!result.fail[0]) begin
      longint margin = (limit - 16 * longint'(metric)) >> (4 + int'(al));
      result.reliability = (margin > 255) ? 255 : int'(margin);
    end
    sat_scaled = (607 * longint'(quality.sat_count)) >> (10 + int'(al));
    result.sat_frac = (sat_scaled > 63) ? 63 : int'(sat_scaled);
    return result;
  endfunction

endclass

`endif
