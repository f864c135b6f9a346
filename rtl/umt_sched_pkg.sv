package umt_sched_pkg;
  import umt_pkg::*;

  localparam int unsigned NUM_CTX = 2;
  localparam int unsigned NUM_AL = 5;
  localparam int unsigned NUM_CLASSES = 8;
  localparam int unsigned CLASS_W = $clog2(NUM_CLASSES);
  localparam int unsigned DEC_CNT_W = $clog2(NUM_DECODES + 1);
  localparam int unsigned DEC_IDX_W = $clog2(NUM_DECODES);
  localparam int unsigned FIELD_W = 10;
  localparam int unsigned CELL_IDX_W = (NUM_CELLS > 1) ? $clog2(NUM_CELLS) : 1;
  localparam int unsigned SKIP_DEPTH = 4 * NUM_CAND;
  localparam int unsigned SKIP_CNT_W = $clog2(SKIP_DEPTH + 1);

  // merge index: one word per (global first cce, al), one entry per class in each word
  localparam int unsigned INDEX_WORDS = BANK_CCES + BANK_CCES / 2 + BANK_CCES / 4 +
                                        BANK_CCES / 8 + BANK_CCES / 16;
  localparam int unsigned INDEX_ADDR_W = $clog2(INDEX_WORDS);

  typedef struct packed {
    logic [CELL_IDX_W-1:0] cell_id;
    logic [DEC_IDX_W-1:0] dec_idx;
  } index_entry_t;

  typedef index_entry_t [NUM_CLASSES-1:0] index_word_t;

  // fields that later pairs of the same decode update
  typedef struct packed {
    logic [NUM_DESC-1:0] desc_mask;
    logic [NUM_RNTI-1:0] rnti_multi;
    logic [NUM_RNTI-1:0][DESC_W-1:0] rnti_owner;
  } merge_info_t;

  // decode list word
  typedef struct packed {
    dec_entry_t entry;
    merge_info_t merge;
  } decode_t;

  typedef struct packed {
    rec_cand_t cand;
    logic [CAND_W-1:0] cand_idx;
    logic size_sel;
    skip_e reason;
  } skip_entry_t;

  typedef enum logic [2:0] {
    CTX_FREE,
    CTX_START,
    CTX_ENUM,
    CTX_RUN,
    CTX_CLOSE,
    CTX_EMIT
  } ctx_state_e;

  // slot-end fields of one context
  typedef struct packed {
    slot_t slot;
    logic no_tables;
    logic enum_cut;
    logic budget;
    logic deadline;
    logic [DEC_CNT_W-1:0] decodes;
    logic [FIELD_W-1:0] skips;
    logic [FIELD_W-1:0] pairs;
    logic [FIELD_W-1:0] merged;
  } ctx_counts_t;

  function automatic rec_cand_t entry_cand(logic [CELL_W-1:0] cell_id, al_e al,
                                           logic [CCE_W-1:0] first_cce,
                                           logic [A_W-1:0] dci_size, logic [DESC_W-1:0] desc);
    rec_cand_t cand;
    cand.cell_id = cell_id;
    cand.al = al;
    cand.first_cce = first_cce;
    cand.dci_size = dci_size;
    cand.desc = desc;
    return cand;
  endfunction

  // first word of each aggregation level in the merge index
  function automatic logic [INDEX_ADDR_W-1:0] index_addr(al_e al, logic [CCE_W-1:0] global_cce);
    logic [INDEX_ADDR_W-1:0] base;
    case (al)
      AL1: base = INDEX_ADDR_W'(0);
      AL2: base = INDEX_ADDR_W'(BANK_CCES);
      AL4: base = INDEX_ADDR_W'(BANK_CCES + BANK_CCES / 2);
      AL8: base = INDEX_ADDR_W'(BANK_CCES + BANK_CCES / 2 + BANK_CCES / 4);
      default: base = INDEX_ADDR_W'(BANK_CCES + BANK_CCES / 2 + BANK_CCES / 4 + BANK_CCES / 8);
    endcase
    return base + INDEX_ADDR_W'(global_cce >> al);
  endfunction

endpackage
