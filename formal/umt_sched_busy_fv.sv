module umt_sched_busy_fv
  import umt_pkg::*;
  import umt_sched_pkg::*;
#(
  parameter int unsigned DESC_COUNT = NUM_DESC,
  parameter int unsigned CAND_COUNT = NUM_CAND,
  parameter int unsigned DECODE_COUNT = NUM_DECODES,
  parameter int unsigned CCE_COUNT = BANK_CCES,
  parameter int unsigned CLASS_COUNT = NUM_CLASSES
) (
  input logic clk_i,
  input logic rst_ni,
  input logic slot_tick_i,
  input logic enable_i,
  input logic act_valid_i,
  input slot_t act_slot_i,
  input logic late_valid_i,
  input slot_t late_slot_i,
  input desc_t desc_i,
  input cand_t cand_i,
  input logic [NUM_RNTI_SETS-1:0][NUM_RNTI-1:0] rnti_set_i,
  input rnti_entry_t [NUM_RNTI-1:0] rnti_pool_i,
  input screen_cfg_t screen_i,
  input coreset_t [NUM_CELLS-1:0] dec_coreset_i,
  input logic [CCE_COUNT-1:0] cce_valid_i,
  input logic [CCE_COUNT-1:0] cce_zero_i,
  input logic [CCE_COUNT-1:0] cce_sat_i,
  input logic [NUM_ENGINES-1:0] job_ready_i,
  input logic [NUM_ENGINES-1:0][2:0] report_valid_i,
  input report_t [NUM_ENGINES-1:0][2:0] report_i,
  input logic rec_ready_i,

  // every port of the scheduler but busy_o, kept visible for the fan-out check
  output logic [DESC_W-1:0] desc_idx_o,
  output logic [CAND_W-1:0] cand_idx_o,
  output logic [NUM_ENGINES-1:0] job_valid_o,
  output job_t job_o,
  output logic abort_o,
  output logic rec_valid_o,
  output rec_t rec_o,
  output slot_t cur_slot_o,
  output logic cur_slot_valid_o,
  output logic [NUM_ERR-1:0] err_set_o,
  output logic abort_rec_o,
  output logic overrun_o
);

  logic busy;

  umt_sched_mutant #(
    .DESC_COUNT  (DESC_COUNT),
    .CAND_COUNT  (CAND_COUNT),
    .DECODE_COUNT(DECODE_COUNT),
    .CCE_COUNT   (CCE_COUNT),
    .CLASS_COUNT (CLASS_COUNT)
  ) u_dut (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .slot_tick_i     (slot_tick_i),
    .enable_i        (enable_i),
    .act_valid_i     (act_valid_i),
    .act_slot_i      (act_slot_i),
    .late_valid_i    (late_valid_i),
    .late_slot_i     (late_slot_i),
    .desc_idx_o      (desc_idx_o),
    .desc_i          (desc_i),
    .cand_idx_o      (cand_idx_o),
    .cand_i          (cand_i),
    .rnti_set_i      (rnti_set_i),
    .rnti_pool_i     (rnti_pool_i),
    .screen_i        (screen_i),
    .dec_coreset_i   (dec_coreset_i),
    .cce_valid_i     (cce_valid_i),
    .cce_zero_i      (cce_zero_i),
    .cce_sat_i       (cce_sat_i),
    .job_valid_o     (job_valid_o),
    .job_o           (job_o),
    .job_ready_i     (job_ready_i),
    .abort_o         (abort_o),
    .report_valid_i  (report_valid_i),
    .report_i        (report_i),
    .rec_valid_o     (rec_valid_o),
    .rec_ready_i     (rec_ready_i),
    .rec_o           (rec_o),
    .cur_slot_o      (cur_slot_o),
    .cur_slot_valid_o(cur_slot_valid_o),
    .err_set_o       (err_set_o),
    .abort_rec_o     (abort_rec_o),
    .overrun_o       (overrun_o),
    .busy_o          (busy)
  );

`include "umt_fv_reset.svh"

  // busy as the unchanged merge stage and scheduler compute it, on the mutated copy's state
  logic merge_busy;
  logic busy_unchanged;

  assign merge_busy = u_dut.u_merge.p1_valid_q || u_dut.u_merge.p2_valid_q ||
                      u_dut.u_merge.p3_valid_q;
  assign busy_unchanged = (|u_dut.ctx_live) || u_dut.enum_busy || merge_busy || rec_valid_o ||
                          u_dut.close_active;

  merge_live_a : assert property (@(posedge clk_i) !merge_busy || (|u_dut.ctx_live));
  busy_a : assert property (@(posedge clk_i) busy == busy_unchanged);

  // the mutated merge busy differs from the unchanged one
  busy_apart_r : cover property (@(posedge clk_i) rst_ni && merge_busy && !u_dut.merge_busy);

endmodule
