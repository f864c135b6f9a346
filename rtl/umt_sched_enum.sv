module umt_sched_enum
  import umt_pkg::*;
#(
  parameter int unsigned DESC_COUNT = NUM_DESC,
  parameter int unsigned CAND_COUNT = NUM_CAND,
  parameter int unsigned CCE_COUNT = BANK_CCES
) (
  input logic clk_i,
  input logic rst_ni,

  input logic start_i,
  input logic kill_i,
  output logic busy_o,
  output logic done_o,
  output logic budget_o,

  output logic [DESC_W-1:0] desc_idx_o,
  input desc_t desc_i,
  output logic [CAND_W-1:0] cand_idx_o,
  input cand_t cand_i,
  input logic [NUM_RNTI_SETS-1:0][NUM_RNTI-1:0] rnti_set_i,
  input rnti_entry_t [NUM_RNTI-1:0] rnti_pool_i,
  input coreset_t [NUM_CELLS-1:0] dec_coreset_i,
  input logic [CCE_COUNT-1:0] cce_valid_i,
  input logic [CCE_COUNT-1:0] cce_zero_i,
  input logic [CCE_COUNT-1:0] cce_sat_i,

  output logic pair_valid_o,
  output sched_pair_t pair_o,
  input logic stall_i
);
  `include "umt_assert.svh"

  localparam int unsigned PAIR_BUDGET = 2 * CAND_COUNT;
  localparam int unsigned PAIR_W = $clog2(PAIR_BUDGET + 1);
  localparam int unsigned NUM_AL = 5;
  localparam int unsigned GLOBAL_W = CCE_W + 1;
  localparam int unsigned CELL_IDX_W = (NUM_CELLS > 1) ? $clog2(NUM_CELLS) : 1;
  localparam int unsigned GROUP_W = $clog2(CCE_COUNT);

  typedef enum logic [2:0] {
    WALK_IDLE,
    WALK_LOAD,
    WALK_PAIRS,
    WALK_NEXT,
    WALK_DRAIN,
    WALK_FLUSH
  } walk_state_e;

  typedef struct packed {
    desc_t desc;
    cand_t cand;
    logic [DESC_W-1:0] desc_idx;
    logic [CAND_W-1:0] cand_idx;
    logic size_sel;
  } pick_t;

  walk_state_e state_q, state_d;
  logic [DESC_W-1:0] desc_ptr_q, desc_ptr_d;
  desc_t desc_q, desc_d;
  logic [CAND_CNT_W-1:0] cand_off_q, cand_off_d;
  logic size_sel_q, size_sel_d;
  logic [PAIR_W-1:0] pairs_q, pairs_d;
  logic budget_q, budget_d;
  logic advance;
  logic at_budget;
  logic pick_valid;
  logic [CAND_CNT_W:0] cand_pos;
  logic last_cand;
  logic last_size;

  logic s1_valid_q;
  pick_t s1_q;
  logic s2_valid_q;
  sched_pair_t s2_q;

  // aligned and/or reductions of the cce flags, one vector per aggregation level
  logic [NUM_AL-1:0][CCE_COUNT-1:0] valid_red;
  logic [NUM_AL-1:0][CCE_COUNT-1:0] zero_red;
  logic [NUM_AL-1:0][CCE_COUNT-1:0] sat_red;

  always_comb begin
    valid_red = '0;
    zero_red = '0;
    sat_red = '0;
    valid_red[0] = cce_valid_i;
    zero_red[0] = cce_zero_i;
    sat_red[0] = cce_sat_i;
    for (int level = 1; level < NUM_AL; level++) begin
      for (int i = 0; i < (CCE_COUNT >> level); i++) begin
        valid_red[level][i] = valid_red[level-1][2*i] & valid_red[level-1][2*i+1];
        zero_red[level][i] = zero_red[level-1][2*i] | zero_red[level-1][2*i+1];
        sat_red[level][i] = sat_red[level-1][2*i] | sat_red[level-1][2*i+1];
      end
    end
  end

  // pipeline advances unless the output is held
  assign advance = !(s2_valid_q && stall_i);

  // walker
  assign cand_pos = (CAND_CNT_W + 1)'(desc_q.cand_first) + (CAND_CNT_W + 1)'(cand_off_q);
  assign last_cand = (cand_off_q + 1'b1 == desc_q.cand_count) ||
                     (cand_pos + 1'b1 == (CAND_CNT_W + 1)'(CAND_COUNT));
  assign last_size = !desc_q.two_sizes || size_sel_q;
  assign at_budget = (pairs_q == PAIR_W'(PAIR_BUDGET));
  assign pick_valid = (state_q == WALK_PAIRS) && advance && !at_budget && !kill_i;

  assign desc_idx_o = desc_ptr_q;
  assign cand_idx_o = CAND_W'(cand_pos);

  always_comb begin
    state_d = state_q;
    desc_ptr_d = desc_ptr_q;
    desc_d = desc_q;
    cand_off_d = cand_off_q;
    size_sel_d = size_sel_q;
    pairs_d = pairs_q;
    budget_d = budget_q;

    case (state_q)
      WALK_IDLE: begin
        if (start_i) begin
          state_d = WALK_LOAD;
          desc_ptr_d = '0;
          pairs_d = '0;
          budget_d = 1'b0;
        end
      end
      WALK_LOAD: begin
        desc_d = desc_i;
        cand_off_d = '0;
        size_sel_d = 1'b0;
        if (desc_i.valid && (desc_i.cand_count != '0) &&
            ((CAND_CNT_W)'(desc_i.cand_first) < (CAND_CNT_W)'(CAND_COUNT))) begin
          state_d = WALK_PAIRS;
        end else begin
          state_d = WALK_NEXT;
        end
      end
      WALK_PAIRS: begin
        // a pair past the budget stops the walk, so a slot of exactly the budget is
        // not flagged
        if (at_budget) begin
          budget_d = 1'b1;
          state_d = WALK_DRAIN;
        end else if (advance) begin
          pairs_d = pairs_q + 1'b1;
          if (!last_size) begin
            size_sel_d = 1'b1;
          end else begin
            size_sel_d = 1'b0;
            cand_off_d = cand_off_q + 1'b1;
          end
          if (last_size && last_cand) begin
            state_d = WALK_NEXT;
          end
        end
      end
      WALK_NEXT: begin
        if (desc_ptr_q == DESC_W'(DESC_COUNT - 1)) begin
          state_d = WALK_DRAIN;
        end else begin
          desc_ptr_d = desc_ptr_q + 1'b1;
          state_d = WALK_LOAD;
        end
      end
      // a fixed cycle here ends every enumeration three cycles after its walk, whatever
      // the last descriptor held
      WALK_DRAIN: begin
        state_d = WALK_FLUSH;
      end
      WALK_FLUSH: begin
        if (!s1_valid_q && !s2_valid_q) begin
          state_d = WALK_IDLE;
        end
      end
      default: state_d = WALK_IDLE;
    endcase

    if (kill_i) begin
      state_d = WALK_IDLE;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= WALK_IDLE;
      desc_ptr_q <= '0;
      desc_q <= '0;
      cand_off_q <= '0;
      size_sel_q <= 1'b0;
      pairs_q <= '0;
      budget_q <= 1'b0;
    end else begin
      state_q <= state_d;
      desc_ptr_q <= desc_ptr_d;
      desc_q <= desc_d;
      cand_off_q <= cand_off_d;
      size_sel_q <= size_sel_d;
      pairs_q <= pairs_d;
      budget_q <= budget_d;
    end
  end

  assign done_o = (state_q == WALK_FLUSH) && (state_d == WALK_IDLE);
  assign budget_o = budget_q;
  assign busy_o = (state_q != WALK_IDLE);

  // stage 1: table reads
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_valid_q <= 1'b0;
      s1_q <= '0;
    end else if (kill_i) begin
      s1_valid_q <= 1'b0;
    end else if (advance) begin
      s1_valid_q <= pick_valid;
      if (pick_valid) begin
        s1_q.desc <= desc_q;
        s1_q.cand <= cand_i;
        s1_q.desc_idx <= desc_ptr_q;
        s1_q.cand_idx <= CAND_W'(cand_pos);
        s1_q.size_sel <= size_sel_q;
      end
    end
  end

  // stage 2: validation
  sched_pair_t check;
  logic [NUM_CELLS-1:0] cell_overlap;

  assign cell_overlap = overlapped_cells(dec_coreset_i);

  always_comb begin
    logic [3:0] cs_base16;
    logic [CCE_CNT_W-1:0] cs_num_cce;
    logic cell_ok;
    logic al_ok;
    logic [GLOBAL_W:0] cce_end;
    logic [GLOBAL_W:0] global_end;
    logic [GLOBAL_W-1:0] global_cce;
    logic [4:0] group_cces;
    logic [A_W-1:0] dci_size;
    logic [K_W:0] k_bits;
    logic [E_W-1:0] e_bits;
    logic [NUM_RNTI-1:0] pool_valid;
    logic [GROUP_W-1:0] group;
    logic all_valid;

    cell_ok = (32'(s1_q.desc.cell_id) < NUM_CELLS);
    cs_base16 = cell_ok ? dec_coreset_i[s1_q.desc.cell_id[CELL_IDX_W-1:0]].base16 : '0;
    cs_num_cce = cell_ok ? dec_coreset_i[s1_q.desc.cell_id[CELL_IDX_W-1:0]].num_cce : '0;
    al_ok = (s1_q.cand.al <= AL16);
    group_cces = al_ok ? (5'd1 << s1_q.cand.al) : 5'd0;
    dci_size = s1_q.size_sel ? s1_q.desc.dci_size1 : s1_q.desc.dci_size0;
    global_cce = GLOBAL_W'({cs_base16, 4'b0000}) + GLOBAL_W'(s1_q.cand.first_cce);
    cce_end = (GLOBAL_W + 1)'(s1_q.cand.first_cce) + (GLOBAL_W + 1)'(group_cces);
    global_end = (GLOBAL_W + 1)'(global_cce) + (GLOBAL_W + 1)'(group_cces);
    k_bits = (K_W + 1)'((dci_size < A_W'(12)) ? A_W'(12) : dci_size) + (K_W + 1)'(CRC_W);
    e_bits = E_W'(LLRS_PER_CCE) << (al_ok ? s1_q.cand.al : AL1);
    for (int r = 0; r < NUM_RNTI; r++) begin
      pool_valid[r] = rnti_pool_i[r].valid;
    end
    group = GROUP_W'(global_cce >> s1_q.cand.al);
    all_valid = al_ok && valid_red[al_ok ? s1_q.cand.al : AL1][group];

    check.entry.cell_id = s1_q.desc.cell_id;
    check.entry.first_cce = s1_q.cand.first_cce;
    check.entry.global_cce = CCE_W'(global_cce);
    check.entry.al = s1_q.cand.al;
    check.entry.dci_size = dci_size;
    check.entry.cinit = s1_q.desc.cinit;
    check.entry.pbch = 1'b0;
    check.entry.v = '0;
    check.entry.desc = s1_q.desc_idx;
    check.entry.rnti_mask = rnti_set_i[s1_q.desc.rnti_set] & pool_valid;
    check.entry.cce_zero_any = al_ok && zero_red[al_ok ? s1_q.cand.al : AL1][group];
    check.entry.cce_sat_any = al_ok && sat_red[al_ok ? s1_q.cand.al : AL1][group];
    check.cand_idx = s1_q.cand_idx;
    check.size_sel = s1_q.size_sel;

    if (cell_ok && cell_overlap[s1_q.desc.cell_id[CELL_IDX_W-1:0]]) begin
      check.reason = SKIP_CELL_OVERLAP;
    end else if (!al_ok) begin
      check.reason = SKIP_AL_INVALID;
    end else if (!cell_ok || (cs_num_cce == '0) || (cce_end > (GLOBAL_W + 1)'(cs_num_cce)) ||
                 (global_end > (GLOBAL_W + 1)'(CCE_COUNT))) begin
      check.reason = SKIP_CCE_RANGE;
    end else if ((s1_q.cand.first_cce & CCE_W'(group_cces - 1'b1)) != '0) begin
      check.reason = SKIP_ALIGN;
    end else if ((dci_size == '0) || (dci_size > A_W'(MAX_A))) begin
      check.reason = SKIP_A_RANGE;
    end else if (E_W'(k_bits) > e_bits) begin
      check.reason = SKIP_K_GT_E;
    end else if (check.entry.rnti_mask == '0) begin
      check.reason = SKIP_EMPTY_SET;
    end else if (!all_valid) begin
      check.reason = SKIP_CCE_MISSING;
    end else begin
      check.reason = SKIP_NONE;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s2_valid_q <= 1'b0;
      s2_q <= '0;
    end else if (kill_i) begin
      s2_valid_q <= 1'b0;
    end else if (advance) begin
      s2_valid_q <= s1_valid_q;
      if (s1_valid_q) begin
        s2_q <= check;
      end
    end
  end

  assign pair_valid_o = s2_valid_q;
  assign pair_o = s2_q;

  `UMT_ASSERT(pair_held_while_stalled, pair_valid_o && stall_i |=> pair_valid_o && $stable(pair_o))
  `UMT_ASSERT(pairs_within_budget, pairs_q <= PAIR_W'(PAIR_BUDGET))
  `UMT_ASSERT(cand_index_in_table, pick_valid |-> cand_pos < (CAND_CNT_W + 1)'(CAND_COUNT))
  `UMT_ASSERT(no_start_while_busy, start_i |-> state_q == WALK_IDLE)

endmodule
