module umt_sched_merge
  import umt_pkg::*;
  import umt_sched_pkg::*;
#(
  parameter int unsigned DECODE_COUNT = NUM_DECODES,
  parameter int unsigned CCE_COUNT = BANK_CCES,
  parameter int unsigned CLASS_COUNT = NUM_CLASSES,
  localparam int unsigned DEC_IDX_W = $clog2(DECODE_COUNT),
  localparam int unsigned DEC_CNT_W = $clog2(DECODE_COUNT + 1)
) (
  input logic clk_i,
  input logic rst_ni,

  input logic clear_i,
  input logic take_i,
  input sched_pair_t pair_i,
  input logic [DEC_CNT_W-1:0] decodes_i,

  output logic pair_done_o,
  output logic new_o,
  output al_e new_al_o,
  output logic [DEC_IDX_W-1:0] new_idx_o,
  output logic merged_o,
  output logic skip_valid_o,
  output skip_entry_t skip_entry_o,
  output logic list_full_o,
  output logic invalid_o,

  output logic dec_re_o,
  output logic [DEC_IDX_W-1:0] dec_raddr_o,
  input decode_t dec_rdata_i,
  output logic dec_we_o,
  output logic [DEC_IDX_W-1:0] dec_waddr_o,
  output decode_t dec_wdata_o,

  output logic busy_o
);
  `include "umt_assert.svh"

  localparam int unsigned CLASS_W = $clog2(CLASS_COUNT);

  // merge index: one word per (global first cce, al), one entry per class in each word
  localparam int unsigned INDEX_WORDS = CCE_COUNT + CCE_COUNT / 2 + CCE_COUNT / 4 +
                                        CCE_COUNT / 8 + CCE_COUNT / 16;
  localparam int unsigned INDEX_ADDR_W = $clog2(INDEX_WORDS);

  typedef struct packed {
    logic [CELL_IDX_W-1:0] cell_id;
    logic [DEC_IDX_W-1:0] dec_idx;
  } index_entry_t;

  typedef index_entry_t [CLASS_COUNT-1:0] index_word_t;

  // first word of each aggregation level
  function automatic logic [INDEX_ADDR_W-1:0] index_addr(al_e al, logic [CCE_W-1:0] global_cce);
    logic [INDEX_ADDR_W-1:0] base;
    case (al)
      AL1: base = INDEX_ADDR_W'(0);
      AL2: base = INDEX_ADDR_W'(CCE_COUNT);
      AL4: base = INDEX_ADDR_W'(CCE_COUNT + CCE_COUNT / 2);
      AL8: base = INDEX_ADDR_W'(CCE_COUNT + CCE_COUNT / 2 + CCE_COUNT / 4);
      default: base = INDEX_ADDR_W'(CCE_COUNT + CCE_COUNT / 2 + CCE_COUNT / 4 + CCE_COUNT / 8);
    endcase
    return base + INDEX_ADDR_W'(global_cce >> al);
  endfunction

  // class table
  logic [NUM_CELLS-1:0][CLASS_COUNT-1:0] class_valid_q;
  logic [NUM_CELLS-1:0][CLASS_COUNT-1:0][A_W-1:0] class_size_q;
  logic [NUM_CELLS-1:0][CLASS_COUNT-1:0][CINIT_W-1:0] class_cinit_q;
  logic [CELL_IDX_W-1:0] pair_cell;
  logic class_hit;
  logic [CLASS_W-1:0] class_hit_idx;
  logic class_free_any;
  logic [CLASS_W-1:0] class_free_idx;
  logic class_ok;
  logic class_new;
  logic [CLASS_W-1:0] class_idx;
  logic [INDEX_ADDR_W-1:0] pair_addr;

  // merge index
  logic [INDEX_WORDS-1:0][CLASS_COUNT-1:0] index_valid_q;
  logic [$bits(index_word_t)-1:0] index_rdata;
  logic index_we;
  index_word_t index_wdata;
  logic [CLASS_COUNT-1:0] index_wvalid;
  logic index_fwd_q;
  logic [INDEX_ADDR_W-1:0] index_fwd_addr_q;
  index_word_t index_fwd_word_q;
  logic [CLASS_COUNT-1:0] index_fwd_valid_q;

  // lookup stage
  logic p1_valid_q;
  sched_pair_t p1_pair_q;
  logic p1_class_ok_q;
  logic [CLASS_W-1:0] p1_class_q;
  logic [INDEX_ADDR_W-1:0] p1_addr_q;
  logic [CLASS_COUNT-1:0] p1_index_valid_q;
  index_word_t p1_word;
  logic [CLASS_COUNT-1:0] p1_word_valid;
  index_entry_t p1_entry;
  logic p1_candidate;
  logic p1_hit;
  logic p1_full;
  logic p1_new;

  // update stage
  logic p2_valid_q;
  logic p2_hit_q;
  logic [DEC_IDX_W-1:0] p2_idx_q;
  dec_entry_t p2_entry_q;
  logic dec_fwd_q;
  logic [DEC_IDX_W-1:0] dec_fwd_idx_q;
  decode_t dec_fwd_data_q;
  decode_t p2_old;
  decode_t p2_new;

  // (size, c_init) classes per cell, numbered in order of first use
  assign pair_cell = pair_i.entry.cell_id[CELL_IDX_W-1:0];

  always_comb begin
    class_hit = 1'b0;
    class_hit_idx = '0;
    class_free_any = 1'b0;
    class_free_idx = '0;
    for (int c = CLASS_COUNT - 1; c >= 0; c--) begin
      if (class_valid_q[pair_cell][c] && (class_size_q[pair_cell][c] == pair_i.entry.dci_size) &&
          (class_cinit_q[pair_cell][c] == pair_i.entry.cinit)) begin
        class_hit = 1'b1;
        class_hit_idx = CLASS_W'(c);
      end
      if (!class_valid_q[pair_cell][c]) begin
        class_free_any = 1'b1;
        class_free_idx = CLASS_W'(c);
      end
    end
    class_ok = class_hit || class_free_any;
    class_new = (pair_i.reason == SKIP_NONE) && !class_hit && class_free_any;
    class_idx = class_hit ? class_hit_idx : class_free_idx;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      class_valid_q <= '0;
      class_size_q <= '0;
      class_cinit_q <= '0;
    end else if (clear_i) begin
      class_valid_q <= '0;
    end else if (take_i && class_new) begin
      class_valid_q[pair_cell][class_free_idx] <= 1'b1;
      class_size_q[pair_cell][class_free_idx] <= pair_i.entry.dci_size;
      class_cinit_q[pair_cell][class_free_idx] <= pair_i.entry.cinit;
    end
  end

  assign pair_addr = index_addr(pair_i.entry.al, pair_i.entry.global_cce);

  // index read, one word of eight class entries per (first cce, al)
  umt_ram_1r1w #(
    .WIDTH($bits(index_word_t)),
    .DEPTH(INDEX_WORDS)
  ) u_index_ram (
    .clk_i  (clk_i),
    .re_i   (take_i),
    .raddr_i(pair_addr),
    .rdata_o(index_rdata),
    .we_i   (index_we),
    .waddr_i(p1_addr_q),
    .wdata_i(index_wdata)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      p1_valid_q <= 1'b0;
      p1_pair_q <= '0;
      p1_class_ok_q <= 1'b0;
      p1_class_q <= '0;
      p1_addr_q <= '0;
      p1_index_valid_q <= '0;
    end else begin
      p1_valid_q <= take_i;
      if (take_i) begin
        p1_pair_q <= pair_i;
        p1_class_ok_q <= class_ok;
        p1_class_q <= class_idx;
        p1_addr_q <= pair_addr;
        p1_index_valid_q <= index_valid_q[pair_addr];
      end
    end
  end

  // the previous pair's index write lands in the cycle this pair read the word, so it is
  // taken from the forwarding register instead
  always_comb begin
    if (index_fwd_q && (index_fwd_addr_q == p1_addr_q)) begin
      p1_word = index_fwd_word_q;
      p1_word_valid = index_fwd_valid_q;
    end else begin
      p1_word = index_word_t'(index_rdata);
      p1_word_valid = p1_index_valid_q;
    end
    p1_entry = p1_word[p1_class_q];
  end

  // a hit must also match the cell, so overlapping cells never merge
  assign p1_candidate = p1_valid_q && (p1_pair_q.reason == SKIP_NONE) && p1_class_ok_q;
  assign p1_hit = p1_candidate && p1_word_valid[p1_class_q] &&
                  (p1_entry.cell_id == p1_pair_q.entry.cell_id[CELL_IDX_W-1:0]);
  assign p1_full = (decodes_i == DEC_CNT_W'(DECODE_COUNT));
  assign p1_new = p1_candidate && !p1_hit && !p1_full;

  // an entry held by a decode of another cell stays with it, and the pair is decoded on
  // its own, so the cell that created the entry keeps merging
  always_comb begin
    index_we = p1_new && !p1_word_valid[p1_class_q];
    index_wdata = p1_word;
    index_wdata[p1_class_q].cell_id = p1_pair_q.entry.cell_id[CELL_IDX_W-1:0];
    index_wdata[p1_class_q].dec_idx = DEC_IDX_W'(decodes_i);
    index_wvalid = p1_word_valid | (CLASS_COUNT'(1) << p1_class_q);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      index_valid_q <= '0;
      index_fwd_q <= 1'b0;
      index_fwd_addr_q <= '0;
      index_fwd_word_q <= '0;
      index_fwd_valid_q <= '0;
    end else begin
      index_fwd_q <= index_we && !clear_i;
      if (index_we) begin
        index_fwd_addr_q <= p1_addr_q;
        index_fwd_word_q <= index_wdata;
        index_fwd_valid_q <= index_wvalid;
      end
      if (clear_i) begin
        index_valid_q <= '0;
      end else if (index_we) begin
        index_valid_q[p1_addr_q][p1_class_q] <= 1'b1;
      end
    end
  end

  // decisions
  assign pair_done_o = p1_valid_q;
  assign new_o = p1_new;
  assign new_al_o = p1_pair_q.entry.al;
  assign new_idx_o = DEC_IDX_W'(decodes_i);
  assign merged_o = p1_hit;
  assign skip_valid_o = p1_valid_q && !p1_hit && !p1_new;
  assign list_full_o = p1_candidate && !p1_hit && p1_full;
  assign invalid_o = skip_valid_o && !list_full_o && (p1_pair_q.reason != SKIP_CCE_MISSING) &&
      (p1_pair_q.reason != SKIP_CELL_OVERLAP);

  always_comb begin
    skip_entry_o.cand = entry_cand(p1_pair_q.entry.cell_id, p1_pair_q.entry.al,
                                    p1_pair_q.entry.first_cce, p1_pair_q.entry.dci_size,
                                    p1_pair_q.entry.desc);
    skip_entry_o.cand_idx = p1_pair_q.cand_idx;
    skip_entry_o.size_sel = p1_pair_q.size_sel;
    skip_entry_o.pbch = p1_pair_q.entry.pbch;
    skip_entry_o.v = p1_pair_q.entry.v;
    if (p1_pair_q.reason != SKIP_NONE) begin
      skip_entry_o.reason = p1_pair_q.reason;
    end else if (!p1_class_ok_q) begin
      skip_entry_o.reason = SKIP_CLASS_BUDGET;
    end else begin
      skip_entry_o.reason = SKIP_LIST_FULL;
    end
  end

  // a hit reads the decode it joins
  assign dec_re_o = p1_hit;
  assign dec_raddr_o = p1_entry.dec_idx;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      p2_valid_q <= 1'b0;
      p2_hit_q <= 1'b0;
      p2_idx_q <= '0;
      p2_entry_q <= '0;
    end else begin
      p2_valid_q <= p1_hit || p1_new;
      if (p1_hit || p1_new) begin
        p2_hit_q <= p1_hit;
        p2_idx_q <= p1_hit ? p1_entry.dec_idx : DEC_IDX_W'(decodes_i);
        p2_entry_q <= p1_pair_q.entry;
      end
    end
  end

  // the decode written by the previous pair is forwarded, as the read missed that write
  assign p2_old = (dec_fwd_q && (dec_fwd_idx_q == p2_idx_q)) ? dec_fwd_data_q : dec_rdata_i;

  always_comb begin
    p2_new = p2_old;
    if (!p2_hit_q) begin
      p2_new.entry = p2_entry_q;
      p2_new.merge.desc_mask = '0;
      p2_new.merge.rnti_multi = '0;
      p2_new.merge.rnti_owner = {NUM_RNTI{p2_entry_q.desc}};
    end else begin
      p2_new.entry.rnti_mask = p2_old.entry.rnti_mask | p2_entry_q.rnti_mask;
      for (int r = 0; r < NUM_RNTI; r++) begin
        if (p2_entry_q.rnti_mask[r]) begin
          if (!p2_old.entry.rnti_mask[r]) begin
            p2_new.merge.rnti_owner[r] = p2_entry_q.desc;
          end else if (p2_old.merge.rnti_owner[r] != p2_entry_q.desc) begin
            p2_new.merge.rnti_multi[r] = 1'b1;
          end
        end
      end
    end
    p2_new.merge.desc_mask[p2_entry_q.desc[$clog2(NUM_DESC)-1:0]] = 1'b1;
  end

  assign dec_we_o = p2_valid_q;
  assign dec_waddr_o = p2_idx_q;
  assign dec_wdata_o = p2_new;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dec_fwd_q <= 1'b0;
      dec_fwd_idx_q <= '0;
      dec_fwd_data_q <= '0;
    end else begin
      dec_fwd_q <= p2_valid_q;
      if (p2_valid_q) begin
        dec_fwd_idx_q <= p2_idx_q;
        dec_fwd_data_q <= p2_new;
      end
    end
  end

  assign busy_o = p1_valid_q || p2_valid_q;

  `UMT_ASSERT(hit_same_key, p1_hit |-> p1_class_ok_q && (p1_pair_q.reason == SKIP_NONE))
  `UMT_ASSERT(one_outcome, p1_valid_q |-> $onehot({p1_hit, p1_new, skip_valid_o}))
  `UMT_ASSERT(hit_listed, p1_hit |-> DEC_CNT_W'(p1_entry.dec_idx) < decodes_i)
  `UMT_ASSERT(hit_same_pair, p2_valid_q && p2_hit_q |->
              (p2_old.entry.cell_id == p2_entry_q.cell_id) &&
              (p2_old.entry.first_cce == p2_entry_q.first_cce) &&
              (p2_old.entry.al == p2_entry_q.al) &&
              (p2_old.entry.dci_size == p2_entry_q.dci_size) &&
              (p2_old.entry.cinit == p2_entry_q.cinit))
  `UMT_ASSERT(merged_desc_later, p2_valid_q && p2_hit_q |-> p2_old.entry.desc <= p2_entry_q.desc)

endmodule
