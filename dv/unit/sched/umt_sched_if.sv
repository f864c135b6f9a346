interface umt_sched_if (
    input logic clk
);
  import umt_pkg::*;

  logic rst_n;
  logic slot_tick;
  logic enable;

  // registers side
  logic act_valid;
  slot_t act_slot;
  logic late_valid;
  slot_t late_slot;
  logic [DESC_W-1:0] desc_idx;
  desc_t desc;
  logic [CAND_W-1:0] cand_idx;
  cand_t cand;
  logic [NUM_RNTI_SETS-1:0][NUM_RNTI-1:0] rnti_set;
  rnti_entry_t [NUM_RNTI-1:0] rnti_pool;
  screen_cfg_t screen;

  // active RNTI tables, registered by the register block a cycle after they change
  logic [NUM_RNTI_SETS-1:0][NUM_RNTI-1:0] rnti_set_table;
  rnti_entry_t [NUM_RNTI-1:0] rnti_pool_table;

  // active tables; the register block reads a descriptor combinationally and registers
  // the candidate read
  desc_t desc_table[NUM_DESC];
  cand_t cand_table[NUM_CAND];

  // decode bank
  coreset_t [NUM_CELLS-1:0] dec_coreset;
  logic [BANK_CCES-1:0] cce_valid;
  logic [BANK_CCES-1:0] cce_zero;
  logic [BANK_CCES-1:0] cce_sat;

  // engines
  logic [NUM_ENGINES-1:0] job_valid;
  job_t job;
  logic [NUM_ENGINES-1:0] job_ready;
  logic abort;
  logic [NUM_ENGINES-1:0][2:0] report_valid;
  report_t [NUM_ENGINES-1:0][2:0] report;

  // records and status
  logic rec_valid;
  logic rec_ready;
  rec_t rec;
  slot_t cur_slot;
  logic cur_slot_valid;
  logic [NUM_ERR-1:0] err_set;
  logic abort_rec;
  logic overrun;
  logic busy;

  always_comb begin
    desc = '0;
    if (int'(desc_idx) < NUM_DESC) desc = desc_table[desc_idx];
  end

  always_ff @(posedge clk) begin
    cand <= '0;
    if (int'(cand_idx) < NUM_CAND) cand <= cand_table[cand_idx];
    rnti_set  <= rnti_set_table;
    rnti_pool <= rnti_pool_table;
  end
endinterface
