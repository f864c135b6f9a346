`ifndef UMT_AXI_MEM_SVH
`define UMT_AXI_MEM_SVH

class umt_axi_record;
  logic [umt_pkg::AXI_ADDR_W-1:0] address;
  logic [umt_pkg::REC_W-1:0] data;
  logic [1:0] resp;
  longint unsigned cycle;
endclass

class umt_axi_mem;
  virtual umt_axi_if vif;

  byte unsigned mem[logic [umt_pkg::AXI_ADDR_W-1:0]];

  // ready percentages, response latency and a full stall
  int unsigned aw_ready_percent = 70;
  int unsigned w_ready_percent = 70;
  int unsigned min_resp_delay = 0;
  int unsigned max_resp_delay = 6;
  bit stall;

  // ends run at the next clock
  bit stop;

  // error injection by burst or beat ordinal, counted from the last reset
  bit error_burst[int unsigned];
  bit error_beat[int unsigned];
  logic [1:0] error_resp = umt_pkg::AXI_RESP_SLVERR;

  // ring window for the burst check, off while ring_records is 0
  logic [umt_pkg::AXI_ADDR_W-1:0] ring_base;
  int unsigned ring_records;

  // written records in response order
  mailbox #(umt_axi_record) records;
  int unsigned protocol_errors;
  string first_protocol_error;
  umt_error_log log;
  int unsigned num_bursts;
  int unsigned num_beats;
  longint unsigned cycle;

  typedef struct {
    logic [umt_pkg::AXI_ADDR_W-1:0] address;
    logic [7:0] len;
    int unsigned ordinal;
  } aw_t;

  typedef struct {
    logic [umt_pkg::AXI_DATA_W-1:0] data[$];
    bit error;
  } w_burst_t;

  typedef struct {
    longint unsigned due;
    logic [1:0] resp;
    umt_axi_record recs[$];
  } b_t;

  local aw_t aw_queue[$];
  local w_burst_t w_queue[$];
  local w_burst_t w_open;
  local b_t b_queue[$];
  local int unsigned aw_count;
  local int unsigned beat_count;

  // last cycle's master outputs for the stability check
  local logic prev_awvalid;
  local logic prev_awready;
  local logic [umt_pkg::AXI_ADDR_W-1:0] prev_awaddr;
  local logic [7:0] prev_awlen;
  local logic prev_wvalid;
  local logic prev_wready;
  local logic [umt_pkg::AXI_DATA_W-1:0] prev_wdata;
  local logic prev_wlast;

  function new(virtual umt_axi_if bus);
    vif = bus;
    records = new();
  endfunction

  local function void fail(string text);
    protocol_errors++;
    if (first_protocol_error == "") first_protocol_error = text;
    umt_report_error(log, "axi write port", text);
  endfunction

  function void clear_state();
    aw_queue.delete();
    w_queue.delete();
    w_open.data.delete();
    w_open.error = 1'b0;
    b_queue.delete();
    aw_count = 0;
    beat_count = 0;
    prev_awvalid = 1'b0;
    prev_wvalid = 1'b0;
  endfunction

  function logic [umt_pkg::REC_W-1:0] read_record(logic [umt_pkg::AXI_ADDR_W-1:0] address);
    logic [umt_pkg::REC_W-1:0] value;
    for (int i = 0; i < umt_pkg::REC_BYTES; i++) begin
      logic [umt_pkg::AXI_ADDR_W-1:0] byte_address;
      byte_address  = address + umt_pkg::AXI_ADDR_W'(i);
      value[i*8+:8] = mem.exists(byte_address) ? mem[byte_address] : 8'h00;
    end
    return value;
  endfunction

  // a nonblocking write from a class runs as a forked process in Verilator 5.052, so the
  // ready and response outputs are written only when they change
  task automatic run();
    logic aw_ready;
    logic w_ready;
    vif.awready <= 1'b0;
    vif.wready  <= 1'b0;
    vif.bvalid  <= 1'b0;
    vif.bid     <= '0;
    vif.bresp   <= '0;
    clear_state();
    while (!stop) begin
      @(posedge vif.clk);
      cycle++;
      if (!vif.rst_n) begin
        check_reset();
        clear_state();
        vif.awready <= 1'b0;
        vif.wready  <= 1'b0;
        vif.bvalid  <= 1'b0;
        continue;
      end
      monitor();
      accept();
      respond();
      aw_ready = !stall && ($urandom_range(99, 0) < aw_ready_percent);
      w_ready  = !stall && ($urandom_range(99, 0) < w_ready_percent);
      if (vif.awready !== aw_ready) vif.awready <= aw_ready;
      if (vif.wready !== w_ready) vif.wready <= w_ready;
    end
  endtask

  local function void check_reset();
    if (vif.awvalid !== 1'b0 || vif.wvalid !== 1'b0 || vif.bready !== 1'b0) begin
      fail("valid or ready not low in reset");
    end
  endfunction

  local function void monitor();
    if ($isunknown(vif.awvalid) || $isunknown(vif.wvalid) || $isunknown(vif.bready)) begin
      fail("unknown handshake signal");
    end
    if (prev_awvalid && !prev_awready) begin
      if (!vif.awvalid) fail("awvalid dropped before awready");
      else if (vif.awaddr !== prev_awaddr || vif.awlen !== prev_awlen) begin
        fail("aw payload changed while stalled");
      end
    end
    if (prev_wvalid && !prev_wready) begin
      if (!vif.wvalid) fail("wvalid dropped before wready");
      else if (vif.wdata !== prev_wdata || vif.wlast !== prev_wlast) begin
        fail("w payload changed while stalled");
      end
    end
    prev_awvalid = vif.awvalid;
    prev_awready = vif.awready;
    prev_awaddr  = vif.awaddr;
    prev_awlen   = vif.awlen;
    prev_wvalid  = vif.wvalid;
    prev_wready  = vif.wready;
    prev_wdata   = vif.wdata;
    prev_wlast   = vif.wlast;
  endfunction

  local function void check_aw();
    int unsigned bytes;
    bytes = (int'(vif.awlen) + 1) * umt_pkg::AXI_STRB_W;
    if (vif.awid !== '0) fail($sformatf("awid %0h", vif.awid));
    if (vif.awsize !== 3'd4) fail($sformatf("awsize %0d", vif.awsize));
    if (vif.awburst !== 2'b01) fail($sformatf("awburst %0b", vif.awburst));
    if (vif.awcache !== 4'b0011) fail($sformatf("awcache %0b", vif.awcache));
    if (vif.awprot !== 3'b000) fail($sformatf("awprot %0b", vif.awprot));
    if (vif.awaddr[4:0] !== 5'd0) fail($sformatf("awaddr %h not record aligned", vif.awaddr));
    if (vif.awlen[0] !== 1'b1 || vif.awlen > 8'(2 * umt_pkg::MAX_BURST_RECS - 1)) begin
      fail($sformatf("awlen %0d is not one to four records", vif.awlen));
    end
    if (int'(vif.awaddr[11:0]) + bytes > 4096) begin
      fail($sformatf("burst at %h of %0d bytes crosses 4 KB", vif.awaddr, bytes));
    end
    if (ring_records != 0) begin
      longint unsigned offset;
      offset = longint'(vif.awaddr) - longint'(ring_base);
      if (vif.awaddr < ring_base || offset + longint'(bytes) > longint'(ring_records) * umt_pkg::REC_BYTES) begin
        fail($sformatf("burst at %h of %0d bytes leaves the ring", vif.awaddr, bytes));
      end
    end
  endfunction

  local function void accept();
    if (vif.awvalid && vif.awready) begin
      aw_t aw;
      check_aw();
      aw.address = vif.awaddr;
      aw.len = vif.awlen;
      aw.ordinal = aw_count;
      aw_count++;
      aw_queue.push_back(aw);
      num_bursts++;
    end
    if (vif.wvalid && vif.wready) begin
      if (vif.wstrb !== '1) fail($sformatf("wstrb %h", vif.wstrb));
      w_open.data.push_back(vif.wdata);
      if (error_beat.exists(beat_count)) w_open.error = 1'b1;
      beat_count++;
      num_beats++;
      if (vif.wlast) begin
        w_queue.push_back(w_open);
        w_open.data.delete();
        w_open.error = 1'b0;
      end else if (w_open.data.size() > 2 * umt_pkg::MAX_BURST_RECS) begin
        fail("burst longer than four records without wlast");
      end
    end
    while (aw_queue.size() != 0 && w_queue.size() != 0) begin
      aw_t aw;
      w_burst_t w;
      b_t b;
      aw = aw_queue.pop_front();
      w  = w_queue.pop_front();
      if (w.data.size() != int'(aw.len) + 1) begin
        fail($sformatf("burst at %h has %0d beats for awlen %0d", aw.address, w.data.size(), aw.len
             ));
      end
      b.resp = (w.error || error_burst.exists(aw.ordinal)) ? error_resp : umt_pkg::AXI_RESP_OKAY;
      b.due  = cycle + longint'($urandom_range(max_resp_delay, min_resp_delay));
      for (int beat = 0; beat + 1 < w.data.size(); beat += 2) begin
        umt_axi_record rec;
        rec = new();
        rec.address = aw.address + umt_pkg::AXI_ADDR_W'(beat * umt_pkg::AXI_STRB_W);
        rec.data = {w.data[beat+1], w.data[beat]};
        rec.resp = b.resp;
        b.recs.push_back(rec);
        if (b.resp == umt_pkg::AXI_RESP_OKAY) begin
          for (int i = 0; i < umt_pkg::REC_BYTES; i++) begin
            mem[rec.address+umt_pkg::AXI_ADDR_W'(i)] = rec.data[i*8+:8];
          end
        end
      end
      b_queue.push_back(b);
    end
  endfunction

  local function void respond();
    if (vif.bvalid && vif.bready) begin
      b_t b;
      b = b_queue.pop_front();
      foreach (b.recs[i]) begin
        b.recs[i].cycle = cycle;
        void'(records.try_put(b.recs[i]));
      end
    end
    if (b_queue.size() != 0 && b_queue[0].due <= cycle) begin
      if (vif.bvalid !== 1'b1) vif.bvalid <= 1'b1;
      if (vif.bresp !== b_queue[0].resp) vif.bresp <= b_queue[0].resp;
    end else if (vif.bvalid !== 1'b0) begin
      vif.bvalid <= 1'b0;
      vif.bresp  <= 'x;
    end
  endfunction
endclass

`endif
