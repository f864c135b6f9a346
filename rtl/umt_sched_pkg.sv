package umt_sched_pkg;
  import umt_pkg::*;

  localparam int unsigned NUM_CTX = 2;
  localparam int unsigned NUM_AL = 5;
  localparam int unsigned NUM_CLASSES = 8;
  localparam int unsigned FIELD_W = 10;
  localparam int unsigned CELL_IDX_W = (NUM_CELLS > 1) ? $clog2(NUM_CELLS) : 1;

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
    logic pbch;
    logic [V_W-1:0] v;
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
    logic [FIELD_W-1:0] decodes;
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

endpackage
