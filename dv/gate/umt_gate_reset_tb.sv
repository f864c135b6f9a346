`timescale 1ns / 1ps

module umt_gate_reset_tb;
  localparam real CLOCK_PERIOD_NS = 1.74;
  localparam int PRE_RESET_CYCLES = 4;
  localparam int RESET_CYCLES = 16;
  localparam int CHECK_CYCLES = 200;
  localparam int CONTROL_COUNT = 10;

  logic clk;
  logic rst_n;

  logic irq;
  logic axil_awready;
  logic axil_wready;
  logic axil_bvalid;
  logic axil_arready;
  logic axil_rvalid;
  logic axis_tready;
  logic axi_awvalid;
  logic axi_wvalid;
  logic axi_bready;

  // inputs idle, readies of the block's masters high
  umt_top dut (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .slot_tick_i     (1'b0),
      .irq_o           (irq),
      .s_axil_awvalid_i(1'b0),
      .s_axil_awready_o(axil_awready),
      .s_axil_awaddr_i ('0),
      .s_axil_awprot_i ('0),
      .s_axil_wvalid_i (1'b0),
      .s_axil_wready_o (axil_wready),
      .s_axil_wdata_i  ('0),
      .s_axil_wstrb_i  ('0),
      .s_axil_bvalid_o (axil_bvalid),
      .s_axil_bready_i (1'b1),
      .s_axil_bresp_o  (),
      .s_axil_arvalid_i(1'b0),
      .s_axil_arready_o(axil_arready),
      .s_axil_araddr_i ('0),
      .s_axil_arprot_i ('0),
      .s_axil_rvalid_o (axil_rvalid),
      .s_axil_rready_i (1'b1),
      .s_axil_rdata_o  (),
      .s_axil_rresp_o  (),
      .s_axis_tvalid_i (1'b0),
      .s_axis_tready_o (axis_tready),
      .s_axis_tdata_i  ('0),
      .s_axis_tuser_i  ('0),
      .s_axis_tlast_i  (1'b0),
      .m_axi_awvalid_o (axi_awvalid),
      .m_axi_awready_i (1'b1),
      .m_axi_awid_o    (),
      .m_axi_awaddr_o  (),
      .m_axi_awlen_o   (),
      .m_axi_awsize_o  (),
      .m_axi_awburst_o (),
      .m_axi_awcache_o (),
      .m_axi_awprot_o  (),
      .m_axi_wvalid_o  (axi_wvalid),
      .m_axi_wready_i  (1'b1),
      .m_axi_wdata_o   (),
      .m_axi_wstrb_o   (),
      .m_axi_wlast_o   (),
      .m_axi_bvalid_i  (1'b0),
      .m_axi_bready_o  (axi_bready),
      .m_axi_bid_i     ('0),
      .m_axi_bresp_i   ('0)
  );

  wire [CONTROL_COUNT-1:0] control = {
    irq,
    axil_awready,
    axil_wready,
    axil_bvalid,
    axil_arready,
    axil_rvalid,
    axis_tready,
    axi_awvalid,
    axi_wvalid,
    axi_bready
  };

  // a valid or ready that must be low while the block is in reset
  wire [CONTROL_COUNT-1:0] quiet_in_reset = 10'b01_1111_1111;

  string names[CONTROL_COUNT] = '{
      "irq_o",
      "s_axil_awready_o",
      "s_axil_wready_o",
      "s_axil_bvalid_o",
      "s_axil_arready_o",
      "s_axil_rvalid_o",
      "s_axis_tready_o",
      "m_axi_awvalid_o",
      "m_axi_wvalid_o",
      "m_axi_bready_o"
  };

  initial begin
    clk = 1'b0;
    forever #(CLOCK_PERIOD_NS / 2) clk = ~clk;
  end

  int errors;
  int unknown_before;

  task automatic check(string phase, int cycle, logic [CONTROL_COUNT-1:0] must_be_low);
    for (int i = 0; i < CONTROL_COUNT; i++) begin
      int bit_index = CONTROL_COUNT - 1 - i;
      if (control[bit_index] !== 1'b0 && control[bit_index] !== 1'b1) begin
        if (errors < 20) $display("error: %s is %b %s, cycle %0d", names[i], control[bit_index], phase, cycle);
        errors++;
      end else if (must_be_low[bit_index] && control[bit_index] !== 1'b0) begin
        if (errors < 20) $display("error: %s is high %s, cycle %0d", names[i], phase, cycle);
        errors++;
      end
    end
  endtask

  // every flop starts unknown; the reset falls only after a few clocks
  initial begin
    errors = 0;
    rst_n  = 1'b1;
    repeat (PRE_RESET_CYCLES) @(posedge clk);
    unknown_before = 0;
    for (int i = 0; i < CONTROL_COUNT; i++) if (control[i] !== 1'b0 && control[i] !== 1'b1) unknown_before++;
    $display("%0d of %0d control outputs unknown before reset", unknown_before, CONTROL_COUNT);

    @(negedge clk);
    rst_n = 1'b0;
    repeat (RESET_CYCLES) begin
      @(negedge clk);
      check("in reset", 0, quiet_in_reset);
    end
    rst_n = 1'b1;
    for (int cycle = 1; cycle <= CHECK_CYCLES; cycle++) begin
      @(negedge clk);
      check("after reset", cycle, '0);
    end

    if (errors == 0)
      $display("TEST gate_reset PASSED: %0d control outputs known in reset and %0d cycles after it",
               CONTROL_COUNT, CHECK_CYCLES);
    else $display("TEST gate_reset FAILED: %0d unknown or active control outputs", errors);
    $finish;
  end
endmodule
