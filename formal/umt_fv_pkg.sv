package umt_fv_pkg;
  import umt_pkg::*;

  // merge key of a decode
  typedef struct packed {
    logic pbch;
    logic [CELL_W-1:0] cell_id;
    logic [CCE_W-1:0] first_cce;
    al_e al;
    logic [A_W-1:0] dci_size;
    logic [CINIT_W-1:0] cinit;
    logic [V_W-1:0] v;
  } cand_key_t;

  function automatic cand_key_t key_of(dec_entry_t entry);
    return '{pbch: entry.pbch, cell_id: entry.cell_id, first_cce: entry.first_cce, al: entry.al,
             dci_size: entry.dci_size, cinit: entry.cinit, v: entry.v};
  endfunction

endpackage
