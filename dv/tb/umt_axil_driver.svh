`ifndef UMT_AXIL_DRIVER_SVH
`define UMT_AXIL_DRIVER_SVH

class umt_axil_driver;
  virtual umt_axil_if vif;

  // random delays in cycles before each valid or ready
  int unsigned max_valid_delay = 3;
  int unsigned max_ready_delay = 2;
  bit aborted;
  int unsigned num_aborts;
  int unsigned num_slverr;
  umt_error_log log;

  function new(virtual umt_axil_if bus);
    vif = bus;
  endfunction

  task automatic init();
    vif.awvalid <= 1'b0;
    vif.awaddr  <= '0;
    vif.awprot  <= '0;
    vif.wvalid  <= 1'b0;
    vif.wdata   <= '0;
    vif.wstrb   <= '0;
    vif.bready  <= 1'b0;
    vif.arvalid <= 1'b0;
    vif.araddr  <= '0;
    vif.arprot  <= '0;
    vif.rready  <= 1'b0;
  endtask

  // waits up to the given cycles, returns 0 when reset cut in
  local task automatic idle(int unsigned cycles, output bit ok);
    ok = 1'b1;
    repeat (cycles) begin
      @(posedge vif.clk or negedge vif.rst_n);
      if (!vif.rst_n) begin
        ok = 1'b0;
        return;
      end
    end
  endtask

  // write with AW and W driven from one loop after independent random delays, so either
  // may lead; the driver forks nothing, so a sequence that calls it can be stopped safely
  task automatic write(input logic [umt_pkg::AXIL_ADDR_W-1:0] address,
                       input logic [umt_pkg::AXIL_DATA_W-1:0] data, output logic [1:0] resp,
                       input logic [3:0] strobe = 4'hF);
    int unsigned aw_delay;
    int unsigned w_delay;
    bit aw_done;
    bit w_done;
    bit ok;
    aborted = 1'b0;
    resp = 'x;
    wait (vif.rst_n);
    aw_delay = $urandom_range(max_valid_delay, 0);
    w_delay = $urandom_range(max_valid_delay, 0);
    aw_done = 1'b0;
    w_done = 1'b0;
    ok = 1'b1;

    // address and data channels
    while (!(aw_done && w_done)) begin
      if (!aw_done && aw_delay == 0) begin
        vif.awvalid <= 1'b1;
        vif.awaddr  <= address;
        vif.awprot  <= 3'($urandom);
      end
      if (!w_done && w_delay == 0) begin
        vif.wvalid <= 1'b1;
        vif.wdata  <= data;
        vif.wstrb  <= strobe;
      end
      @(posedge vif.clk or negedge vif.rst_n);
      if (!vif.rst_n) begin
        ok = 1'b0;
        break;
      end
      if (!aw_done) begin
        if (aw_delay != 0) begin
          aw_delay--;
        end else if (vif.awready) begin
          aw_done = 1'b1;
          vif.awvalid <= 1'b0;
          vif.awaddr  <= 'x;
        end
      end
      if (!w_done) begin
        if (w_delay != 0) begin
          w_delay--;
        end else if (vif.wready) begin
          w_done = 1'b1;
          vif.wvalid <= 1'b0;
          vif.wdata  <= 'x;
        end
      end
    end

    // response
    if (ok) idle($urandom_range(max_ready_delay, 0), ok);
    if (ok) begin
      vif.bready <= 1'b1;
      do begin
        @(posedge vif.clk or negedge vif.rst_n);
        if (!vif.rst_n) begin
          ok = 1'b0;
          break;
        end
      end while (!vif.bvalid);
      if (ok) resp = vif.bresp;
      vif.bready <= 1'b0;
    end
    if (!ok) begin
      init();
      aborted = 1'b1;
      num_aborts++;
    end else if (resp != umt_pkg::AXI_RESP_OKAY) begin
      num_slverr++;
    end
  endtask

  task automatic read(input logic [umt_pkg::AXIL_ADDR_W-1:0] address,
                      output logic [umt_pkg::AXIL_DATA_W-1:0] data, output logic [1:0] resp);
    bit ok;
    aborted = 1'b0;
    data = 'x;
    resp = 'x;
    wait (vif.rst_n);
    idle($urandom_range(max_valid_delay, 0), ok);
    if (ok) begin
      vif.arvalid <= 1'b1;
      vif.araddr  <= address;
      vif.arprot  <= 3'($urandom);
      do begin
        @(posedge vif.clk or negedge vif.rst_n);
        if (!vif.rst_n) begin
          ok = 1'b0;
          break;
        end
      end while (!vif.arready);
      vif.arvalid <= 1'b0;
      vif.araddr  <= 'x;
    end
    if (ok) idle($urandom_range(max_ready_delay, 0), ok);
    if (ok) begin
      vif.rready <= 1'b1;
      do begin
        @(posedge vif.clk or negedge vif.rst_n);
        if (!vif.rst_n) begin
          ok = 1'b0;
          break;
        end
      end while (!vif.rvalid);
      if (ok) begin
        data = vif.rdata;
        resp = vif.rresp;
      end
      vif.rready <= 1'b0;
    end
    if (!ok) begin
      init();
      aborted = 1'b1;
      num_aborts++;
    end else if (resp != umt_pkg::AXI_RESP_OKAY) begin
      num_slverr++;
    end
  endtask

  // write that must succeed
  task automatic write_ok(logic [umt_pkg::AXIL_ADDR_W-1:0] address,
                          logic [umt_pkg::AXIL_DATA_W-1:0] data);
    logic [1:0] resp;
    write(address, data, resp);
    if (!aborted && resp !== umt_pkg::AXI_RESP_OKAY) begin
      umt_report_error(log, "axi4-lite", $sformatf(
                       "write %04h = %08h answered %0b", address, data, resp));
    end
  endtask

  task automatic read_ok(input logic [umt_pkg::AXIL_ADDR_W-1:0] address,
                         output logic [umt_pkg::AXIL_DATA_W-1:0] data);
    logic [1:0] resp;
    read(address, data, resp);
    if (!aborted && resp !== umt_pkg::AXI_RESP_OKAY) begin
      umt_report_error(log, "axi4-lite", $sformatf("read %04h answered %0b", address, resp));
    end
  endtask
endclass

`endif
