package umt_fv_pkg;
  import umt_pkg::*;

  // merge key of a decode
  typedef struct packed {
    logic [CELL_W-1:0] cell_id;
    logic [CCE_W-1:0] first_cce;
    al_e al;
    logic [A_W-1:0] dci_size;
    logic [CINIT_W-1:0] cinit;
  } cand_key_t;

endpackage
