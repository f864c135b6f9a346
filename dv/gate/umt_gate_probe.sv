// the testbench's probes name rtl signals inside the block; in the netlist the job
// handshake is read at the ports of the scheduler instance, and the engine's decode-time
// and verdict probes, whose registers the netlist renames, read zero
`define UMT_SCHED_JOB_PATH umt_tb.u_gate_probe
`define UMT_ENGINE_PATH(e) umt_tb.u_gate_probe

module umt_gate_probe
  import umt_pkg::*;
();
  logic [NUM_ENGINES-1:0] job_valid;
  logic [NUM_ENGINES-1:0] job_ready;
  job_t job;

  assign job_valid = umt_tb.dut.u_sched.job_valid_o;
  assign job_ready = umt_tb.dut.u_sched.job_ready_i;
  assign job = umt_tb.dut.u_sched.job_o;

  logic decode_cycles_valid_q;
  logic [31:0] decode_cycles_q;
  logic verdict_done;
  logic to_verdict;
  job_t decode_job_q;

  assign decode_cycles_valid_q = 1'b0;
  assign decode_cycles_q = '0;
  assign verdict_done = 1'b0;
  assign to_verdict = 1'b0;
  assign decode_job_q = '0;
endmodule

bind umt_tb umt_gate_probe u_gate_probe ();
