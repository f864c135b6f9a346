`ifndef UMT_DIR_TESTS_SVH
`define UMT_DIR_TESTS_SVH

class umt_dir_tests;
  umt_env env;
  virtual umt_axil_if bus;
  virtual umt_axil_if fw_bus;
  virtual umt_axis_if stream;
  virtual umt_axi_if wr_bus;
  virtual umt_slot_if sif;

  bit failed;
  string reason;
  string build;

  localparam int unsigned ERR_ALL = (1 << UMT_NUM_ERR) - 1;
  localparam int unsigned WAIT_LIMIT = 2000;

  // handshake stamps from the monitor, in cycles
  longint unsigned cycle;
  longint unsigned aw_cycle;
  longint unsigned w_cycle;
  longint unsigned ar_cycle;
  longint unsigned tick_cycle;
  longint unsigned beat_cycles[$];

  // ring as the write port and firmware show it
  bit ring_check;
  int unsigned ring_records;
  logic [umt_pkg::AXI_ADDR_W-1:0] ring_base;
  int unsigned issued;
  int unsigned answered;
  int unsigned rd_index;
  int unsigned max_fill;
  int unsigned burst_records[$];
  int unsigned burst_first[$];
  int unsigned error_index[$];
  int unsigned ring_errors;
  string ring_first_error;
  local logic [umt_pkg::AXIL_ADDR_W-1:0] fw_aw_address;
  local bit fw_aw_seen;
  local bit fw_w_seen;
  local logic [31:0] fw_w_data;

  // own firmware, used where the environment's firmware is held
  umt_pkg::rec_t got[$];
  logic [1:0] got_resp[$];
  int unsigned got_index[$];
  int unsigned fw_index;

  // slot bookkeeping for the scoreboard
  umt_slot_txn filling;
  umt_pkg::coreset_t working[umt_pkg::NUM_CELLS];
  umt_pkg::coreset_t coreset_next[umt_pkg::NUM_CELLS];
  int coreset_slot = -1;
  umt_slot_txn tables_for[int unsigned];
  bit late_for[int unsigned];
  bit issue_slots;

  function new(umt_env environment);
    env = environment;
    bus = env.axil.vif;
    fw_bus = env.firmware_axil.vif;
    stream = env.axis.vif;
    wr_bus = env.mem.vif;
    sif = env.sif;
    build = (umt_pkg::NUM_ENGINES == 1) ? "small" : "large";
  endfunction

  function void fail(string text);
    if (!failed) reason = text;
    failed = 1'b1;
    $display("error: directed: %s", text);
  endfunction

  task automatic run(input string name, output bit known, output bit test_failed,
                     output string test_reason);
    known = 1'b1;
    failed = 1'b0;
    reason = "";
    fork
      monitor();
    join_none
    case (name)
      "regs_access": regs_access();
      "commit_races": commit_races();
      "coreset_commit": coreset_commit();
      "stream_framing": stream_framing();
      "ring_full": ring_full();
      "write_error": write_error();
      "overrun": overrun();
      "reset_alone_regs": reset_alone_regs();
      "reset_mid_traffic_regs": reset_mid_traffic_regs();
      "ring_read_ahead": ring_read_ahead();
      "irq": irq();
      default: known = 1'b0;
    endcase
    if (known && !failed && ring_errors != 0) fail(ring_first_error);
    test_failed = failed;
    test_reason = reason;
  endtask

  // monitor

  local function void ring_fail(string text);
    ring_errors++;
    if (ring_first_error == "") ring_first_error = text;
    $display("error: directed ring: %s", text);
  endfunction

  function void ring_restart(int unsigned records, logic [umt_pkg::AXI_ADDR_W-1:0] base);
    ring_records = records;
    ring_base = base;
    issued = 0;
    answered = 0;
    rd_index = 0;
    max_fill = 0;
    fw_index = 0;
    burst_records.delete();
    burst_first.delete();
    error_index.delete();
  endfunction

  local task automatic monitor();
    forever begin
      @(posedge sif.clk);
      cycle++;
      if (!sif.rst_n) begin
        burst_records.delete();
        burst_first.delete();
        fw_aw_seen = 1'b0;
        fw_w_seen  = 1'b0;
        continue;
      end
      if (bus.awvalid && bus.awready) aw_cycle = cycle;
      if (bus.wvalid && bus.wready) w_cycle = cycle;
      if (bus.arvalid && bus.arready) ar_cycle = cycle;
      if (sif.slot_tick) tick_cycle = cycle;
      if (stream.tvalid && stream.tready) beat_cycles.push_back(cycle);
      if (beat_cycles.size() > 512) void'(beat_cycles.pop_front());
      watch_ring();
    end
  endtask

  local function void watch_ring();
    int unsigned span;
    // read index written by firmware on either bus
    if (fw_bus.awvalid && fw_bus.awready) begin
      fw_aw_address = fw_bus.awaddr;
      fw_aw_seen = 1'b1;
    end
    if (fw_bus.wvalid && fw_bus.wready) begin
      fw_w_data = fw_bus.wdata;
      fw_w_seen = 1'b1;
    end
    if (fw_aw_seen && fw_w_seen) begin
      if (fw_aw_address == umt_pkg::REG_RING_RD_IDX && ring_records != 0)
        rd_index = int'(fw_w_data) % (2 * ring_records);
      fw_aw_seen = 1'b0;
      fw_w_seen  = 1'b0;
    end
    if (!ring_check || ring_records == 0) return;
    span = 2 * ring_records;

    // issue only into free space
    if (wr_bus.awvalid && wr_bus.awready) begin
      int unsigned records = (int'(wr_bus.awlen) + 1) / 2;
      int unsigned fill;
      int unsigned offset;
      offset = int'((wr_bus.awaddr - ring_base) / umt_pkg::REC_BYTES);
      if (offset != issued % ring_records)
        ring_fail($sformatf("burst at %h is ring slot %0d, issue index %0d", wr_bus.awaddr, offset,
                            issued));
      fill = (issued + records + span - rd_index) % span;
      if (fill > ring_records || (issued + span - rd_index) % span >= ring_records)
        ring_fail($sformatf("%0d records issued at issue index %0d with read index %0d",
                            records, issued, rd_index));
      if (fill > max_fill) max_fill = fill;
      burst_records.push_back(records);
      burst_first.push_back(issued);
      issued = (issued + records) % span;
    end
    if (wr_bus.bvalid && wr_bus.bready) begin
      if (burst_records.size() == 0) ring_fail("write response with no burst outstanding");
      else begin
        int unsigned records = burst_records.pop_front();
        int unsigned first = burst_first.pop_front();
        if (!(wr_bus.bresp inside {2'b00, 2'b01})) error_index.push_back(first);
        answered = (answered + records) % span;
      end
    end
  endfunction

  // axi4-lite access with chosen valid delays, stamped by the monitor; a read and a write
  // may run together
  task automatic raw_access(input bit do_write, input logic [15:0] w_address,
                            input logic [31:0] data, input logic [3:0] strobe,
                            input int unsigned aw_delay, input int unsigned w_delay,
                            input bit do_read, input logic [15:0] r_address,
                            input int unsigned ar_delay, output logic [1:0] w_resp,
                            output logic [31:0] r_data, output logic [1:0] r_resp);
    w_resp = 'x;
    r_data = 'x;
    r_resp = 'x;
    fork
      if (do_write) begin
        fork
          begin
            repeat (aw_delay) @(posedge bus.clk);
            bus.awvalid <= 1'b1;
            bus.awaddr  <= w_address;
            bus.awprot  <= 3'($urandom);
            wait_handshake(1);
            bus.awvalid <= 1'b0;
          end
          begin
            repeat (w_delay) @(posedge bus.clk);
            bus.wvalid <= 1'b1;
            bus.wdata  <= data;
            bus.wstrb  <= strobe;
            wait_handshake(2);
            bus.wvalid <= 1'b0;
          end
        join
        bus.bready <= 1'b1;
        wait_handshake(3);
        w_resp = bus.bresp;
        bus.bready <= 1'b0;
      end
      if (do_read) begin
        repeat (ar_delay) @(posedge bus.clk);
        bus.arvalid <= 1'b1;
        bus.araddr  <= r_address;
        bus.arprot  <= 3'($urandom);
        wait_handshake(4);
        bus.arvalid <= 1'b0;
        bus.rready  <= 1'b1;
        wait_handshake(5);
        r_data = bus.rdata;
        r_resp = bus.rresp;
        bus.rready <= 1'b0;
      end
    join
  endtask

  local task automatic wait_handshake(int unsigned which);
    for (int unsigned waited = 0; waited < WAIT_LIMIT; waited++) begin
      @(posedge bus.clk);
      case (which)
        1: if (bus.awready) return;
        2: if (bus.wready) return;
        3: if (bus.bvalid) return;
        4: if (bus.arready) return;
        default: if (bus.rvalid) return;
      endcase
    end
    fail($sformatf("axi4-lite handshake %0d did not complete", which));
  endtask

  // plain accesses
  task automatic wr(logic [15:0] address, logic [31:0] data, output logic [1:0] resp,
                    input logic [3:0] strobe = 4'hF);
    env.axil.write(address, data, resp, strobe);
  endtask

  task automatic rd(logic [15:0] address, output logic [31:0] data);
    logic [1:0] resp;
    env.axil.read(address, data, resp);
    if (resp !== umt_pkg::AXI_RESP_OKAY)
      fail($sformatf("read of %04h answered %0d", address, resp));
  endtask

  task automatic wr_expect(logic [15:0] address, logic [31:0] data, logic [1:0] expected,
                           string what);
    logic [1:0] resp;
    wr(address, data, resp);
    if (resp !== expected)
      fail($sformatf("%s: write %04h = %08h answered %0d, expected %0d", what, address, data,
                     resp, expected));
  endtask

  task automatic rd_expect(logic [15:0] address, logic [31:0] expected, logic [31:0] mask,
                           string what);
    logic [31:0] value;
    rd(address, value);
    if ((value & mask) !== (expected & mask))
      fail($sformatf("%s: %04h reads %08h, expected %08h", what, address, value & mask,
                     expected & mask));
  endtask

  task automatic wait_cycles(int unsigned count);
    repeat (count) @(posedge sif.clk);
  endtask

  // errors: exact sticky bits and first code, then cleared
  task automatic check_errors(int unsigned expected, string what, int expected_slot = -1);
    logic [31:0] status;
    logic [31:0] first;
    int unsigned lowest;
    logic [1:0] resp;
    wait_cycles(6);
    rd(umt_pkg::REG_ERR_STATUS, status);
    rd(umt_pkg::REG_ERR_FIRST, first);
    if (status[UMT_NUM_ERR-1:0] != UMT_NUM_ERR'(expected))
      fail($sformatf("%s: ERR_STATUS %03h, expected %03h", what, status, expected));
    if (expected != 0) begin
      lowest = 0;
      while (!expected[lowest]) lowest++;
      if (!first[8]) fail($sformatf("%s: ERR_FIRST not valid", what));
      else if (!expected[first[3:0]])
        fail($sformatf("%s: ERR_FIRST code %0d, expected one of %03h", what, first[3:0], expected));
      if (first[8] && $countones(expected) == 1 && first[3:0] != 4'(lowest))
        fail($sformatf("%s: ERR_FIRST code %0d, expected %0d", what, first[3:0], lowest));
      if (expected_slot >= 0 && first[31:16] != 16'(expected_slot))
        fail($sformatf("%s: ERR_FIRST slot %0d, expected %0d", what, first[31:16], expected_slot));
    end else if (first[8]) begin
      fail($sformatf("%s: ERR_FIRST valid with no error", what));
    end
    wr(umt_pkg::REG_ERR_STATUS, ERR_ALL, resp);
    rd(umt_pkg::REG_ERR_FIRST, first);
    if (first[8]) fail($sformatf("%s: ERR_FIRST still valid after ERR_STATUS cleared", what));
  endtask

  // register map facts

  static function logic [31:0] build_value();
    return {8'(umt_pkg::NUM_CAND / 4), 8'(umt_pkg::NUM_DESC), 8'(umt_pkg::NUM_PE),
            4'(umt_pkg::NUM_CELLS / 2), 1'b0, 3'(umt_pkg::NUM_ENGINES)};
  endfunction

  localparam logic [31:0] CORESET0_MASK = 32'h0001_FF0F;
  localparam logic [31:0] CORESET1_MASK = 32'h81FF_7713;
  localparam logic [31:0] DESC_MASK[4] = '{32'h0000_0F77, 32'h00FF_FFFF, 32'h7FFF_FFFF,
                                           32'h0001_FFFF};
  localparam logic [31:0] CAND_MASK = 32'h0000_07FF;
  localparam logic [31:0] RNTI_MASK = 32'h0001_FFFF;
  localparam logic [31:0] SET_MASK = 32'h0000_FFFF;

  // every table entry as (address, field mask)
  function void table_entries(ref logic [15:0] address[$], ref logic [31:0] mask[$]);
    address.delete();
    mask.delete();
    for (int c = 0; c < umt_pkg::NUM_CELLS; c++) begin
      address.push_back(16'(umt_pkg::CORESET_BASE + 16 * c));
      mask.push_back(CORESET0_MASK);
      address.push_back(16'(umt_pkg::CORESET_BASE + 16 * c + 4));
      mask.push_back(CORESET1_MASK);
    end
    for (int d = 0; d < umt_pkg::NUM_DESC; d++) begin
      for (int word = 0; word < 4; word++) begin
        address.push_back(16'(umt_pkg::DESC_BASE + 16 * d + 4 * word));
        mask.push_back(DESC_MASK[word]);
      end
    end
    for (int i = 0; i < umt_pkg::NUM_CAND; i++) begin
      address.push_back(16'(umt_pkg::CAND_BASE + 4 * i));
      mask.push_back(CAND_MASK);
    end
    for (int r = 0; r < umt_pkg::NUM_RNTI; r++) begin
      address.push_back(16'(umt_pkg::RNTI_POOL_BASE + 4 * r));
      mask.push_back(RNTI_MASK);
    end
    for (int s = 0; s < umt_pkg::NUM_RNTI_SETS; s++) begin
      address.push_back(16'(umt_pkg::RNTI_SET_BASE + 4 * s));
      mask.push_back(SET_MASK);
    end
  endfunction

  function void unmapped_addresses(ref logic [15:0] address[$]);
    address = '{16'h001C, 16'h0038, 16'h003C, 16'h0048, 16'h004C, 16'h0070, 16'h0074, 16'h0400,
                16'h07FC, 16'h0808, 16'h080C, 16'h0FFC, 16'h3080, 16'h30FC, 16'h4000, 16'h8000,
                16'hFFFC};
    address.push_back(16'(umt_pkg::CORESET_BASE + 16 * umt_pkg::NUM_CELLS));
    address.push_back(16'(umt_pkg::CORESET_BASE + 16 * (umt_pkg::NUM_CELLS - 1) + 8));
    address.push_back(16'(umt_pkg::DESC_BASE + 16 * umt_pkg::NUM_DESC));
    address.push_back(16'(umt_pkg::DESC_BASE + 16 * umt_pkg::NUM_DESC + 12));
    address.push_back(16'(umt_pkg::CAND_BASE + 4 * umt_pkg::NUM_CAND));
    address.push_back(16'h2FFC);
  endfunction

  // every register and table at its reset value
  task automatic check_reset_values(string what);
    logic [15:0] address[$];
    logic [31:0] mask[$];
    rd_expect(umt_pkg::REG_ID, umt_pkg::ID_VALUE, '1, what);
    rd_expect(umt_pkg::REG_BUILD, build_value(), '1, what);
    rd_expect(umt_pkg::REG_CTRL, 0, '1, what);
    rd_expect(umt_pkg::REG_SLOT, 0, '1, what);
    rd_expect(umt_pkg::REG_COMMIT, 0, '1, what);
    rd_expect(umt_pkg::REG_CORESET_COMMIT, 0, '1, what);
    rd_expect(umt_pkg::REG_TABLE_STATUS, 0, '1, what);
    rd_expect(umt_pkg::REG_ERR_STATUS, 0, '1, what);
    rd_expect(umt_pkg::REG_ERR_FIRST, 0, '1, what);
    rd_expect(umt_pkg::REG_ABORT_COUNT, 0, '1, what);
    rd_expect(umt_pkg::REG_OVERRUN_COUNT, 0, '1, what);
    rd_expect(umt_pkg::REG_IRQ_STATUS, 0, '1, what);
    rd_expect(umt_pkg::REG_IRQ_ENABLE, 0, '1, what);
    rd_expect(umt_pkg::REG_SCREEN_THRESH, 48, '1, what);
    rd_expect(umt_pkg::REG_SCREEN_QUALITY, {8'd0, 8'd128, 8'd64, 8'd8}, '1, what);
    rd_expect(umt_pkg::REG_RING_BASE_LO, 0, '1, what);
    rd_expect(umt_pkg::REG_RING_BASE_HI, 0, '1, what);
    rd_expect(umt_pkg::REG_RING_SIZE, 4, '1, what);
    rd_expect(umt_pkg::REG_RING_WR_IDX, 0, '1, what);
    rd_expect(umt_pkg::REG_RING_RD_IDX, 0, '1, what);
    rd_expect(umt_pkg::REG_RING_IRQ_FILL, 0, '1, what);
    rd_expect(umt_pkg::REG_RING_ERR_IDX, 0, '1, what);
    rd_expect(umt_pkg::REG_RING_ISSUE_IDX, 0, '1, what);
    if (sif.irq !== 1'b0) fail($sformatf("%s: irq_o is %b", what, sif.irq));
    table_entries(address, mask);
    foreach (address[i]) begin
      if (failed) break;
      rd_expect(address[i], 0, '1, what);
    end
  endtask

  // reset, then a read and a write presented in the first cycle after it
  task automatic reset_first_access(int unsigned cycles, string what);
    logic [1:0] w_resp;
    logic [31:0] r_data;
    logic [1:0] r_resp;
    longint unsigned release_cycle;
    env.reset(cycles);
    env.axil.init();
    release_cycle = cycle;
    raw_access(1, umt_pkg::REG_SCREEN_THRESH, 32'd77, 4'hF, 0, 0, 1, umt_pkg::REG_ID, 0, w_resp,
               r_data, r_resp);
    if (w_resp !== umt_pkg::AXI_RESP_OKAY)
      fail($sformatf("%s: first-cycle write answered %0d", what, w_resp));
    if (r_resp !== umt_pkg::AXI_RESP_OKAY || r_data !== umt_pkg::ID_VALUE)
      fail($sformatf("%s: first-cycle read of ID gave %h, resp %0d", what, r_data, r_resp));
    if (aw_cycle <= release_cycle || ar_cycle <= release_cycle)
      fail($sformatf("%s: a handshake was seen in reset", what));
    rd_expect(umt_pkg::REG_SCREEN_THRESH, 77, '1, what);
    wr_expect(umt_pkg::REG_SCREEN_THRESH, 48, 0, what);
    ring_restart(0, 0);
    filling = null;
    foreach (working[c]) working[c] = '0;
    coreset_slot = -1;
    tables_for.delete();
    late_for.delete();
  endtask

  // slots

  static function void copy_tables(umt_slot_txn to, umt_slot_txn from);
    to.desc = from.desc;
    to.cand = from.cand;
    to.pool = from.pool;
    to.rnti_set = from.rnti_set;
  endfunction

  function umt_slot_txn new_slot();
    umt_slot_txn txn = new();
    txn.slot = env.seq.hw_slot;
    txn.coreset = working;
    txn.screen = env.seq.screen;
    return txn;
  endfunction

  // the slot that closes at a tick is handed to the scoreboard with the tables committed
  // for it; defer leaves that to register_closed
  umt_slot_txn closed;

  task automatic tick_slot(bit defer = 1'b0);
    env.seq.tick();
    closed = filling;
    if (coreset_slot >= 0 && env.seq.hw_slot == coreset_slot) begin
      working = coreset_next;
      coreset_slot = -1;
    end
    filling = new_slot();
    if (!defer) register_closed();
  endtask

  function void register_closed();
    if (closed == null) return;
    if (tables_for.exists(closed.slot)) begin
      copy_tables(closed, tables_for[closed.slot]);
      closed.tables_applied = 1'b1;
      tables_for.delete(closed.slot);
    end
    closed.late_commit = late_for.exists(closed.slot);
    if (!closed.tables_applied) closed.tx.delete();
    if (issue_slots) env.scoreboard.add_slot(closed);
    closed = null;
  endfunction

  // every issued slot closed
  task automatic settle(longint unsigned limit = 400000);
    env.drain(limit);
    if (env.scoreboard.pending() != 0)
      fail($sformatf("%0d slots not closed after %0d cycles", env.scoreboard.pending(), limit));
  endtask

  task automatic wait_ticks_apart(int unsigned cycles);
    while (env.seq.cycles_since_tick < longint'(cycles)) @(posedge sif.clk);
  endtask

  // reset, static setup with ENABLE, the slot of the enable has no tables
  task automatic bring_up(int unsigned ring_log2 = 4,
                          logic [umt_pkg::AXI_ADDR_W-1:0] base = 40'h00_8000_0000,
                          bit first_access = 1'b0);
    env.seq.ring_log2 = ring_log2;
    env.seq.ring_base = base;
    env.seq.screen.dtx_enable = 1'b1;
    if (first_access) reset_first_access($urandom_range(30, 2), "bring-up");
    else begin
      env.reset($urandom_range(30, 2));
      env.axil.init();
      ring_restart(0, 0);
      foreach (working[c]) working[c] = '0;
      coreset_slot = -1;
      tables_for.delete();
      late_for.delete();
    end
    env.seq.configure();
    env.ring_configured();
    ring_restart(1 << ring_log2, base);
    filling = new_slot();
    closed = null;
  endtask

  task automatic write_coresets(umt_pkg::coreset_t cs[umt_pkg::NUM_CELLS]);
    for (int c = 0; c < umt_pkg::NUM_CELLS; c++) begin
      wr_expect(16'(umt_pkg::CORESET_BASE + 16 * c), umt_slot_seq::coreset_cfg0(cs[c]), 0,
                "CORESET write");
      wr_expect(16'(umt_pkg::CORESET_BASE + 16 * c + 4), umt_slot_seq::coreset_cfg1(cs[c]), 0,
                "CORESET write");
    end
  endtask

  task automatic commit_coresets(umt_pkg::coreset_t cs[umt_pkg::NUM_CELLS], int unsigned target);
    wr_expect(umt_pkg::REG_CORESET_COMMIT, 32'(target % 65536), 0, "CORESET_COMMIT");
    coreset_next = cs;
    coreset_slot = int'(target % 65536);
  endtask

  // complete tables, pool and sets first so they change early in the slot
  task automatic write_tables(umt_slot_txn txn, bit whole = 1'b1);
    for (int r = 0; r < umt_pkg::NUM_RNTI; r++)
      wr_expect(16'(umt_pkg::RNTI_POOL_BASE + 4 * r), {15'd0, txn.pool[r].valid, txn.pool[r].value},
                0, "RNTI write");
    for (int s = 0; s < umt_pkg::NUM_RNTI_SETS; s++)
      wr_expect(16'(umt_pkg::RNTI_SET_BASE + 4 * s), {16'd0, txn.rnti_set[s]}, 0, "RNTI_SET write");
    for (int d = 0; d < umt_pkg::NUM_DESC; d++) begin
      for (int word = 0; word < 4; word++) begin
        if (!whole && word != 0 && !txn.desc[d].valid) continue;
        wr_expect(16'(umt_pkg::DESC_BASE + 16 * d + 4 * word),
                  umt_slot_seq::desc_word(txn.desc[d], word), 0, "DESC write");
      end
    end
    for (int i = 0; i < umt_pkg::NUM_CAND; i++) begin
      if (!whole && txn.cand[i] == '0) continue;
      wr_expect(16'(umt_pkg::CAND_BASE + 4 * i), umt_slot_seq::cand_word(txn.cand[i]), 0,
                "CAND write");
    end
  endtask

  // tables of the filling slot with a late commit
  task automatic late_tables(umt_slot_txn txn, bit whole = 1'b1);
    write_tables(txn, whole);
    wr_expect(umt_pkg::REG_COMMIT, 32'(env.seq.hw_slot), 0, "late COMMIT");
    tables_for[env.seq.hw_slot] = txn;
  endtask

  // the case's LLRs, with its transmitted DCIs for the payload check
  task automatic send_case(umt_slot_txn base);
    filling.tx = base.tx;
    send_cell(0, base.stream_llr[0]);
  endtask

  task automatic send_cell(int unsigned cell_id, byte values[$]);
    filling.set_cell_llrs(cell_id, values);
    env.axis.send_block(cell_id, values);
  endtask

  static function void noise(ref byte values[$], input int unsigned cces);
    repeat (cces * umt_pkg::LLRS_PER_CCE) values.push_back(byte'($urandom_range(180, 0) - 90));
  endfunction

  // the CSS case: one cell of 16 CCEs, DCIs at AL4 and AL8
  function umt_slot_txn load_case(string name);
    umt_case_reader reader = new();
    umt_slot_txn txn = new();
    string dir;
    string path;
    if (!$value$plusargs("UMT_CASES=%s", dir)) dir = "dv/tests/cases";
    path = $sformatf("%s/%s_%s.case", dir, name, build);
    if (!reader.open(path) || !reader.next(txn)) begin
      fail($sformatf("case %s cannot be read: %s", path, reader.error));
      return null;
    end
    reader.close();
    return txn;
  endfunction

  // descriptor 0 on cell 0, count AL1 candidates on CCEs nobody streams
  static function umt_slot_txn skip_tables(int unsigned count);
    umt_slot_txn txn = new();
    txn.desc[0].valid = 1'b1;
    txn.desc[0].cell_id = 0;
    txn.desc[0].rnti_set = 0;
    txn.desc[0].dci_size0 = 8'd20;
    txn.desc[0].cinit = 31'h1234;
    txn.desc[0].cand_first = 0;
    txn.desc[0].cand_count = umt_pkg::CAND_CNT_W'(count);
    for (int i = 0; i < int'(count); i++) begin
      txn.cand[i].first_cce = umt_pkg::CCE_W'(i);
      txn.cand[i].al = umt_pkg::AL1;
    end
    txn.pool[0].valid = 1'b1;
    txn.pool[0].value = 16'h4321;
    txn.rnti_set[0] = 16'h0001;
    return txn;
  endfunction

  static function umt_pkg::coreset_t plain_coreset(int unsigned base16, int unsigned cces);
    umt_pkg::coreset_t cs = '0;
    cs.base16 = 4'(base16);
    cs.num_cce = umt_pkg::CCE_CNT_W'(cces);
    cs.duration = 2'd1;
    cs.bundle_size = 3'd6;
    cs.il_size = 3'd2;
    return cs;
  endfunction

  // own firmware: consumes up to max records, checks their ring place and content, writes
  // the read index
  task automatic fw_consume(int unsigned max = 1000);
    logic [31:0] value;
    int unsigned write_index;
    int unsigned count = 0;
    int unsigned span = 2 * ring_records;
    env.firmware_axil.read_ok(umt_pkg::REG_RING_WR_IDX, value);
    write_index = int'(value[umt_pkg::RING_IDX_W-1:0]);
    if (write_index >= span) fail($sformatf("RING_WR_IDX %0d past twice the ring size", write_index));
    while (fw_index != write_index && count < max) begin
      umt_axi_record sent;
      logic [umt_pkg::AXI_ADDR_W-1:0] address;
      for (int tries = 0; tries < 64 && !env.mem.records.try_get(sent); tries++)
        @(posedge sif.clk);
      if (sent == null) begin
        fail($sformatf("RING_WR_IDX passed ring index %0d with no write response", fw_index));
        return;
      end
      address = ring_base + umt_pkg::AXI_ADDR_W'(umt_pkg::REC_BYTES * (fw_index % ring_records));
      if (sent.address != address)
        fail($sformatf("ring index %0d written at %h, expected %h", fw_index, sent.address, address));
      if (sent.resp == umt_pkg::AXI_RESP_OKAY && env.mem.read_record(address) != sent.data)
        fail($sformatf("ring index %0d overwritten before it was read", fw_index));
      env.order.check(sent.data);
      got.push_back(sent.data);
      got_resp.push_back(sent.resp);
      got_index.push_back(fw_index);
      fw_index = (fw_index + 1) % span;
      count++;
    end
    if (count != 0) env.firmware_axil.write_ok(umt_pkg::REG_RING_RD_IDX, 32'(fw_index));
  endtask

  // slow firmware until stopped
  bit fw_run;
  int unsigned fw_gap_min = 50;
  int unsigned fw_gap_max = 300;
  int unsigned fw_batch = 1;

  task automatic fw_loop();
    while (fw_run) begin
      wait_cycles($urandom_range(fw_gap_max, fw_gap_min));
      if (fw_run && sif.rst_n) fw_consume(fw_batch);
    end
  endtask

  static function umt_pkg::rec_hdr_t header(umt_pkg::rec_t rec);
    return rec[$bits(umt_pkg::rec_hdr_t)-1:0];
  endfunction

  // tests

  task automatic regs_access();
    logic [15:0] address[$];
    logic [31:0] mask[$];
    logic [31:0] values[$];
    logic [31:0] value;
    logic [1:0] resp;
    logic [1:0] w_resp;
    logic [1:0] r_resp;
    logic [15:0] rw_address[$];
    logic [31:0] rw_mask[$];
    bit same_seen;
    logic [15:0] same_address[$];
    logic [15:0] read_only[$];

    reset_first_access($urandom_range(30, 2), "first access after reset");
    check_reset_values("reset value");

    // read-back of the plain registers
    rw_address = '{umt_pkg::REG_CTRL, umt_pkg::REG_IRQ_ENABLE, umt_pkg::REG_SCREEN_THRESH,
                   umt_pkg::REG_SCREEN_QUALITY, umt_pkg::REG_RING_BASE_LO,
                   umt_pkg::REG_RING_BASE_HI, umt_pkg::REG_RING_IRQ_FILL};
    rw_mask = '{32'h3, 32'h7, 32'hFFF, 32'hFF_FFFF, 32'hFFFF_FFE0, 32'hFF, 32'h1_FFFF};
    foreach (rw_address[i]) begin
      repeat (3) begin
        logic [31:0] data = $urandom;
        wr_expect(rw_address[i], data, 0, "read-back");
        rd_expect(rw_address[i], data & rw_mask[i], '1, "read-back");
      end
      if (rw_address[i] == umt_pkg::REG_CTRL) wr_expect(umt_pkg::REG_CTRL, 0, 0, "CTRL");
    end
    wr_expect(umt_pkg::REG_CTRL, 0, 0, "CTRL");
    wr_expect(umt_pkg::REG_IRQ_ENABLE, 0, 0, "IRQ_ENABLE");
    for (int log2 = 1; log2 <= 16; log2++) begin
      wr_expect(umt_pkg::REG_RING_SIZE, 32'(log2), 0, "RING_SIZE");
      rd_expect(umt_pkg::REG_RING_SIZE, 32'(log2), '1, "RING_SIZE");
    end
    wr_expect(umt_pkg::REG_RING_SIZE, 4, 0, "RING_SIZE");
    wr_expect(umt_pkg::REG_ABORT_COUNT, $urandom, 0, "ABORT_COUNT");
    rd_expect(umt_pkg::REG_ABORT_COUNT, 0, '1, "ABORT_COUNT after a write");
    wr_expect(umt_pkg::REG_OVERRUN_COUNT, $urandom, 0, "OVERRUN_COUNT");
    rd_expect(umt_pkg::REG_OVERRUN_COUNT, 0, '1, "OVERRUN_COUNT after a write");

    // read-only registers ignore writes
    read_only = '{umt_pkg::REG_ID, umt_pkg::REG_BUILD, umt_pkg::REG_SLOT,
                  umt_pkg::REG_TABLE_STATUS, umt_pkg::REG_ERR_FIRST, umt_pkg::REG_RING_WR_IDX,
                  umt_pkg::REG_RING_ERR_IDX, umt_pkg::REG_RING_ISSUE_IDX};
    foreach (read_only[i]) begin
      logic [31:0] previous_value;
      rd(read_only[i], previous_value);
      wr(read_only[i], $urandom | 32'h1, resp);
      if (resp !== umt_pkg::AXI_RESP_OKAY)
        fail($sformatf("write to read-only %04h answered %0d", read_only[i], resp));
      rd_expect(read_only[i], previous_value, '1, "read-only after a write");
    end

    // every table entry
    table_entries(address, mask);
    foreach (address[i]) begin
      values.push_back($urandom);
      wr_expect(address[i], values[i], 0, "table write");
    end
    foreach (address[i]) begin
      if (failed) break;
      rd_expect(address[i], values[i] & mask[i], '1, "table read-back");
    end

    // unmapped offsets
    unmapped_addresses(address);
    foreach (address[i]) begin
      logic [1:0] r;
      env.axil.read(address[i], value, r);
      if (r !== umt_pkg::AXI_RESP_SLVERR || value !== 0)
        fail($sformatf("read of unmapped %04h gave %h, resp %0d", address[i], value, r));
      wr_expect(address[i], $urandom, umt_pkg::AXI_RESP_SLVERR, "unmapped write");
    end
    table_entries(address, mask);
    foreach (address[i]) begin
      if (failed) break;
      rd_expect(address[i], values[i] & mask[i], '1, "table after unmapped writes");
    end
    rd_expect(umt_pkg::REG_ERR_STATUS, 0, '1, "ERR_STATUS after unmapped writes");

    // partial strobes
    foreach (address[i]) begin
      logic [3:0] strobe;
      if (i % 37 != 0) continue;
      do strobe = 4'($urandom); while (strobe == 4'hF);
      wr(address[i], ~values[i], resp, strobe);
      if (resp !== umt_pkg::AXI_RESP_SLVERR)
        fail($sformatf("write of %04h with strobe %h answered %0d", address[i], strobe, resp));
      rd_expect(address[i], values[i] & mask[i], '1, "table after a partial write");
    end
    foreach (rw_address[i]) begin
      logic [31:0] previous_value;
      rd(rw_address[i], previous_value);
      wr(rw_address[i], ~previous_value, resp, 4'b0111);
      if (resp !== umt_pkg::AXI_RESP_SLVERR)
        fail($sformatf("partial write of %04h answered %0d", rw_address[i], resp));
      rd_expect(rw_address[i], previous_value, '1, "register after a partial write");
    end
    wr(umt_pkg::REG_COMMIT, 1, resp, 4'b0001);
    if (resp !== umt_pkg::AXI_RESP_SLVERR) fail("partial COMMIT write was accepted");
    rd_expect(umt_pkg::REG_TABLE_STATUS, 0, 32'h1, "partial COMMIT armed a commit");
    rd_expect(umt_pkg::REG_ERR_STATUS, 0, '1, "ERR_STATUS after partial writes");

    // write-one-to-clear error status
    wr_expect(umt_pkg::REG_COMMIT, 5, umt_pkg::AXI_RESP_SLVERR, "COMMIT for slot 5 at slot 0");
    wr_expect(umt_pkg::REG_CORESET_COMMIT, 0, umt_pkg::AXI_RESP_SLVERR,
              "CORESET_COMMIT for slot 0 at slot 0");
    rd_expect(umt_pkg::REG_ERR_STATUS, 32'h6, '1, "ERR_STATUS after two refused commits");
    rd_expect(umt_pkg::REG_ERR_FIRST, 32'h0000_0101, '1, "ERR_FIRST after two refused commits");
    wr_expect(umt_pkg::REG_ERR_STATUS, 0, 0, "ERR_STATUS");
    rd_expect(umt_pkg::REG_ERR_STATUS, 32'h6, '1, "ERR_STATUS after writing 0");
    wr(umt_pkg::REG_ERR_STATUS, 32'h6, resp, 4'b1110);
    rd_expect(umt_pkg::REG_ERR_STATUS, 32'h6, '1, "ERR_STATUS after a partial write");
    wr_expect(umt_pkg::REG_ERR_STATUS, 32'h4, 0, "ERR_STATUS");
    rd_expect(umt_pkg::REG_ERR_STATUS, 32'h2, '1, "ERR_STATUS after clearing bit 2");
    rd_expect(umt_pkg::REG_ERR_FIRST, 32'h0000_0101, '1, "ERR_FIRST while ERR_STATUS is not 0");
    wr_expect(umt_pkg::REG_ERR_STATUS, 32'h2, 0, "ERR_STATUS");
    rd_expect(umt_pkg::REG_ERR_STATUS, 0, '1, "ERR_STATUS after clearing bit 1");
    rd_expect(umt_pkg::REG_ERR_FIRST, 0, 32'h100, "ERR_FIRST after ERR_STATUS cleared");
    wr_expect(umt_pkg::REG_CORESET_COMMIT, 0, umt_pkg::AXI_RESP_SLVERR, "CORESET_COMMIT");
    rd_expect(umt_pkg::REG_ERR_FIRST, 32'h0000_0102, '1, "ERR_FIRST of a new error");
    wr_expect(umt_pkg::REG_ERR_STATUS, ERR_ALL, 0, "ERR_STATUS");

    // address before data and data before address
    raw_access(1, umt_pkg::REG_SCREEN_THRESH, 32'h155, 4'hF, 0, 5, 0, 0, 0, w_resp, value, r_resp);
    if (w_resp !== umt_pkg::AXI_RESP_OKAY) fail("write with AW before W answered SLVERR");
    rd_expect(umt_pkg::REG_SCREEN_THRESH, 32'h155, '1, "AW before W");
    raw_access(1, umt_pkg::REG_SCREEN_THRESH, 32'h2AA, 4'hF, 5, 0, 0, 0, 0, w_resp, value, r_resp);
    if (w_resp !== umt_pkg::AXI_RESP_OKAY) fail("write with W before AW answered SLVERR");
    rd_expect(umt_pkg::REG_SCREEN_THRESH, 32'h2AA, '1, "W before AW");

    // a read and a write of one register or table entry around the same cycle
    same_address = '{umt_pkg::REG_SCREEN_THRESH, 16'(umt_pkg::CAND_BASE + 4),
                     16'(umt_pkg::DESC_BASE + 16 + 8)};
    foreach (same_address[a]) begin
      same_seen = 1'b0;
      for (int offset = -2; offset <= 3; offset++) begin
        logic [31:0] old_value = 32'(100 + offset + 10);
        logic [31:0] new_value = 32'(200 + offset + 10);
        longint unsigned accepted;
        wr_expect(same_address[a], old_value, 0, "before a read and write together");
        wait_cycles(2);
        raw_access(1, same_address[a], new_value, 4'hF, (offset < 0) ? -offset : 0,
                   (offset < 0) ? -offset : 0, 1, same_address[a], (offset > 0) ? offset : 0,
                   w_resp, value, r_resp);
        accepted = (aw_cycle > w_cycle) ? aw_cycle : w_cycle;
        if (ar_cycle == accepted) same_seen = 1'b1;
        if (ar_cycle <= accepted && value !== old_value)
          fail($sformatf("read of %04h in cycle %0d of a write accepted in cycle %0d returned %0d, not the old %0d",
                         same_address[a], ar_cycle, accepted, value, old_value));
        if (ar_cycle > accepted && value !== new_value)
          fail($sformatf("read of %04h in cycle %0d after a write accepted in cycle %0d returned %0d, not the new %0d",
                         same_address[a], ar_cycle, accepted, value, new_value));
        rd_expect(same_address[a], new_value, '1, "after a read and write together");
      end
      if (!same_seen) fail($sformatf("no read of %04h was accepted in the cycle of a write", same_address[a]));
    end
    wr_expect(umt_pkg::REG_SCREEN_THRESH, 48, 0, "SCREEN_THRESH");

    // read index masked to the ring size; the kept bits stay 0 so the ring stays empty
    for (int log2 = 1; log2 <= 16; log2++) begin
      logic [31:0] data = 32'($urandom) << (log2 + 1);
      wr_expect(umt_pkg::REG_RING_SIZE, 32'(log2), 0, "RING_SIZE");
      wr_expect(umt_pkg::REG_RING_RD_IDX, data, 0, "RING_RD_IDX");
      rd_expect(umt_pkg::REG_RING_RD_IDX, data & ((32'd1 << (log2 + 1)) - 1), '1,
                $sformatf("RING_RD_IDX masked at size 2^%0d", log2));
    end
    wr_expect(umt_pkg::REG_RING_SIZE, 4, 0, "RING_SIZE");
    rd_expect(umt_pkg::REG_RING_RD_IDX, 0, '1, "RING_RD_IDX after a ring size write");

    committed_decode();
  endtask

  // the css case decoded with committed tables
  task automatic committed_decode();
    umt_slot_txn base;
    umt_slot_txn committed;
    umt_dci_tx listed;
    umt_dci_tx unlisted;
    logic [umt_pkg::RNTI_W-1:0] stranger;
    int listed_index = -1;
    int unlisted_index = -1;
    int unsigned slot;
    int unsigned listed_seen = 0;
    umt_pkg::rec_t records[$];
    logic [15:0] rnti_address;
    logic [1:0] w_resp;
    logic [1:0] r_resp;
    logic [31:0] r_data;
    longint unsigned accepted;

    base = load_case("css_uss_css");
    if (base == null) return;
    if (base.tx.size() != 2) begin
      fail($sformatf("case css_uss_css sends %0d DCIs, expected 2", base.tx.size()));
      return;
    end
    listed = base.tx[0];
    unlisted = base.tx[1];
    stranger = ~unlisted.rnti;

    // pool rotated, the second DCI's RNTI replaced
    committed = new();
    copy_tables(committed, base);
    foreach (committed.pool[r]) begin
      committed.pool[r] = base.pool[(r + 5) % umt_pkg::NUM_RNTI];
      if (committed.pool[r].value == listed.rnti) listed_index = r;
      if (committed.pool[r].value == unlisted.rnti) unlisted_index = r;
      if (committed.pool[r].value == stranger) begin
        fail($sformatf("case css_uss_css already holds RNTI %04h", stranger));
        return;
      end
    end
    if (listed_index < 0 || unlisted_index < 0 || !committed.pool[listed_index].valid) begin
      fail("case css_uss_css does not hold the RNTIs of its DCIs");
      return;
    end
    committed.pool[unlisted_index].value = stranger;
    rnti_address = 16'(umt_pkg::RNTI_POOL_BASE + 4 * listed_index);

    // The block is not reset here, so the shadow tables and CORESET registers keep the
    // values written above until they are rewritten.
    env.seq.slot_cycles = 20000;
    env.seq.screen.dtx_enable = 1'b1;
    env.seq.configure();
    env.ring_configured();
    ring_restart(env.ring_size(), env.seq.ring_base);
    filling = new_slot();
    closed = null;
    issue_slots = 1'b1;
    env.scoreboard.keep_records = 1'b1;

    // CORESET commit
    write_coresets(base.coreset);
    commit_coresets(base.coreset, env.seq.hw_slot + 1);
    wait_ticks_apart(300);
    tick_slot();
    wait_cycles(4);
    rd_expect(umt_pkg::REG_CORESET_COMMIT, 0, 32'h8000_0000, "CORESET commit applied");
    expect_status(0, 32'h4, "CORESET commit applied");

    // table commit and the slot's LLRs
    slot = env.seq.hw_slot;
    late_tables(committed);
    rd_expect(umt_pkg::REG_COMMIT, 32'h8000_0000 | slot, 32'h8000_FFFF, "table commit armed");
    filling.tx.push_back(listed);
    send_cell(0, base.stream_llr[0]);
    env.fw_hold = 1'b1;
    wait_ticks_apart(2000);

    // The shadow entry takes the unlisted RNTI with its valid signals raised beside
    // slot_tick_i, so the write is handshaken in the tick's cycle. That is the first cycle
    // in which it is accepted, and it lands before the scheduler first reads the pool.
    fork
      tick_slot();
      raw_access(1, rnti_address, {15'd0, 1'b1, unlisted.rnti}, 4'hF, 1, 1, 0, 0, 0, w_resp,
                 r_data, r_resp);
    join
    env.fw_hold = 1'b0;
    accepted = (aw_cycle > w_cycle) ? aw_cycle : w_cycle;
    if (accepted != tick_cycle + 1)
      fail($sformatf("RNTI write accepted in cycle %0d, not in the tick's cycle %0d", accepted,
                     tick_cycle + 1));
    if (w_resp !== umt_pkg::AXI_RESP_OKAY)
      fail($sformatf("RNTI write in the tick's cycle answered %0d", w_resp));
    rd_expect(rnti_address, {15'd0, 1'b1, unlisted.rnti}, '1, "shadow RNTI read-back");
    settle();

    // one DCI record, of the listed RNTI under its committed index
    if (!env.scoreboard.kept.exists(slot)) fail($sformatf("slot %0d gave no records", slot));
    else records = env.scoreboard.kept[slot];
    foreach (records[i]) begin
      umt_pkg::rec_dci_t dci = umt_pkg::rec_dci_t'(records[i]);
      if (dci.hdr.rec_type != umt_pkg::REC_DCI) continue;
      if (dci.rnti == listed.rnti && int'(dci.rnti_idx) == listed_index &&
          int'(dci.cand.cell_id) == listed.cell_id && int'(dci.cand.first_cce) == listed.first_cce &&
          dci.cand.al == listed.al)
        listed_seen++;
      else
        fail($sformatf("committed tables: slot %0d: %s", slot,
                       umt_scoreboard::describe(records[i])));
    end
    if (listed_seen != 1)
      fail($sformatf("committed tables: slot %0d: %0d DCI records of RNTI %04h at index %0d, expected 1",
                     slot, listed_seen, listed.rnti, listed_index));
    env.scoreboard.keep_records = 1'b0;
    check_errors(0, "after the decode with committed tables");
  endtask

  // tables with no valid descriptor, written as DESC0 only
  task automatic write_empty_tables();
    for (int d = 0; d < umt_pkg::NUM_DESC; d++)
      wr_expect(16'(umt_pkg::DESC_BASE + 16 * d), 0, 0, "DESC0 write");
  endtask

  task automatic expect_status(logic [31:0] expected, logic [31:0] mask, string what);
    rd_expect(umt_pkg::REG_TABLE_STATUS, expected, mask, what);
  endtask

  task automatic commit_races();
    umt_slot_txn base;
    umt_slot_txn other;
    umt_slot_txn empty;
    int unsigned slot;
    logic [31:0] value;
    bit seen_before;
    bit seen_same;
    bit seen_after;

    base = load_case("css_uss_css");
    if (base == null) return;
    env.mem.max_resp_delay = 8;
    env.seq.slot_cycles = 20000;
    bring_up();
    issue_slots = 1'b1;
    write_coresets(base.coreset);
    commit_coresets(base.coreset, env.seq.hw_slot + 1);
    tick_slot();

    // late commit for the filling slot
    slot = env.seq.hw_slot;
    late_tables(base);
    rd_expect(umt_pkg::REG_COMMIT, 32'h8000_0000 | slot, 32'h8000_FFFF, "late commit armed");
    expect_status(32'h1, 32'h1, "late commit armed");
    send_case(base);
    wait_ticks_apart(env.seq.slot_cycles);
    tick_slot();
    wait_cycles(4);
    expect_status(32'h8, 32'hB, "late commit applied");

    // early commit for the next slot, then a commit for the slot that has pending tables
    slot = env.seq.hw_slot;
    write_tables(base);
    wr_expect(umt_pkg::REG_COMMIT, slot + 1, 0, "early COMMIT");
    tables_for[slot+1] = base;
    expect_status(32'h1, 32'h3, "early commit armed");
    send_case(base);
    wait_ticks_apart(env.seq.slot_cycles);
    tick_slot();
    wait_cycles(4);
    expect_status({16'(slot + 1), 16'h0002}, 32'hFFFF_0003, "early commit pending");
    wr_expect(umt_pkg::REG_COMMIT, slot + 1, umt_pkg::AXI_RESP_SLVERR,
              "COMMIT for a slot with pending tables");
    late_for[slot+1] = 1'b1;
    wr_expect(16'(umt_pkg::RNTI_SET_BASE + 4 * 15), 0, 0, "table write after a refused commit");
    check_errors(32'h2, "commit for a slot with pending tables", int'(slot + 1));
    send_case(base);
    wait_ticks_apart(env.seq.slot_cycles);
    tick_slot();
    wait_cycles(4);
    expect_status(32'h8, 32'hB, "pending tables applied");
    settle();

    // table write and a second commit while a commit is armed
    slot = env.seq.hw_slot;
    other = load_case("css_uss_css");
    foreach (other.pool[r]) other.pool[r] = base.pool[(r + 5) % umt_pkg::NUM_RNTI];
    late_tables(base);
    wr_expect(16'(umt_pkg::RNTI_POOL_BASE), {15'd0, 1'b1, 16'hBEEF}, umt_pkg::AXI_RESP_SLVERR,
              "table write while armed");
    rd_expect(16'(umt_pkg::RNTI_POOL_BASE), {15'd0, base.pool[0].valid, base.pool[0].value}, '1,
              "table entry after a refused write");
    wr_expect(umt_pkg::REG_COMMIT, slot, umt_pkg::AXI_RESP_SLVERR, "COMMIT while armed");
    late_for[slot] = 1'b1;
    rd_expect(umt_pkg::REG_COMMIT, 32'h8000_0000 | slot, 32'h8000_FFFF,
              "armed commit after a refused second commit");
    check_errors(32'h3, "table write and commit while armed", int'(slot));
    send_case(base);
    wait_ticks_apart(env.seq.slot_cycles);
    tick_slot();
    settle();

    // a late commit for a past slot is refused at once
    slot = env.seq.hw_slot;
    wr_expect(umt_pkg::REG_COMMIT, slot - 1, umt_pkg::AXI_RESP_SLVERR, "COMMIT for a past slot");
    wr_expect(umt_pkg::REG_COMMIT, slot + 2, umt_pkg::AXI_RESP_SLVERR, "COMMIT two slots ahead");
    late_for[slot+2] = 1'b1;
    rd_expect(umt_pkg::REG_COMMIT, 0, 32'h8000_0000, "refused commits left one armed");
    check_errors(32'h2, "refused commits", int'(slot));
    late_tables(base);
    send_case(base);
    wait_ticks_apart(env.seq.slot_cycles);
    tick_slot();

    // a slot with no tables, then the slot named by the refused commit
    send_case(base);
    wait_ticks_apart(2000);
    tick_slot();
    wait_ticks_apart(2000);
    tick_slot();
    settle();

    // commit for the filling slot around the tick's cycle
    empty = new();
    for (int offset = -5; offset <= 3; offset++) begin
      logic [1:0] w_resp;
      logic [1:0] r_resp;
      logic [31:0] r_data;
      longint unsigned accepted;
      slot = env.seq.hw_slot;
      write_empty_tables();
      wait_ticks_apart(300);
      env.fw_hold = 1'b1;
      fork
        begin
          if (offset > 0) wait_cycles(offset);
          tick_slot(1'b1);
        end
        raw_access(1, umt_pkg::REG_COMMIT, 32'(slot), 4'hF, (offset < 0) ? -offset : 0,
                   (offset < 0) ? -offset : 0, 0, 0, 0, w_resp, r_data, r_resp);
      join
      // slot_tick_i is registered at the port, so the tick acts in the cycle after tick_cycle
      accepted = (aw_cycle > w_cycle) ? aw_cycle : w_cycle;
      if (accepted <= tick_cycle) begin
        seen_before = 1'b1;
        if (w_resp !== umt_pkg::AXI_RESP_OKAY)
          fail($sformatf("commit for slot %0d accepted %0d cycles before its tick answered %0d",
                         slot, tick_cycle + 1 - accepted, w_resp));
        tables_for[slot] = empty;
      end else begin
        if (accepted == tick_cycle + 1) seen_same = 1'b1;
        else seen_after = 1'b1;
        if (w_resp !== umt_pkg::AXI_RESP_SLVERR)
          fail($sformatf("commit for slot %0d accepted %0d cycles after its tick answered %0d",
                         slot, accepted - tick_cycle - 1, w_resp));
        late_for[slot] = 1'b1;
      end
      register_closed();
      env.fw_hold = 1'b0;
      wait_cycles(20);
      rd_expect(umt_pkg::REG_COMMIT, 0, 32'h8000_0000, "commit around a tick left armed");
      check_errors((accepted <= tick_cycle) ? 0 : 2, $sformatf("commit at tick offset %0d", offset));
      settle();
    end
    if (!(seen_before && seen_same && seen_after))
      fail($sformatf("commit timing not covered: before %0b, tick's cycle %0b, after %0b",
                     seen_before, seen_same, seen_after));

    // pool and sets rewritten while the last slot drains
    slot = env.seq.hw_slot;
    late_tables(base);
    send_case(base);
    wait_ticks_apart(3000);
    tick_slot();
    late_tables(other);
    send_case(base);
    wait_ticks_apart($urandom_range(6000, 2500));
    env.mem.stall = 1'b1;
    wait_cycles($urandom_range(400, 0));
    tick_slot();
    wait_cycles($urandom_range(3000, 200));
    env.mem.stall = 1'b0;
    wait_ticks_apart(20000);
    tick_slot();
    settle();
    check_errors(0, "end of commit_races");
  endtask

  task automatic coreset_commit();
    umt_slot_txn base;
    umt_pkg::coreset_t next[umt_pkg::NUM_CELLS];
    umt_pkg::coreset_t half[umt_pkg::NUM_CELLS];
    umt_pkg::coreset_t changed;
    int unsigned slot;
    byte extra[$];

    base = load_case("css_uss_css");
    if (base == null) return;
    env.seq.slot_cycles = 20000;
    bring_up();
    issue_slots = 1'b1;
    next = base.coreset;
    next[umt_pkg::NUM_CELLS-1] = plain_coreset(8, 8);

    // shadow written without a commit changes nothing
    write_coresets(next);
    wait_ticks_apart(500);
    tick_slot();
    env.axis.send_block(0, base.stream_llr[0]);
    check_errors(32'h10, "block for a cell whose settings were written but not committed",
                 int'(env.seq.hw_slot));

    // refused commits leave nothing armed
    slot = env.seq.hw_slot;
    wr_expect(umt_pkg::REG_CORESET_COMMIT, slot, umt_pkg::AXI_RESP_SLVERR,
              "CORESET_COMMIT for the counter's slot");
    wr_expect(umt_pkg::REG_CORESET_COMMIT, (slot + 32768) % 65536, umt_pkg::AXI_RESP_SLVERR,
              "CORESET_COMMIT 2^15 slots ahead");
    wr_expect(umt_pkg::REG_CORESET_COMMIT, (slot + 65535) % 65536, umt_pkg::AXI_RESP_SLVERR,
              "CORESET_COMMIT for the previous slot");
    rd_expect(umt_pkg::REG_CORESET_COMMIT, 0, 32'h8000_0000, "refused CORESET commits");
    expect_status(0, 32'h4, "refused CORESET commits");
    check_errors(32'h4, "refused CORESET commits", int'(slot));
    write_coresets(next);

    // armed for two slots ahead
    commit_coresets(next, slot + 2);
    rd_expect(umt_pkg::REG_CORESET_COMMIT, 32'h8000_0000 | ((slot + 2) % 65536), 32'h8000_FFFF,
              "CORESET commit armed");
    expect_status(32'h4, 32'h4, "CORESET commit armed");
    changed = plain_coreset(0, 4);
    wr_expect(umt_pkg::CORESET_BASE, umt_slot_seq::coreset_cfg0(changed),
              umt_pkg::AXI_RESP_SLVERR, "CORESET write while armed");
    wr_expect(umt_pkg::CORESET_BASE + 16'h4, umt_slot_seq::coreset_cfg1(changed),
              umt_pkg::AXI_RESP_SLVERR, "CORESET write while armed");
    rd_expect(umt_pkg::CORESET_BASE, umt_slot_seq::coreset_cfg0(next[0]), '1,
              "CORESET shadow after a refused write");
    wr_expect(umt_pkg::REG_CORESET_COMMIT, slot + 1, umt_pkg::AXI_RESP_SLVERR,
              "second CORESET_COMMIT");
    rd_expect(umt_pkg::REG_CORESET_COMMIT, 32'h8000_0000 | ((slot + 2) % 65536), 32'h8000_FFFF,
              "armed CORESET commit after a refused second one");
    check_errors(32'hC, "CORESET writes while armed", int'(slot));

    // the tick before the named slot leaves the working set alone
    wait_ticks_apart(500);
    tick_slot();
    env.axis.send_block(0, base.stream_llr[0]);
    check_errors(32'h10, "block one slot before the CORESET commit applies");
    wait_ticks_apart(500);
    tick_slot();
    wait_cycles(4);
    expect_status(0, 32'h4, "CORESET commit applied");
    rd_expect(umt_pkg::REG_CORESET_COMMIT, 0, 32'h8000_0000, "CORESET commit applied");

    // both cells of the set apply at once
    late_tables(base);
    send_case(base);
    noise(extra, 8);
    send_cell(umt_pkg::NUM_CELLS - 1, extra);
    check_errors(0, "blocks in the slot the CORESET commit names");
    wait_ticks_apart(env.seq.slot_cycles);
    tick_slot();

    // a tick between two CORESET writes without a commit
    half = next;
    half[0].num_cce = 8;
    wr_expect(umt_pkg::CORESET_BASE, umt_slot_seq::coreset_cfg0(half[0]), 0, "CORESET write");
    wait_ticks_apart(env.seq.slot_cycles);
    tick_slot();
    half[0].duration = 2'd1;
    half[0].interleaved = 1'b0;
    half[0].bundle_size = 3'd6;
    wr_expect(umt_pkg::CORESET_BASE + 16'h4, umt_slot_seq::coreset_cfg1(half[0]), 0,
              "CORESET write");
    late_tables(base);
    send_case(base);
    check_errors(0, "block after CORESET writes with no commit");
    wait_ticks_apart(env.seq.slot_cycles);
    tick_slot();
    wait_ticks_apart(env.seq.slot_cycles);
    tick_slot();
    settle();
    check_errors(0, "end of coreset_commit");
  endtask

  // a block with no gaps, its first beat presented after delay cycles
  task automatic raw_block(int unsigned cell_id, byte values[$], int unsigned delay,
                           int unsigned cut = 0);
    umt_beat_t beats[$];
    int unsigned count;
    umt_axis_driver::pack(values, beats);
    count = (cut != 0 && cut < beats.size()) ? cut : beats.size();
    repeat (delay) @(posedge sif.clk);
    for (int unsigned i = 0; i < count; i++) begin
      int unsigned waited = 0;
      stream.tvalid <= 1'b1;
      stream.tdata  <= beats[i];
      stream.tuser  <= (i == 0) ? {3'(cell_id), 1'b1} : {3'($urandom), 1'b0};
      stream.tlast  <= (i == beats.size() - 1);
      do begin
        @(posedge sif.clk);
        waited++;
      end while (!stream.tready && waited < 200000);
    end
    stream.tvalid <= 1'b0;
    stream.tlast  <= 1'b0;
  endtask

  task automatic orphan_beats(int unsigned count);
    for (int unsigned i = 0; i < count; i++) begin
      stream.tvalid <= 1'b1;
      stream.tdata  <= {$urandom, $urandom, $urandom, $urandom};
      stream.tuser  <= {3'($urandom), 1'b0};
      stream.tlast  <= (i == count - 1);
      do @(posedge sif.clk); while (!stream.tready);
    end
    stream.tvalid <= 1'b0;
    stream.tlast  <= 1'b0;
  endtask

  task automatic stream_framing();
    umt_slot_txn base;
    umt_pkg::coreset_t cells[umt_pkg::NUM_CELLS];
    byte values[$];
    byte flagged[$];
    byte later[$];
    int unsigned slot;
    int unsigned unconfigured;
    logic [1:0] resp;

    base = load_case("css_uss_css");
    if (base == null) return;
    env.seq.slot_cycles = 20000;
    env.axis.drop_percent = 20;
    bring_up();
    issue_slots = 1'b1;
    cells = base.coreset;
    unconfigured = 1;
    cells[unconfigured] = '0;
    write_coresets(cells);
    commit_coresets(cells, env.seq.hw_slot + 1);
    wait_ticks_apart(500);
    tick_slot();
    slot = env.seq.hw_slot;
    late_tables(base);

    // beats with no start-of-block between blocks
    env.axis.send_block(0, base.stream_llr[0]);
    check_errors(0, "a clean block");
    orphan_beats(3);
    check_errors(32'h40, "beats with no start-of-block", int'(slot));

    // a start-of-block inside an open block
    values.delete();
    noise(values, 16);
    env.axis.send_block(0, values, 40);
    env.axis.send_block(0, base.stream_llr[0]);
    check_errors(32'h40, "start-of-block inside an open block", int'(slot));

    // a block past the cell's CCE count
    values = base.stream_llr[0];
    noise(values, 3);
    env.axis.send_block(0, values);
    check_errors(32'h10, "block past the CCE count", int'(slot));

    // blocks for an unconfigured cell and for a cell index past the build's cells
    values.delete();
    noise(values, 4);
    env.axis.send_block(unconfigured, values);
    env.axis.send_block(0, base.stream_llr[0]);
    check_errors(32'h10, "block for an unconfigured cell", int'(slot));
    if (umt_pkg::NUM_CELLS < 8) begin
      env.axis.send_block(umt_pkg::NUM_CELLS + $urandom_range(7 - umt_pkg::NUM_CELLS, 0), values);
      env.axis.send_block(0, base.stream_llr[0]);
      check_errors(32'h10, "block for a cell index at or above NUM_CELLS", int'(slot));
    end

    // all-zero and saturated CCEs, -128 inputs
    flagged = base.stream_llr[0];
    for (int i = 0; i < umt_pkg::LLRS_PER_CCE; i++) begin
      flagged[9*umt_pkg::LLRS_PER_CCE+i] = 0;
      flagged[12*umt_pkg::LLRS_PER_CCE+i] = (flagged[12*umt_pkg::LLRS_PER_CCE+i] < 0) ? -128 : 127;
      if (i % 7 == 0 && flagged[2*umt_pkg::LLRS_PER_CCE+i] < -100)
        flagged[2*umt_pkg::LLRS_PER_CCE+i] = -128;
    end
    send_cell(0, flagged);
    check_errors(0, "flagged CCEs");
    wait_ticks_apart(env.seq.slot_cycles);
    tick_slot();

    // a block still open at the tick keeps its complete CCEs
    slot = env.seq.hw_slot;
    late_tables(base);
    values = base.stream_llr[0];
    env.axis.send_block(0, values, 60);
    values = values[0:8*umt_pkg::LLRS_PER_CCE-1];
    filling.set_cell_llrs(0, values);
    wait_ticks_apart(env.seq.slot_cycles);
    tick_slot();
    env.axis.finish_block();
    check_errors(32'h20, "block open at a tick");

    // the first beat of a block in the tick's cycle belongs to the new slot
    slot = env.seq.hw_slot;
    late_tables(base);
    send_case(base);
    later = base.stream_llr[0];
    for (int i = 0; i < 4 * umt_pkg::LLRS_PER_CCE; i++) later[i] = byte'($urandom_range(160, 0) - 80);
    wait_ticks_apart(env.seq.slot_cycles);
    fork
      tick_slot();
      begin
        @(posedge sif.clk);
        raw_block(0, later, 0);
      end
    join
    filling.set_cell_llrs(0, later);
    if (beat_cycles.size() < 108 || beat_cycles[beat_cycles.size()-108] != tick_cycle)
      fail("first beat of the block was not accepted in the tick's cycle");
    check_errors(0, "block starting in the tick's cycle");

    // disable in mid-block, then a block in the first cycle after enable
    late_tables(base);
    env.axis.send_block(0, base.stream_llr[0], 30);
    wr_expect(umt_pkg::REG_CTRL, 32'h2, 0, "CTRL disable");
    env.axis.init();
    wait_cycles(10);
    if (stream.tready !== 1'b0) fail("tready high with ENABLE low");
    fork
      raw_block(0, later, 0);
      begin
        wait_cycles(5);
        wr_expect(umt_pkg::REG_CTRL, 32'h3, 0, "CTRL enable");
      end
    join
    check_errors(0, "block in the first cycle after enable");
    wait_ticks_apart(env.seq.slot_cycles);
    tick_slot();
    wait_ticks_apart(2000);
    tick_slot();
    settle();

    // beats without start-of-block after enable are discarded
    wr_expect(umt_pkg::REG_CTRL, 32'h2, 0, "CTRL disable");
    wr_expect(umt_pkg::REG_CTRL, 32'h3, 0, "CTRL enable");
    orphan_beats(2);
    check_errors(0, "beats with no start-of-block after ENABLE");
  endtask

  // records taken by the own firmware: SKIP records of skip_tables, then SLOT_END; returns
  // the slot ends and the overruns they report
  function void check_got(int unsigned skips_per_slot, bit tables, int first_slot,
                          output int unsigned slot_ends, output int unsigned overruns);
    int previous = first_slot - 1;
    int unsigned skips = 0;
    int unsigned gaps = 0;
    slot_ends = 0;
    overruns = 0;
    foreach (got[i]) begin
      umt_pkg::rec_hdr_t hdr = header(got[i]);
      if (hdr.rec_type == umt_pkg::REC_SKIP) begin
        umt_pkg::rec_skip_t skip = umt_pkg::rec_skip_t'(got[i]);
        if (skip.reason != umt_pkg::SKIP_CCE_MISSING || skip.cand_idx != umt_pkg::CAND_W'(skips))
          fail($sformatf("record %0d: %s", i, umt_scoreboard::describe(got[i])));
        skips++;
      end else if (hdr.rec_type == umt_pkg::REC_SLOT_END) begin
        umt_pkg::rec_slot_end_t slot_end = umt_pkg::rec_slot_end_t'(got[i]);
        int unsigned gap = (int'(hdr.slot) - previous - 1 + 65536) % 65536;
        logic [7:0] flags = tables ? 8'h00 : 8'h01;
        gaps += gap;
        if (slot_end.decodes != 0 || slot_end.skips != 10'(skips) ||
            slot_end.pairs != 10'(skips) || skips != (tables ? skips_per_slot : 0) ||
            slot_end.flags != flags)
          fail($sformatf("record %0d: %s", i, umt_scoreboard::describe(got[i])));
        overruns += slot_end.overrun;
        slot_ends++;
        previous = int'(hdr.slot);
        skips = 0;
      end else begin
        fail($sformatf("record %0d: %s", i, umt_scoreboard::describe(got[i])));
      end
    end
    if (gaps != overruns)
      fail($sformatf("SLOT_END records report %0d overruns, %0d slot numbers are missing",
                     overruns, gaps));
  endfunction

  // ring indices when the writer is idle
  task automatic check_indices(int unsigned expected_fill, string what);
    logic [31:0] write_index;
    logic [31:0] issue_index;
    logic [31:0] read_index;
    int unsigned span = 2 * ring_records;
    rd(umt_pkg::REG_RING_WR_IDX, write_index);
    rd(umt_pkg::REG_RING_ISSUE_IDX, issue_index);
    rd(umt_pkg::REG_RING_RD_IDX, read_index);
    if (write_index != 32'(answered) || issue_index != 32'(issued) || read_index != 32'(fw_index))
      fail($sformatf("%s: write, issue and read index %0d %0d %0d, expected %0d %0d %0d", what,
                     write_index, issue_index, read_index, answered, issued, fw_index));
    if ((write_index + span - read_index) % span != expected_fill)
      fail($sformatf("%s: ring holds %0d records, expected %0d", what,
                     (write_index + span - read_index) % span, expected_fill));
  endtask

  task automatic ring_full();
    int unsigned sizes[2] = '{1, 2};
    logic [umt_pkg::AXI_ADDR_W-1:0] bases[2] = '{40'h00_8000_1FE0, 40'h00_8000_0FC0};
    umt_slot_txn tables;
    umt_pkg::coreset_t cells[umt_pkg::NUM_CELLS];
    logic [31:0] value;
    int unsigned slot_ends;
    int unsigned overruns;
    int first;

    foreach (sizes[s]) begin
      int unsigned size = 1 << sizes[s];
      env.fw_hold = 1'b1;
      env.mem.min_resp_delay = 20;
      env.mem.max_resp_delay = 60;
      env.mem.aw_ready_percent = 50;
      env.mem.w_ready_percent = 50;
      bring_up(sizes[s], bases[s]);
      issue_slots = 1'b0;
      ring_check = 1'b1;
      got.delete();
      got_resp.delete();
      tables = skip_tables(5);
      cells = working;
      cells[0] = plain_coreset(0, 16);
      write_coresets(cells);
      commit_coresets(cells, env.seq.hw_slot + 1);
      wr_expect(umt_pkg::REG_RING_IRQ_FILL, size, 0, "RING_IRQ_FILL");
      first = int'(env.seq.hw_slot) + 1;

      // the enable slot's SLOT_END fills one place
      wait_ticks_apart(300);
      tick_slot();
      wait_cycles(400);
      check_indices(1, "after the first record");
      fw_consume();
      got.delete();
      check_indices(0, "after the first record was read");

      // each slot: six records with the firmware held, then slow reads
      for (int n = 0; n < 4; n++) begin
        late_tables(tables, 1'b0);
        wait_ticks_apart(300);
        tick_slot();
        wait_cycles(600);
        check_indices(size, "ring held full");
        rd(umt_pkg::REG_IRQ_STATUS, value);
        if (!value[1]) fail("IRQ_STATUS fill bit clear with the ring full");
        fw_run = 1'b1;
        fork
          fw_loop();
        join_none
        wait_cycles(5000);
        fw_run = 1'b0;
        wait_cycles(fw_gap_max + 100);
        fw_consume();
        wait_cycles(200);
        fw_consume();
        check_indices(0, "ring drained");
        rd(umt_pkg::REG_IRQ_STATUS, value);
        if (value[1]) fail("IRQ_STATUS fill bit set with the ring empty");
      end
      check_got(5, 1'b1, first, slot_ends, overruns);
      if (slot_ends != 4 || overruns != 0)
        fail($sformatf("ring of %0d: %0d slot ends and %0d overruns, expected 4 and 0", size,
                       slot_ends, overruns));
      if (max_fill != size) fail($sformatf("ring of %0d never filled, fill reached %0d", size,
                                           max_fill));
      check_errors(0, "ring_full");
      ring_check = 1'b0;
    end
  endtask

  // A read index ahead of the write index is a firmware error, after which the writer
  // issues nothing until it is valid again. The write responses are held back, so the
  // read index can be put between the write and issue indices.
  task automatic ring_read_ahead();
    umt_slot_txn tables;
    umt_pkg::coreset_t cells[umt_pkg::NUM_CELLS];
    logic [31:0] value;
    int unsigned span;
    int unsigned ahead;
    int unsigned answered_at_write;
    int unsigned issued_at_write;
    int unsigned issued_ahead = 0;
    int unsigned slot_ends;
    int unsigned overruns;
    int first;

    env.fw_hold = 1'b1;
    env.mem.aw_ready_percent = 100;
    env.mem.w_ready_percent = 100;
    env.mem.min_resp_delay = 2;
    env.mem.max_resp_delay = 6;
    bring_up(3);
    issue_slots = 1'b0;
    ring_check = 1'b1;
    span = 2 * ring_records;
    tables = skip_tables(4);
    cells = working;
    cells[0] = plain_coreset(0, 16);
    write_coresets(cells);
    commit_coresets(cells, env.seq.hw_slot + 1);

    // the enable slot's SLOT_END, read at once
    wait_ticks_apart(300);
    tick_slot();
    wait_cycles(400);
    fw_consume();
    got.delete();
    got_resp.delete();
    first = int'(env.seq.hw_slot);

    // five records whose responses are held
    env.mem.min_resp_delay = 4000;
    env.mem.max_resp_delay = 4000;
    late_tables(tables, 1'b0);
    wait_ticks_apart(300);
    tick_slot();
    wait_cycles(300);
    if (answered == issued || (issued + span - answered) % span < 2) begin
      fail($sformatf("write index %0d and issue index %0d leave no room between them", answered,
                     issued));
      return;
    end

    // read index one past the write index, below the issue index, then five more records
    ahead = (answered + 1) % span;
    answered_at_write = answered;
    env.firmware_axil.write_ok(umt_pkg::REG_RING_RD_IDX, 32'(ahead));
    issued_at_write = issued;
    late_tables(tables, 1'b0);
    wait_ticks_apart(300);
    tick_slot();
    while (answered == answered_at_write && env.seq.cycles_since_tick < 3000) begin
      @(posedge sif.clk);
      if (issued != issued_at_write) issued_ahead = (issued + span - issued_at_write) % span;
    end
    if (answered != answered_at_write)
      fail("a write response returned before the end of the window");
    if (issued_ahead != 0)
      fail($sformatf("%0d records issued while the read index %0d was ahead of the write index %0d",
                     issued_ahead, ahead, answered_at_write));
    rd(umt_pkg::REG_RING_ISSUE_IDX, value);
    if (value != 32'(issued_at_write) && issued_ahead == 0)
      fail($sformatf("RING_ISSUE_IDX %0d, expected %0d", value, issued_at_write));

    // valid again: everything written and read, nothing lost or doubled
    env.mem.min_resp_delay = 2;
    env.mem.max_resp_delay = 6;
    env.firmware_axil.write_ok(umt_pkg::REG_RING_RD_IDX, 32'(fw_index));
    wait_cycles(4500);
    fw_consume();
    wait_cycles(600);
    fw_consume();
    wait_cycles(600);
    fw_consume();
    check_indices(0, "after the read index was valid again");
    check_got(4, 1'b1, first, slot_ends, overruns);
    if (slot_ends != 2 || overruns != 0)
      fail($sformatf("%0d slot ends and %0d overruns, expected 2 and 0", slot_ends, overruns));
    check_errors(0, "ring_read_ahead");
    ring_check = 1'b0;
  endtask

  task automatic write_error();
    umt_slot_txn tables;
    umt_pkg::coreset_t cells[umt_pkg::NUM_CELLS];
    logic [31:0] value;
    int unsigned slot_ends;
    int unsigned overruns;
    int first;
    int unsigned failed_records;

    env.fw_hold = 1'b1;
    env.mem.max_resp_delay = 10;
    bring_up(3);
    issue_slots = 1'b0;
    ring_check = 1'b1;
    got.delete();
    got_resp.delete();
    env.mem.error_burst.delete();
    env.mem.error_resp = umt_pkg::AXI_RESP_SLVERR;
    env.mem.error_burst[2] = 1'b1;
    env.mem.error_burst[5] = 1'b1;
    tables = skip_tables(5);
    cells = working;
    cells[0] = plain_coreset(0, 16);
    write_coresets(cells);
    commit_coresets(cells, env.seq.hw_slot + 1);
    first = int'(env.seq.hw_slot) + 1;
    wait_ticks_apart(300);
    tick_slot();
    wait_cycles(400);
    fw_consume();
    got.delete();
    got_resp.delete();
    got_index.delete();
    fw_run = 1'b1;
    fork
      fw_loop();
    join_none

    // SLVERR on two bursts
    for (int n = 0; n < 3; n++) begin
      late_tables(tables, 1'b0);
      wait_ticks_apart(3000);
      tick_slot();
    end
    wait_ticks_apart(3000);
    fw_run = 1'b0;
    wait_cycles(fw_gap_max + 100);
    fw_consume();
    if (error_index.size() != 2) fail($sformatf("%0d failed bursts seen, expected 2",
                                                error_index.size()));
    else rd_expect(umt_pkg::REG_RING_ERR_IDX, 32'h8000_0000 | error_index[0], '1,
                   "RING_ERR_IDX after write errors");
    check_indices(0, "after write errors");
    failed_records = 0;
    foreach (got_resp[i]) begin
      if (got_resp[i] == umt_pkg::AXI_RESP_OKAY) continue;
      failed_records++;
      if (header(env.mem.read_record(ring_base + 40'(32 * (got_index[i] % ring_records)))).seq ==
          header(got[i]).seq)
        fail($sformatf("failed record %0d is in the ring with its sequence number", i));
    end
    if (failed_records == 0) fail("no record write failed");
    check_errors(32'h400, "SLVERR write responses");

    // DECERR counts as an error, EXOKAY as success
    env.mem.error_burst.delete();
    env.mem.error_resp = 2'b11;
    env.mem.error_burst[env.mem.num_bursts + 1] = 1'b1;
    fw_run = 1'b1;
    fork
      fw_loop();
    join_none
    late_tables(tables, 1'b0);
    wait_ticks_apart(3000);
    tick_slot();
    wait_cycles(1500);
    check_errors(32'h400, "DECERR write response");
    env.mem.error_burst.delete();
    env.mem.error_resp = 2'b01;
    env.mem.error_burst[env.mem.num_bursts + 1] = 1'b1;
    late_tables(tables, 1'b0);
    wait_ticks_apart(3000);
    tick_slot();
    wait_ticks_apart(3000);
    fw_run = 1'b0;
    wait_cycles(fw_gap_max + 100);
    fw_consume();
    check_errors(0, "EXOKAY write response");
    check_indices(0, "after all records");
    check_got(5, 1'b1, first, slot_ends, overruns);
    if (slot_ends != 5) fail($sformatf("%0d slot ends, expected 5", slot_ends));
    env.mem.error_burst.delete();
    env.mem.error_resp = umt_pkg::AXI_RESP_SLVERR;
    ring_check = 1'b0;
  endtask

  task automatic overrun();
    logic [31:0] value;
    int unsigned slot_ends;
    int unsigned overruns;
    int unsigned ticks;
    int first;

    env.fw_hold = 1'b1;
    bring_up(1);
    issue_slots = 1'b0;
    ring_check = 1'b1;
    got.delete();
    got_resp.delete();
    first = int'(env.seq.hw_slot);
    ticks = 0;

    // the ring stays full across several ticks
    for (int n = 0; n < 40; n++) begin
      wait_ticks_apart(400);
      tick_slot();
      ticks++;
    end
    wait_cycles(300);
    check_indices(2, "ring held full");
    rd(umt_pkg::REG_OVERRUN_COUNT, value);
    if (value == 0) fail("OVERRUN_COUNT is 0 with the ring held full across 40 ticks");

    // released
    fw_run = 1'b1;
    fw_gap_min = 20;
    fw_gap_max = 60;
    fw_batch = 2;
    fork
      fw_loop();
    join_none
    for (int n = 0; n < 4; n++) begin
      wait_ticks_apart(3000);
      tick_slot();
      ticks++;
    end
    wait_cycles(2000);
    fw_run = 1'b0;
    wait_cycles(200);
    fw_consume();
    check_got(0, 1'b0, first, slot_ends, overruns);
    if (slot_ends + overruns != ticks)
      fail($sformatf("%0d slot ends and %0d overruns for %0d ticks", slot_ends, overruns, ticks));
    if (overruns == 0) fail("no slot was reported as overrun");
    if (got.size() > ticks) fail($sformatf("%0d records for %0d ticks", got.size(), ticks));
    rd_expect(umt_pkg::REG_OVERRUN_COUNT, overruns, '1, "OVERRUN_COUNT");
    check_errors(32'h800, "overrun");
    wr_expect(umt_pkg::REG_OVERRUN_COUNT, 1, 0, "OVERRUN_COUNT");
    rd_expect(umt_pkg::REG_OVERRUN_COUNT, 0, '1, "OVERRUN_COUNT after a write");
    ring_check = 1'b0;
  endtask

  // one slot of the CSS case through the scoreboard, after a fresh bring-up
  task automatic case_slot(umt_slot_txn base);
    issue_slots = 1'b1;
    env.fw_hold = 1'b0;
    write_coresets(base.coreset);
    commit_coresets(base.coreset, env.seq.hw_slot + 1);
    wait_ticks_apart(300);
    tick_slot();
    late_tables(base);
    send_case(base);
    wait_ticks_apart(env.seq.slot_cycles);
    tick_slot();
    wait_ticks_apart(env.seq.slot_cycles);
    tick_slot();
    settle();
  endtask

  // registers away from their reset values, a commit and a CORESET commit armed
  task automatic dirty_registers();
    umt_slot_txn tables = skip_tables(3);
    int unsigned slot = env.seq.hw_slot;
    logic [1:0] resp;
    wr_expect(umt_pkg::REG_IRQ_ENABLE, 7, 0, "IRQ_ENABLE");
    wr_expect(umt_pkg::REG_SCREEN_THRESH, 300, 0, "SCREEN_THRESH");
    wr_expect(umt_pkg::REG_SCREEN_QUALITY, 32'h00_7F_3F_1F, 0, "SCREEN_QUALITY");
    wr_expect(umt_pkg::REG_RING_IRQ_FILL, 3, 0, "RING_IRQ_FILL");
    wr_expect(umt_pkg::REG_COMMIT, slot + 9, umt_pkg::AXI_RESP_SLVERR, "refused COMMIT");
    write_tables(tables, 1'b0);
    wr_expect(umt_pkg::CORESET_BASE + 16'h10, umt_slot_seq::coreset_cfg0(plain_coreset(3, 8)),
              0, "CORESET write");
    wr_expect(umt_pkg::REG_CORESET_COMMIT, slot + 5, 0, "CORESET_COMMIT");
    wr_expect(umt_pkg::REG_COMMIT, slot, 0, "COMMIT");
    wait_cycles(8);
    rd_expect(umt_pkg::REG_TABLE_STATUS, 32'h5, 32'h5, "commits armed before reset");
  endtask

  task automatic reset_alone_regs();
    umt_slot_txn base;
    base = load_case("css_uss_css");
    if (base == null) return;
    env.seq.slot_cycles = 20000;
    bring_up(4, 40'h00_8000_0000, 1'b1);
    case_slot(base);
    dirty_registers();
    wait_cycles(100);
    reset_first_access($urandom_range(40, 1), "reset alone");
    check_reset_values("after a reset alone");
    if (stream.tready !== 1'b0) fail("tready high after reset");
    bring_up();
    case_slot(base);
    check_errors(0, "after recovery");
  endtask

  task automatic reset_mid_traffic_regs();
    umt_slot_txn base;
    logic [1:0] w_resp;
    logic [1:0] r_resp;
    logic [31:0] r_data;
    base = load_case("css_uss_css");
    if (base == null) return;
    env.seq.slot_cycles = 20000;

    // in a register write, address taken and data not yet sent
    bring_up();
    dirty_registers();
    env.axil.max_valid_delay = 40;
    fork
      begin
        logic [1:0] resp;
        env.axil.write(umt_pkg::REG_SCREEN_THRESH, 32'd999, resp);
      end
    join_none
    for (int waited = 0; waited < 200; waited++) begin
      @(posedge sif.clk);
      if (bus.awvalid != bus.wvalid) break;
    end
    if (bus.awvalid == bus.wvalid) fail("no register write with one channel waiting to cut");
    reset_first_access($urandom_range(20, 2), "reset in a register write");
    env.axil.max_valid_delay = 3;
    check_reset_values("after a reset in a register write");

    // in a stream block; the firmware runs, so the slot closed by the first tick is issued
    // and the reset drops it if its SLOT_END is not read by then
    bring_up();
    issue_slots = 1'b1;
    write_coresets(base.coreset);
    commit_coresets(base.coreset, env.seq.hw_slot + 1);
    wait_ticks_apart(300);
    tick_slot();
    env.axis.send_block(0, base.stream_llr[0], 50);
    env.axis.init();
    reset_first_access($urandom_range(20, 2), "reset in a stream block");
    if (stream.tready !== 1'b0) fail("tready high after reset");
    check_reset_values("after a reset in a stream block");
    bring_up();
    issue_slots = 1'b1;
    write_coresets(base.coreset);
    commit_coresets(base.coreset, env.seq.hw_slot + 1);
    wait_ticks_apart(300);
    tick_slot();
    late_tables(base);
    filling.set_cell_llrs(0, base.stream_llr[0]);
    wr_expect(umt_pkg::REG_CTRL, 32'h2, 0, "CTRL disable");
    fork
      raw_block(0, base.stream_llr[0], 0);
      begin
        wait_cycles(3);
        wr_expect(umt_pkg::REG_CTRL, 32'h3, 0, "CTRL enable");
      end
    join
    check_errors(0, "block in the first cycle after enable");
    wait_ticks_apart(env.seq.slot_cycles);
    tick_slot();
    wait_ticks_apart(env.seq.slot_cycles);
    tick_slot();
    settle();

    // in a record burst
    env.mem.w_ready_percent = 15;
    env.fw_hold = 1'b1;
    issue_slots = 1'b0;
    late_tables(skip_tables(8));
    wait_ticks_apart(300);
    tick_slot();
    for (int waited = 0; waited < 20000; waited++) begin
      @(posedge sif.clk);
      if (wr_bus.wvalid && !wr_bus.wlast && wr_bus.wready) break;
    end
    if (!(wr_bus.wvalid && !wr_bus.wlast)) fail("no record burst to cut");
    reset_first_access($urandom_range(20, 2), "reset in a record burst");
    env.mem.w_ready_percent = 70;
    check_reset_values("after a reset in a record burst");
    env.fw_hold = 1'b0;
    bring_up();
    case_slot(base);
    check_errors(0, "after recovery");
  endtask

  task automatic irq();
    logic [31:0] value;
    logic [1:0] resp;
    env.fw_hold = 1'b1;
    env.seq.irq_enable = 3'b000;
    bring_up(2);
    issue_slots = 1'b0;
    got.delete();

    // slot end written
    wait_ticks_apart(300);
    tick_slot();
    wait_cycles(300);
    rd_expect(umt_pkg::REG_IRQ_STATUS, 32'h1, 32'h7, "SLOT_END written");
    if (sif.irq !== 1'b0) fail("irq_o high with every source disabled");
    wr_expect(umt_pkg::REG_IRQ_ENABLE, 32'h1, 0, "IRQ_ENABLE");
    wait_cycles(4);
    if (sif.irq !== 1'b1) fail("irq_o low with SLOT_END written and enabled");
    wr_expect(umt_pkg::REG_IRQ_STATUS, 32'h0, 0, "IRQ_STATUS");
    rd_expect(umt_pkg::REG_IRQ_STATUS, 32'h1, 32'h1, "IRQ_STATUS after writing 0");
    wr_expect(umt_pkg::REG_IRQ_STATUS, 32'h1, 0, "IRQ_STATUS");
    rd_expect(umt_pkg::REG_IRQ_STATUS, 32'h0, 32'h1, "IRQ_STATUS after writing 1");
    wait_cycles(4);
    if (sif.irq !== 1'b0) fail("irq_o high after SLOT_END written was cleared");

    // ring fill at the threshold
    wr_expect(umt_pkg::REG_IRQ_ENABLE, 32'h2, 0, "IRQ_ENABLE");
    wr_expect(umt_pkg::REG_RING_IRQ_FILL, 2, 0, "RING_IRQ_FILL");
    wait_cycles(6);
    rd_expect(umt_pkg::REG_IRQ_STATUS, 32'h0, 32'h2, "fill below the threshold");
    wait_ticks_apart(300);
    tick_slot();
    wait_cycles(300);
    rd_expect(umt_pkg::REG_IRQ_STATUS, 32'h3, 32'h3, "fill at the threshold");
    wait_cycles(4);
    if (sif.irq !== 1'b1) fail("irq_o low with the ring fill at the threshold and enabled");
    wr_expect(umt_pkg::REG_IRQ_STATUS, 32'h2, 0, "IRQ_STATUS");
    rd_expect(umt_pkg::REG_IRQ_STATUS, 32'h2, 32'h2, "fill bit after writing 1");
    wr_expect(umt_pkg::REG_RING_IRQ_FILL, 0, 0, "RING_IRQ_FILL");
    wait_cycles(6);
    rd_expect(umt_pkg::REG_IRQ_STATUS, 32'h0, 32'h2, "fill threshold 0");
    if (sif.irq !== 1'b0) fail("irq_o high with the fill threshold 0");
    wr_expect(umt_pkg::REG_RING_IRQ_FILL, 2, 0, "RING_IRQ_FILL");
    wait_cycles(6);
    rd_expect(umt_pkg::REG_IRQ_STATUS, 32'h2, 32'h2, "fill threshold back to 2");
    fw_consume();
    wait_cycles(6);
    rd_expect(umt_pkg::REG_IRQ_STATUS, 32'h0, 32'h2, "fill after the firmware read");
    if (sif.irq !== 1'b0) fail("irq_o high after the ring was read");

    // any error
    wr_expect(umt_pkg::REG_IRQ_ENABLE, 32'h4, 0, "IRQ_ENABLE");
    wr_expect(umt_pkg::REG_COMMIT, env.seq.hw_slot + 7, umt_pkg::AXI_RESP_SLVERR, "refused COMMIT");
    wait_cycles(6);
    rd_expect(umt_pkg::REG_IRQ_STATUS, 32'h4, 32'h4, "error");
    if (sif.irq !== 1'b1) fail("irq_o low with an error and enabled");
    wr_expect(umt_pkg::REG_IRQ_STATUS, 32'h4, 0, "IRQ_STATUS");
    rd_expect(umt_pkg::REG_IRQ_STATUS, 32'h4, 32'h4, "error bit after writing 1");
    wr_expect(umt_pkg::REG_IRQ_ENABLE, 32'h0, 0, "IRQ_ENABLE");
    wait_cycles(4);
    if (sif.irq !== 1'b0) fail("irq_o high with the error source disabled");
    wr_expect(umt_pkg::REG_IRQ_ENABLE, 32'h4, 0, "IRQ_ENABLE");
    wr_expect(umt_pkg::REG_ERR_STATUS, ERR_ALL, 0, "ERR_STATUS");
    wait_cycles(6);
    rd_expect(umt_pkg::REG_IRQ_STATUS, 32'h0, 32'h4, "error bit after ERR_STATUS cleared");
    if (sif.irq !== 1'b0) fail("irq_o high after ERR_STATUS was cleared");
  endtask
endclass

`endif
