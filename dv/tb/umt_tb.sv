`include "umt_slot_txn.svh"
`include "umt_axil_driver.svh"
`include "umt_axis_driver.svh"
`include "umt_axi_mem.svh"
`include "umt_case_reader.svh"
`include "umt_slot_seq.svh"
`include "umt_model.svh"
`include "umt_encoder.svh"
`include "umt_order_checker.svh"
`include "umt_sw_view.svh"
`include "umt_scoreboard.svh"
`include "umt_env.svh"
`include "umt_dir_tests.svh"
`include "umt_corner_tests.svh"
`include "umt_edge_tests.svh"
`include "umt_acc_tests.svh"
`include "umt_merge_tests.svh"
`include "umt_bank_end_tests.svh"
`include "umt_rand_slot.svh"
`include "umt_gap_tests.svh"
`include "umt_gap3_tests.svh"
`include "umt_gap2_tests.svh"
`include "umt_pbch_tests.svh"
`include "umt_tests.svh"

// engine instance of the decode-time probe
`ifndef UMT_ENGINE_PATH
`define UMT_ENGINE_PATH(e) dut.g_engine[e].u_engine
`endif

module umt_tb;
  import umt_pkg::*;

  localparam real CLOCK_PERIOD_NS = 1.74;
  localparam int ERROR_LIMIT = 1000;

  logic clk;
  logic rst_n;
  longint unsigned cycle;
  longint unsigned max_cycles;

  umt_axil_if axil_bus (
      .clk  (clk),
      .rst_n(rst_n)
  );
  umt_axil_if axil_seq (
      .clk  (clk),
      .rst_n(rst_n)
  );
  umt_axil_if axil_fw (
      .clk  (clk),
      .rst_n(rst_n)
  );
  umt_axis_if axis_bus (
      .clk  (clk),
      .rst_n(rst_n)
  );
  umt_axi_if axi_bus (
      .clk  (clk),
      .rst_n(rst_n)
  );
  umt_slot_if slot_bus (
      .clk  (clk),
      .rst_n(rst_n)
  );

  umt_top dut (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .slot_tick_i     (slot_bus.slot_tick),
      .irq_o           (slot_bus.irq),
      .s_axil_awvalid_i(axil_bus.awvalid),
      .s_axil_awready_o(axil_bus.awready),
      .s_axil_awaddr_i (axil_bus.awaddr),
      .s_axil_awprot_i (axil_bus.awprot),
      .s_axil_wvalid_i (axil_bus.wvalid),
      .s_axil_wready_o (axil_bus.wready),
      .s_axil_wdata_i  (axil_bus.wdata),
      .s_axil_wstrb_i  (axil_bus.wstrb),
      .s_axil_bvalid_o (axil_bus.bvalid),
      .s_axil_bready_i (axil_bus.bready),
      .s_axil_bresp_o  (axil_bus.bresp),
      .s_axil_arvalid_i(axil_bus.arvalid),
      .s_axil_arready_o(axil_bus.arready),
      .s_axil_araddr_i (axil_bus.araddr),
      .s_axil_arprot_i (axil_bus.arprot),
      .s_axil_rvalid_o (axil_bus.rvalid),
      .s_axil_rready_i (axil_bus.rready),
      .s_axil_rdata_o  (axil_bus.rdata),
      .s_axil_rresp_o  (axil_bus.rresp),
      .s_axis_tvalid_i (axis_bus.tvalid),
      .s_axis_tready_o (axis_bus.tready),
      .s_axis_tdata_i  (axis_bus.tdata),
      .s_axis_tuser_i  (axis_bus.tuser),
      .s_axis_tlast_i  (axis_bus.tlast),
      .m_axi_awvalid_o (axi_bus.awvalid),
      .m_axi_awready_i (axi_bus.awready),
      .m_axi_awid_o    (axi_bus.awid),
      .m_axi_awaddr_o  (axi_bus.awaddr),
      .m_axi_awlen_o   (axi_bus.awlen),
      .m_axi_awsize_o  (axi_bus.awsize),
      .m_axi_awburst_o (axi_bus.awburst),
      .m_axi_awcache_o (axi_bus.awcache),
      .m_axi_awprot_o  (axi_bus.awprot),
      .m_axi_wvalid_o  (axi_bus.wvalid),
      .m_axi_wready_i  (axi_bus.wready),
      .m_axi_wdata_o   (axi_bus.wdata),
      .m_axi_wstrb_o   (axi_bus.wstrb),
      .m_axi_wlast_o   (axi_bus.wlast),
      .m_axi_bvalid_i  (axi_bus.bvalid),
      .m_axi_bready_o  (axi_bus.bready),
      .m_axi_bid_i     (axi_bus.bid),
      .m_axi_bresp_i   (axi_bus.bresp)
  );

  // clock and cycle count
  initial begin
    clk = 1'b0;
    forever #(CLOCK_PERIOD_NS / 2) clk = ~clk;
  end

  always @(posedge clk) cycle <= cycle + 1;

  // axi4-lite interconnect, sequencer and firmware share the slave port
  typedef enum logic [1:0] {
    OWNER_NONE,
    OWNER_SEQ,
    OWNER_FW
  } owner_e;

  owner_e write_owner_q;
  owner_e read_owner_q;
  owner_e write_owner;
  owner_e read_owner;

  always_comb begin
    write_owner = write_owner_q;
    if (write_owner_q == OWNER_NONE) begin
      if (axil_seq.awvalid || axil_seq.wvalid) write_owner = OWNER_SEQ;
      else if (axil_fw.awvalid || axil_fw.wvalid) write_owner = OWNER_FW;
    end
    read_owner = read_owner_q;
    if (read_owner_q == OWNER_NONE) begin
      if (axil_seq.arvalid) read_owner = OWNER_SEQ;
      else if (axil_fw.arvalid) read_owner = OWNER_FW;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_owner_q <= OWNER_NONE;
      read_owner_q  <= OWNER_NONE;
    end else begin
      write_owner_q <= (axil_bus.bvalid && axil_bus.bready) ? OWNER_NONE : write_owner;
      read_owner_q  <= (axil_bus.rvalid && axil_bus.rready) ? OWNER_NONE : read_owner;
    end
  end

  always_comb begin
    axil_bus.awvalid = 1'b0;
    axil_bus.awaddr  = '0;
    axil_bus.awprot  = '0;
    axil_bus.wvalid  = 1'b0;
    axil_bus.wdata   = '0;
    axil_bus.wstrb   = '0;
    axil_bus.bready  = 1'b0;
    axil_bus.arvalid = 1'b0;
    axil_bus.araddr  = '0;
    axil_bus.arprot  = '0;
    axil_bus.rready  = 1'b0;
    case (write_owner)
      OWNER_SEQ: begin
        axil_bus.awvalid = axil_seq.awvalid;
        axil_bus.awaddr  = axil_seq.awaddr;
        axil_bus.awprot  = axil_seq.awprot;
        axil_bus.wvalid  = axil_seq.wvalid;
        axil_bus.wdata   = axil_seq.wdata;
        axil_bus.wstrb   = axil_seq.wstrb;
        axil_bus.bready  = axil_seq.bready;
      end
      OWNER_FW: begin
        axil_bus.awvalid = axil_fw.awvalid;
        axil_bus.awaddr  = axil_fw.awaddr;
        axil_bus.awprot  = axil_fw.awprot;
        axil_bus.wvalid  = axil_fw.wvalid;
        axil_bus.wdata   = axil_fw.wdata;
        axil_bus.wstrb   = axil_fw.wstrb;
        axil_bus.bready  = axil_fw.bready;
      end
      default: ;
    endcase
    case (read_owner)
      OWNER_SEQ: begin
        axil_bus.arvalid = axil_seq.arvalid;
        axil_bus.araddr  = axil_seq.araddr;
        axil_bus.arprot  = axil_seq.arprot;
        axil_bus.rready  = axil_seq.rready;
      end
      OWNER_FW: begin
        axil_bus.arvalid = axil_fw.arvalid;
        axil_bus.araddr  = axil_fw.araddr;
        axil_bus.arprot  = axil_fw.arprot;
        axil_bus.rready  = axil_fw.rready;
      end
      default: ;
    endcase
  end

  always_comb begin
    axil_seq.awready = (write_owner == OWNER_SEQ) && axil_bus.awready;
    axil_seq.wready = (write_owner == OWNER_SEQ) && axil_bus.wready;
    axil_seq.bvalid = (write_owner == OWNER_SEQ) && axil_bus.bvalid;
    axil_seq.bresp = axil_bus.bresp;
    axil_seq.arready = (read_owner == OWNER_SEQ) && axil_bus.arready;
    axil_seq.rvalid = (read_owner == OWNER_SEQ) && axil_bus.rvalid;
    axil_seq.rdata = axil_bus.rdata;
    axil_seq.rresp = axil_bus.rresp;
    axil_fw.awready = (write_owner == OWNER_FW) && axil_bus.awready;
    axil_fw.wready = (write_owner == OWNER_FW) && axil_bus.wready;
    axil_fw.bvalid = (write_owner == OWNER_FW) && axil_bus.bvalid;
    axil_fw.bresp = axil_bus.bresp;
    axil_fw.arready = (read_owner == OWNER_FW) && axil_bus.arready;
    axil_fw.rvalid = (read_owner == OWNER_FW) && axil_bus.rvalid;
    axil_fw.rdata = axil_bus.rdata;
    axil_fw.rresp = axil_bus.rresp;
  end

  // ports stay quiet in reset
  int unsigned reset_violations;
  always @(posedge clk) begin
    if (!rst_n) begin
      if (axil_bus.awready !== 1'b0 || axil_bus.wready !== 1'b0 || axil_bus.bvalid !== 1'b0 ||
          axil_bus.arready !== 1'b0 || axil_bus.rvalid !== 1'b0 || axis_bus.tready !== 1'b0 ||
          axi_bus.awvalid !== 1'b0 || axi_bus.wvalid !== 1'b0 || axi_bus.bready !== 1'b0) begin
        if (reset_violations == 0)
          $display("error: a ready or valid output is not low in reset at cycle %0d", cycle);
        reset_violations++;
      end
    end
  end

  // the stream port must be ready in every cycle with ENABLE set, from the cycle after the
  // CTRL write, because the demodulator shares the clock and a low cycle would lose LLRs. A
  // write that clears ENABLE may drop tready in its own cycle.
  logic ctrl_aw_seen;
  logic ctrl_w_seen;
  logic [AXIL_ADDR_W-1:0] ctrl_address;
  logic [AXIL_DATA_W-1:0] ctrl_data;
  logic [AXIL_DATA_W/8-1:0] ctrl_strobe;
  logic ctrl_write_done;
  logic stream_enabled;
  longint unsigned enabled_cycles;
  int unsigned stall_cycles;
  longint unsigned first_stall;

  always @(posedge clk) begin
    if (!rst_n) begin
      ctrl_aw_seen = 1'b0;
      ctrl_w_seen = 1'b0;
      stream_enabled = 1'b0;
    end else begin
      if (axil_bus.awvalid && axil_bus.awready) begin
        ctrl_aw_seen = 1'b1;
        ctrl_address = axil_bus.awaddr;
      end
      if (axil_bus.wvalid && axil_bus.wready) begin
        ctrl_w_seen = 1'b1;
        ctrl_data = axil_bus.wdata;
        ctrl_strobe = axil_bus.wstrb;
      end
      ctrl_write_done = ctrl_aw_seen && ctrl_w_seen && ctrl_address == REG_CTRL;
      if (stream_enabled && !ctrl_write_done) enabled_cycles++;
      if (stream_enabled && !ctrl_write_done && axis_bus.tready !== 1'b1) begin
        if (stall_cycles == 0) begin
          first_stall = cycle;
          $display("error: s_axis_tready_o is %b at cycle %0d with ENABLE set", axis_bus.tready,
                   cycle);
        end
        stall_cycles++;
      end
      if (ctrl_write_done && ctrl_strobe == 4'hF) stream_enabled = ctrl_data[0];
      if (ctrl_aw_seen && ctrl_w_seen) begin
        ctrl_aw_seen = 1'b0;
        ctrl_w_seen  = 1'b0;
      end
    end
  end

  // decode-time and verdict probes of every engine
  umt_decode_times decode_times = new();
  for (genvar e = 0; e < NUM_ENGINES; e++) begin : g_probe
    always @(posedge clk) begin
      if (rst_n && `UMT_ENGINE_PATH(e).decode_cycles_valid_q) begin
        decode_times.add(e, int'(`UMT_ENGINE_PATH(e).decode_cycles_q));
      end
      if (rst_n) begin
        if (slot_bus.slot_tick || `UMT_ENGINE_PATH(e).verdict_done) begin
          umt_job_log::verdict_cycle(e, slot_bus.slot_tick, `UMT_ENGINE_PATH(e).verdict_done,
                                    cycle);
        end
        if (`UMT_ENGINE_PATH(e).to_verdict) begin
          umt_job_log::verdict_start(e, `UMT_ENGINE_PATH(e).decode_job_q, cycle);
        end
      end
    end
  end
  `UMT_PERF_PROBE

  umt_job_monitor job_monitor (
      .clk  (clk),
      .rst_n(rst_n),
      .cycle(cycle)
  );

  // test
  umt_env env;
  umt_tests tests;
  string test_name;
  process watchdog_process;

  import "DPI-C" function void umt_error_limit(int limit);
  import "DPI-C" function int umt_error_count();

  initial begin
    umt_error_limit(ERROR_LIMIT);
    if (!$value$plusargs("UMT_TEST=%s", test_name)) test_name = "blind_slot";
    if (!$value$plusargs("UMT_MAX_CYCLES=%d", max_cycles)) max_cycles = 3_000_000;

    // a falling edge before the first clock, so the asynchronous reset acts on state that
    // starts random
    rst_n = 1'b1;
    #(CLOCK_PERIOD_NS / 4);
    rst_n = 1'b0;
    env   = new(axil_seq, axil_fw, axis_bus, axi_bus, slot_bus, decode_times);
    tests = new(env, test_name);
    fork
      env.start_bus_models();
    join_none
    fork
      tests.run();
      begin
        watchdog_process = process::self();
        watchdog();
      end
    join_any
    if (umt_error_count() != 0) tests.fail(assertion_failure());
    $display("stream port: %0d cycles with ENABLE set, tready low in %0d", enabled_cycles,
             stall_cycles);
    if (stall_cycles != 0)
      tests.fail($sformatf("s_axis_tready_o low in %0d cycles with ENABLE set, the first at cycle %0d",
                           stall_cycles, first_stall));
    tests.report(reset_violations);
    if (watchdog_process != null) watchdog_process.kill();
    env.stop();
    $finish;
  end

`ifndef UMT_COVERAGE
  import "DPI-C" function void umt_quick_exit();

  // the coverage build keeps the normal teardown, which writes its coverage file
  final umt_quick_exit();
`endif

  // the cycle limit, or the first failure that a driver or monitor reports
  task automatic watchdog();
    while (cycle < max_cycles && env.log.count == 0 && umt_error_count() == 0) @(posedge clk);
    if (env.log.count != 0) tests.fail(env.log.first);
    else if (umt_error_count() != 0) tests.fail(assertion_failure());
    else tests.fail($sformatf("watchdog after %0d cycles", cycle));
  endtask

  function automatic string assertion_failure();
    return $sformatf("%0d assertion or model errors by cycle %0d, the first %%Error line above",
                     umt_error_count(), cycle);
  endfunction

  // reset from the test, released at a random point of the clock phase's next edge
  task automatic apply_reset(int unsigned cycles);
    @(negedge clk);
    rst_n = 1'b0;
    repeat (cycles) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
  endtask

  initial begin
    wait (env != null);
    forever begin
      env.reset_request.get(env.reset_cycles);
      apply_reset(env.reset_cycles);
      env.reset_done.put(1);
    end
  end
endmodule
