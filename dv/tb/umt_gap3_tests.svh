`ifndef UMT_GAP3_TESTS_SVH
`define UMT_GAP3_TESTS_SVH

class umt_gap3_tests extends umt_gap_tests;
  localparam int unsigned RING_SLOT_RECORDS = 6;
  localparam int unsigned RING_HOLD_CYCLES = 4000;
  localparam int unsigned TABLE_STATUS_BUSY = 4;
  localparam int unsigned LITE_SOAK_ACCESSES = 300;
  localparam int unsigned LITE_REPORTED_ERRORS = 10;
  localparam logic [15:0] LITE_UNMAPPED = 16'h001C;

  function new(umt_env environment);
    super.new(environment);
  endfunction

  task automatic run(input string name, output bit known, output bit test_failed,
                     output string test_reason);
    super.run("", known, test_failed, test_reason);
    known = 1'b1;
    failed = 1'b0;
    reason = "";
    case (name)
      "ring_config": ring_config();
      "axil_timing": axil_timing();
      default: known = 1'b0;
    endcase
    if (known && !failed && ring_errors != 0) fail(ring_first_error);
    test_failed = failed;
    test_reason = reason;
  endtask

  // ring configuration

  umt_slot_txn ring_tables;
  int unsigned ring_slots;
  int unsigned ring_log2_now;

  task automatic ring_enable(bit enable);
    wr_expect(umt_pkg::REG_CTRL, {30'd0, env.seq.screen.dtx_enable, enable},
              umt_pkg::AXI_RESP_OKAY, "CTRL");
  endtask

  task automatic ring_registers(logic [umt_pkg::AXI_ADDR_W-1:0] base, int unsigned log2,
                                string what);
    rd_expect(umt_pkg::REG_RING_BASE_LO, {base[31:5], 5'd0}, '1, what);
    rd_expect(umt_pkg::REG_RING_BASE_HI, {24'd0, base[39:32]}, '1, what);
    rd_expect(umt_pkg::REG_RING_SIZE, 32'(log2), '1, what);
  endtask

  task automatic ring_indices_zero(string what);
    rd_expect(umt_pkg::REG_RING_WR_IDX, 0, '1, what);
    rd_expect(umt_pkg::REG_RING_ISSUE_IDX, 0, '1, what);
    rd_expect(umt_pkg::REG_RING_RD_IDX, 0, '1, what);
  endtask

  // the testbench follows a configuration that the block accepted
  function void ring_apply(logic [umt_pkg::AXI_ADDR_W-1:0] base, int unsigned log2);
    env.seq.ring_base = base;
    env.seq.ring_log2 = log2;
    env.ring_configured();
    ring_restart(1 << log2, base);
    ring_log2_now = log2;
  endfunction

  // valid values that differ from the configuration, and sizes outside 1 to 16
  task automatic ring_refused(string what);
    int unsigned other_log2 = (ring_log2_now % 16) + 1;
    wr_expect(umt_pkg::REG_RING_BASE_LO, ring_base[31:0] ^ 32'h0123_4560,
              umt_pkg::AXI_RESP_SLVERR, {what, ": RING_BASE_LO"});
    wr_expect(umt_pkg::REG_RING_BASE_HI, {24'd0, ring_base[39:32] ^ 8'hC3},
              umt_pkg::AXI_RESP_SLVERR, {what, ": RING_BASE_HI"});
    wr_expect(umt_pkg::REG_RING_SIZE, 32'(other_log2), umt_pkg::AXI_RESP_SLVERR,
              {what, ": RING_SIZE"});
    wr_expect(umt_pkg::REG_RING_SIZE, 0, umt_pkg::AXI_RESP_SLVERR, {what, ": RING_SIZE 0"});
    wr_expect(umt_pkg::REG_RING_SIZE, 17, umt_pkg::AXI_RESP_SLVERR, {what, ": RING_SIZE 17"});
    ring_registers(ring_base, ring_log2_now, {what, ", read back"});
  endtask

  task automatic ring_wait_idle(string what);
    logic [31:0] status;
    for (int n = 0; n < 100; n++) begin
      rd(umt_pkg::REG_TABLE_STATUS, status);
      if (!status[TABLE_STATUS_BUSY]) return;
      wait_cycles(100);
    end
    fail($sformatf("%s: TABLE_STATUS.busy still set with ENABLE clear and nothing to write", what));
  endtask

  // own firmware until every record of the slots ticked so far is read
  task automatic ring_drain(string what);
    int unsigned target = ring_slots * RING_SLOT_RECORDS;
    for (int n = 0; n < 80 && got.size() < target; n++) begin
      wait_cycles(150);
      fw_consume();
    end
    if (got.size() != target)
      fail($sformatf("%s: %0d records read, expected %0d", what, got.size(), target));
  endtask

  task automatic ring_slot();
    late_tables(ring_tables, 1'b0);
    wait_ticks_apart(300);
    tick_slot();
    ring_slots++;
  endtask

  // the first record read from position first continues the sequence numbers at ring index 0
  function void ring_continues(int unsigned first, int unsigned last_seq, string what);
    umt_pkg::rec_hdr_t hdr;
    if (got.size() <= first) begin
      fail($sformatf("%s: no record after the new configuration", what));
      return;
    end
    hdr = header(got[first]);
    if (got_index[first] != 0)
      fail($sformatf("%s: first record at ring index %0d", what, got_index[first]));
    if (hdr.seq != umt_pkg::SEQ_W'(last_seq + 1))
      fail($sformatf("%s: first record has SEQ %0d, expected %0d", what, hdr.seq, last_seq + 1));
  endfunction

  function int unsigned last_seq();
    return (got.size() == 0) ? 0 : int'(header(got[got.size()-1]).seq);
  endfunction

  task automatic ring_config();
    umt_pkg::coreset_t cells[umt_pkg::NUM_CELLS];
    logic [umt_pkg::AXI_ADDR_W-1:0] base;
    logic [31:0] status;
    logic [1:0] resp;
    int unsigned first;
    int unsigned sequence_before;
    int unsigned span;
    int unsigned in_flight;
    int unsigned step;
    int unsigned behind;
    int unsigned issued_at_write;
    int unsigned slot_ends;
    int unsigned overruns;
    int unsigned waited;
    int first_slot;
    bit low_seen;
    bit high_seen;

    env.fw_hold = 1'b1;
    env.mem.aw_ready_percent = $urandom_range(100, 50);
    env.mem.w_ready_percent = $urandom_range(100, 50);
    env.mem.min_resp_delay = 0;
    env.mem.max_resp_delay = $urandom_range(20, 2);
    bring_up(3);
    ring_log2_now = 3;
    issue_slots = 1'b0;
    ring_check = 1'b1;
    ring_tables = skip_tables(5);
    ring_slots = 0;
    cells = working;
    cells[0] = plain_coreset(0, 16);
    write_coresets(cells);
    commit_coresets(cells, env.seq.hw_slot + 1);
    first_slot = int'(env.seq.hw_slot) + 1;

    // the enable slot's SLOT_END, then two slots at the reset-time base
    wait_ticks_apart(300);
    tick_slot();
    wait_cycles(400);
    fw_consume();
    got.delete();
    got_resp.delete();
    got_index.delete();
    ring_slot();
    ring_slot();
    ring_drain("two slots at the first base");

    // ENABLE set
    ring_refused("ring written with ENABLE set");
    check_indices(0, "after ring writes with ENABLE set");
    ring_slot();
    ring_drain("slot after ring writes with ENABLE set");
    check_indices(0, "after the slot that followed ring writes with ENABLE set");

    // ENABLE clear while the slot's records wait for the write port
    env.mem.stall = 1'b1;
    ring_slot();
    wait_cycles(300);
    ring_enable(1'b0);
    rd(umt_pkg::REG_TABLE_STATUS, status);
    if (!status[TABLE_STATUS_BUSY])
      fail("TABLE_STATUS.busy clear with ENABLE clear and a slot's records waiting for the write port");
    ring_refused("ring written with ENABLE clear while busy");
    rd_expect(umt_pkg::REG_RING_WR_IDX, 32'(answered), '1, "write index after ring writes while busy");
    rd_expect(umt_pkg::REG_RING_RD_IDX, 32'(fw_index), '1, "read index after ring writes while busy");
    env.mem.stall = 1'b0;
    ring_drain("slot written after ENABLE was cleared");
    ring_wait_idle("after the write port was released");
    check_indices(0, "after ring writes while busy");

    // ENABLE clear and idle, sizes outside 1 to 16
    for (int value = 0; value < 32; value++) begin
      if (value >= 1 && value <= 16) continue;
      wr_expect(umt_pkg::REG_RING_SIZE, 32'(value), umt_pkg::AXI_RESP_SLVERR,
                $sformatf("RING_SIZE %0d", value));
    end
    ring_registers(ring_base, ring_log2_now, "after RING_SIZE values outside 1 to 16");
    check_indices(0, "after RING_SIZE values outside 1 to 16");
    $display("ring_config: indices %0d after %0d records, kept by refused writes", answered,
             got.size() + 1);

    // RING_BASE_HI alone moves the ring above 4 GB
    sequence_before = last_seq();
    first = got.size();
    base = {8'h5A, ring_base[31:0]};
    wr_expect(umt_pkg::REG_RING_BASE_HI, 32'h0000_005A, umt_pkg::AXI_RESP_OKAY, "RING_BASE_HI");
    ring_indices_zero("after a RING_BASE_HI write");
    ring_registers(base, ring_log2_now, "after a RING_BASE_HI write");
    ring_apply(base, ring_log2_now);
    ring_enable(1'b1);
    ring_slot();
    ring_drain("slot after the RING_BASE_HI write");
    ring_continues(first, sequence_before, "after the RING_BASE_HI write");

    // RING_BASE_LO then RING_SIZE, a ring of four across a 4 KB boundary
    ring_enable(1'b0);
    ring_wait_idle("before the RING_BASE_LO write");
    sequence_before = last_seq();
    first = got.size();
    base = 40'h5A_0001_0FC0;
    wr_expect(umt_pkg::REG_RING_BASE_LO, 32'h0001_0FDF, umt_pkg::AXI_RESP_OKAY, "RING_BASE_LO");
    ring_indices_zero("after a RING_BASE_LO write");
    wr_expect(umt_pkg::REG_RING_SIZE, 2, umt_pkg::AXI_RESP_OKAY, "RING_SIZE 2");
    ring_indices_zero("after a RING_SIZE write");
    ring_registers(base, 2, "after RING_BASE_LO and RING_SIZE writes");
    ring_apply(base, 2);
    ring_enable(1'b1);
    for (int n = 0; n < 3; n++) begin
      ring_slot();
      ring_drain("slot in the ring of four");
    end
    ring_continues(first, sequence_before, "after the RING_BASE_LO and RING_SIZE writes");
    check_indices(0, "ring of four");

    // RING_SIZE first with its unused bits set, then a base whose ring carries into bit 32
    ring_enable(1'b0);
    ring_wait_idle("before the RING_SIZE write");
    sequence_before = last_seq();
    first = got.size();
    base = 40'hA5_FFFF_FFA0;
    wr(umt_pkg::REG_RING_SIZE, 32'hFFFF_FFE3, resp);
    if (resp !== umt_pkg::AXI_RESP_OKAY) begin
      fail($sformatf("RING_SIZE write of FFFFFFE3 (field value 3) answered %0d", resp));
      wr_expect(umt_pkg::REG_RING_SIZE, 3, umt_pkg::AXI_RESP_OKAY, "RING_SIZE 3");
    end
    ring_indices_zero("after a RING_SIZE write");
    wr_expect(umt_pkg::REG_RING_BASE_LO, 32'hFFFF_FFBF, umt_pkg::AXI_RESP_OKAY, "RING_BASE_LO");
    wr_expect(umt_pkg::REG_RING_BASE_HI, 32'hFFFF_FFA5, umt_pkg::AXI_RESP_OKAY, "RING_BASE_HI");
    ring_indices_zero("after RING_BASE_LO and RING_BASE_HI writes");
    ring_registers(base, 3, "after RING_SIZE, RING_BASE_LO and RING_BASE_HI writes");
    ring_apply(base, 3);
    ring_enable(1'b1);
    for (int n = 0; n < 3; n++) begin
      ring_slot();
      ring_drain("slot in the ring across 4 GB");
    end
    ring_continues(first, sequence_before, "after the ring moved across 4 GB");
    check_indices(0, "ring across 4 GB");

    // fw_consume has checked every address, so the places read show the carry was used
    low_seen = 1'b0;
    high_seen = 1'b0;
    for (int i = first; i < got.size(); i++) begin
      if (got_index[i] % 8 < 3) low_seen = 1'b1;
      else high_seen = 1'b1;
    end
    if (!low_seen || !high_seen)
      fail("ring across 4 GB: records not read on both sides of A6_0000_0000");

    // read index more than one ring size behind the issue index, not ahead of the write index
    span = 2 * ring_records;
    env.mem.aw_ready_percent = 100;
    env.mem.w_ready_percent = 100;
    env.mem.min_resp_delay = RING_HOLD_CYCLES;
    env.mem.max_resp_delay = RING_HOLD_CYCLES;
    ring_slot();
    wait_cycles(300);
    in_flight = (issued + span - answered) % span;
    if (in_flight == 0) begin
      fail("no record in flight with the write responses held");
      return;
    end
    step = $urandom_range((in_flight - 1 < 6) ? in_flight - 1 : 6, 0);
    behind = (issued + 2 * span - ring_records - 1 - step) % span;
    issued_at_write = issued;
    $display("ring_config: write index %0d, issue index %0d, read index written %0d", answered,
             issued, behind);
    env.firmware_axil.write_ok(umt_pkg::REG_RING_RD_IDX, 32'(behind));
    rd_expect(umt_pkg::REG_RING_RD_IDX, 32'(behind), '1, "read index behind the issue index");
    ring_slot();
    waited = 0;
    while (answered != issued_at_write && waited < 2 * RING_HOLD_CYCLES) begin
      @(posedge sif.clk);
      waited++;
    end
    if (answered != issued_at_write) fail("the held write responses did not return");
    wait_cycles(600);
    if (issued != issued_at_write)
      fail($sformatf("%0d records issued with read index %0d, write index %0d, issue index %0d",
                     (issued + span - issued_at_write) % span, behind, answered, issued_at_write));
    rd_expect(umt_pkg::REG_RING_ISSUE_IDX, 32'(issued_at_write), '1,
              "issue index with the read index behind it");
    env.mem.min_resp_delay = 0;
    env.mem.max_resp_delay = 8;
    ring_drain("slot after the read index was valid again");
    check_indices(0, "after the read index was valid again");

    $display("ring_config: %0d slots, %0d records read from four ring configurations",
             ring_slots, got.size());
    check_got(5, 1'b1, first_slot, slot_ends, overruns);
    if (slot_ends != ring_slots || overruns != 0)
      fail($sformatf("%0d slot ends and %0d overruns, expected %0d and 0", slot_ends, overruns,
                     ring_slots));
    check_errors(0, "ring_config");
    ring_check = 1'b0;
  endtask

  // axi4-lite slave timing

  // port monitor state, stamped in cycles of the sequencer's master port
  longint lite_cycle;
  longint lite_first_high;
  bit lite_in_reset;
  bit lite_reset_met_read;
  bit lite_reset_met_write;
  int unsigned lite_errors;

  longint lite_aw_seen = -1;
  longint lite_w_seen = -1;
  longint lite_ar_seen = -1;
  bit lite_aw_idle;
  bit lite_w_idle;
  bit lite_ar_idle;
  bit lite_aw_done;
  bit lite_w_done;
  logic [15:0] lite_aw_address;
  logic [31:0] lite_w_data;
  logic [3:0] lite_w_strobe;

  bit lite_b_expected;
  longint lite_b_due;
  logic [1:0] lite_b_expected_resp;
  bit lite_r_expected;
  longint lite_r_due;
  logic [31:0] lite_r_expected_data;
  logic [1:0] lite_r_expected_resp;

  longint lite_aw_at;
  longint lite_w_at;
  longint lite_ar_at;
  longint lite_b_at;
  longint lite_r_at;
  int unsigned lite_aw_count;
  int unsigned lite_w_count;
  int unsigned lite_ar_count;
  int unsigned lite_b_count;
  int unsigned lite_r_count;
  logic [31:0] lite_r_data;
  logic [1:0] lite_r_resp;
  logic [1:0] lite_b_resp;

  logic [31:0] lite_value[logic [15:0]];
  logic [31:0] lite_mask[logic [15:0]];

  bit lite_soak_running;
  bit lite_second_done;

  function void lite_fail(string text);
    lite_errors++;
    if (lite_errors <= LITE_REPORTED_ERRORS) fail($sformatf("cycle %0d: %s", lite_cycle, text));
  endfunction

  // register values after reset, from the register map
  function void lite_reset_values();
    lite_value.delete();
    lite_mask.delete();
    lite_value[umt_pkg::REG_SCREEN_THRESH] = 32'(UMT_RESET_THRESH);
    lite_mask[umt_pkg::REG_SCREEN_THRESH] = 32'h0000_0FFF;
    lite_value[umt_pkg::REG_SCREEN_QUALITY] = {8'd0, 8'(UMT_RESET_BAL_BAND),
                                               8'(UMT_RESET_ZERO_MAX), 8'(UMT_RESET_MIN_MEAN)};
    lite_mask[umt_pkg::REG_SCREEN_QUALITY] = 32'h00FF_FFFF;
    lite_value[umt_pkg::REG_RING_IRQ_FILL] = 0;
    lite_mask[umt_pkg::REG_RING_IRQ_FILL] = 32'h0001_FFFF;
  endfunction

  function void lite_clear();
    lite_aw_seen = -1;
    lite_w_seen = -1;
    lite_ar_seen = -1;
    lite_aw_done = 1'b0;
    lite_w_done = 1'b0;
    lite_b_expected = 1'b0;
    lite_r_expected = 1'b0;
    lite_b_at = 0;
    lite_r_at = 0;
    lite_reset_values();
  endfunction

  function void lite_read_outcome(logic [15:0] address, output logic [31:0] data,
                                  output logic [1:0] resp);
    resp = umt_pkg::AXI_RESP_OKAY;
    if (address == umt_pkg::REG_ID) data = umt_pkg::ID_VALUE;
    else if (lite_value.exists(address)) data = lite_value[address];
    else begin
      data = 0;
      resp = umt_pkg::AXI_RESP_SLVERR;
    end
  endfunction

  function logic [1:0] lite_write_outcome(logic [15:0] address, logic [31:0] data,
                                          logic [3:0] strobe);
    if (strobe != 4'hF) return umt_pkg::AXI_RESP_SLVERR;
    if (address == umt_pkg::REG_ID) return umt_pkg::AXI_RESP_OKAY;
    if (!lite_value.exists(address)) return umt_pkg::AXI_RESP_SLVERR;
    lite_value[address] = data & lite_mask[address];
    return umt_pkg::AXI_RESP_OKAY;
  endfunction

  // rules of the register map, checked at every clock. AW and W that rise in different
  // cycles are timed only through BVALID, because the map gives no order between them.
  task automatic lite_monitor();
    bit previous_bvalid = 1'b0;
    bit previous_bready = 1'b0;
    bit previous_rvalid = 1'b0;
    bit previous_rready = 1'b0;
    logic [1:0] previous_bresp;
    logic [1:0] previous_rresp;
    logic [31:0] previous_rdata;
    bit write_busy;
    bit read_busy;
    forever begin
      @(posedge sif.clk);
      lite_cycle++;
      if (!sif.rst_n) begin
        if (!lite_in_reset) begin
          lite_reset_met_read = previous_rvalid && !previous_rready;
          lite_reset_met_write = previous_bvalid && !previous_bready;
        end
        if (bus.awready !== 1'b0 || bus.wready !== 1'b0 || bus.bvalid !== 1'b0 ||
            bus.arready !== 1'b0 || bus.rvalid !== 1'b0)
          lite_fail("a ready or valid of the slave is not low in reset");
        lite_in_reset = 1'b1;
        lite_clear();
        previous_bvalid = 1'b0;
        previous_rvalid = 1'b0;
        continue;
      end
      if (lite_in_reset) begin
        lite_in_reset = 1'b0;
        lite_first_high = lite_cycle;
      end

      // valid signals first seen, with the slave's state from the cycles before
      write_busy = lite_b_expected || lite_aw_done || lite_w_done;
      read_busy = lite_r_expected;
      if (bus.awvalid === 1'b1 && lite_aw_seen < 0) begin
        lite_aw_seen = lite_cycle;
        lite_aw_idle = !write_busy;
      end
      if (bus.wvalid === 1'b1 && lite_w_seen < 0) begin
        lite_w_seen = lite_cycle;
        lite_w_idle = !write_busy;
      end
      if (bus.arvalid === 1'b1 && lite_ar_seen < 0) begin
        lite_ar_seen = lite_cycle;
        lite_ar_idle = !read_busy;
      end

      // write response
      if (bus.bvalid === 1'b1) begin
        if (!lite_b_expected || lite_cycle < lite_b_due)
          lite_fail("BVALID with no write response due");
        if (previous_bvalid && !previous_bready && bus.bresp !== previous_bresp)
          lite_fail("BRESP changed while BVALID waited for BREADY");
        if (bus.bready === 1'b1) begin
          if (lite_b_expected && bus.bresp !== lite_b_expected_resp)
            lite_fail($sformatf("BRESP %0d, expected %0d", bus.bresp, lite_b_expected_resp));
          lite_b_expected = 1'b0;
          lite_b_at = lite_cycle;
          lite_b_resp = bus.bresp;
          lite_b_count++;
        end
      end else if (lite_b_expected && lite_cycle >= lite_b_due) begin
        lite_fail((lite_cycle == lite_b_due) ?
                  "BVALID not asserted in the cycle after the AW and W handshakes" :
                  "BVALID dropped before BREADY");
      end

      // read response
      if (bus.rvalid === 1'b1) begin
        if (!lite_r_expected || lite_cycle < lite_r_due) lite_fail("RVALID with no read data due");
        if (previous_rvalid && !previous_rready &&
            (bus.rdata !== previous_rdata || bus.rresp !== previous_rresp))
          lite_fail("RDATA or RRESP changed while RVALID waited for RREADY");
        if (bus.rready === 1'b1) begin
          if (lite_r_expected && (bus.rdata !== lite_r_expected_data ||
                                  bus.rresp !== lite_r_expected_resp))
            lite_fail($sformatf("read returned %08h resp %0d, expected %08h resp %0d", bus.rdata,
                                bus.rresp, lite_r_expected_data, lite_r_expected_resp));
          lite_r_expected = 1'b0;
          lite_r_at = lite_cycle;
          lite_r_data = bus.rdata;
          lite_r_resp = bus.rresp;
          lite_r_count++;
        end
      end else if (lite_r_expected && lite_cycle >= lite_r_due) begin
        lite_fail((lite_cycle == lite_r_due) ?
                  "RVALID not asserted in the second cycle after the AR handshake" :
                  "RVALID dropped before RREADY");
      end

      // read request, which sees the registers before this cycle's write
      if (bus.arvalid === 1'b1 && bus.arready === 1'b1) begin
        if (lite_r_expected) lite_fail("AR accepted while the previous read waits for RREADY");
        if (lite_cycle <= lite_ar_seen)
          lite_fail("AR accepted in the cycle in which ARVALID is first seen");
        else if (lite_ar_idle && lite_cycle != lite_ar_seen + 1)
          lite_fail($sformatf("AR accepted %0d cycles after ARVALID was seen by an idle slave",
                              lite_cycle - lite_ar_seen));
        lite_read_outcome(bus.araddr, lite_r_expected_data, lite_r_expected_resp);
        lite_r_expected = 1'b1;
        lite_r_due = lite_cycle + 2;
        lite_ar_at = lite_cycle;
        lite_ar_count++;
        lite_ar_seen = -1;
      end

      // write request
      if (bus.awvalid === 1'b1 && bus.awready === 1'b1) begin
        if (lite_b_expected || lite_aw_done)
          lite_fail("AW accepted while the previous write is not finished");
        if (lite_aw_seen == lite_w_seen) begin
          if (lite_cycle <= lite_aw_seen)
            lite_fail("AW accepted in the cycle in which AWVALID and WVALID are first seen");
          else if (lite_aw_idle && lite_w_idle && lite_cycle != lite_aw_seen + 1)
            lite_fail($sformatf("AW accepted %0d cycles after AWVALID and WVALID were seen by an idle slave",
                                lite_cycle - lite_aw_seen));
        end
        lite_aw_address = bus.awaddr;
        lite_aw_done = 1'b1;
        lite_aw_at = lite_cycle;
        lite_aw_count++;
      end
      if (bus.wvalid === 1'b1 && bus.wready === 1'b1) begin
        if (lite_b_expected || lite_w_done)
          lite_fail("W accepted while the previous write is not finished");
        if (lite_aw_seen == lite_w_seen) begin
          if (lite_cycle <= lite_w_seen)
            lite_fail("W accepted in the cycle in which AWVALID and WVALID are first seen");
          else if (lite_aw_idle && lite_w_idle && lite_cycle != lite_w_seen + 1)
            lite_fail($sformatf("W accepted %0d cycles after AWVALID and WVALID were seen by an idle slave",
                                lite_cycle - lite_w_seen));
        end
        lite_w_data = bus.wdata;
        lite_w_strobe = bus.wstrb;
        lite_w_done = 1'b1;
        lite_w_at = lite_cycle;
        lite_w_count++;
      end
      if (lite_aw_done && lite_w_done) begin
        lite_b_expected_resp = lite_write_outcome(lite_aw_address, lite_w_data, lite_w_strobe);
        lite_b_expected = 1'b1;
        lite_b_due = lite_cycle + 1;
        lite_aw_done = 1'b0;
        lite_w_done = 1'b0;
        lite_aw_seen = -1;
        lite_w_seen = -1;
      end

      previous_bvalid = bus.bvalid === 1'b1;
      previous_bready = bus.bready === 1'b1;
      previous_bresp = bus.bresp;
      previous_rvalid = bus.rvalid === 1'b1;
      previous_rready = bus.rready === 1'b1;
      previous_rresp = bus.rresp;
      previous_rdata = bus.rdata;
    end
  endtask

  // requests held until taken; the ready signals are left to the caller
  task automatic lite_write(logic [15:0] address, logic [31:0] data, logic [3:0] strobe,
                            int unsigned aw_delay, int unsigned w_delay);
    fork
      begin
        int unsigned waited = 0;
        repeat (aw_delay) @(posedge sif.clk);
        bus.awvalid <= 1'b1;
        bus.awaddr  <= address;
        bus.awprot  <= 3'($urandom);
        do begin
          @(posedge sif.clk);
          waited++;
        end while (bus.awready !== 1'b1 && waited < WAIT_LIMIT);
        bus.awvalid <= 1'b0;
        if (waited >= WAIT_LIMIT) fail($sformatf("AW of a write to %04h never taken", address));
      end
      begin
        int unsigned waited = 0;
        repeat (w_delay) @(posedge sif.clk);
        bus.wvalid <= 1'b1;
        bus.wdata  <= data;
        bus.wstrb  <= strobe;
        do begin
          @(posedge sif.clk);
          waited++;
        end while (bus.wready !== 1'b1 && waited < WAIT_LIMIT);
        bus.wvalid <= 1'b0;
        if (waited >= WAIT_LIMIT) fail($sformatf("W of a write to %04h never taken", address));
      end
    join
  endtask

  task automatic lite_read(logic [15:0] address, int unsigned delay);
    int unsigned waited = 0;
    repeat (delay) @(posedge sif.clk);
    bus.arvalid <= 1'b1;
    bus.araddr  <= address;
    bus.arprot  <= 3'($urandom);
    do begin
      @(posedge sif.clk);
      waited++;
    end while (bus.arready !== 1'b1 && waited < WAIT_LIMIT);
    bus.arvalid <= 1'b0;
    if (waited >= WAIT_LIMIT) fail($sformatf("AR of a read of %04h never taken", address));
  endtask

  task automatic lite_wait_count(bit read, int unsigned count, string what);
    int unsigned waited = 0;
    while ((read ? lite_r_count : lite_b_count) < count && waited < WAIT_LIMIT) begin
      @(posedge sif.clk);
      waited++;
    end
    // the monitor updates its counts at the same clock
    #0;
    if ((read ? lite_r_count : lite_b_count) < count) fail($sformatf("%s: no response", what));
  endtask

  task automatic lite_read_value(input logic [15:0] address, output logic [31:0] data,
                                 input string what);
    int unsigned count = lite_r_count + 1;
    bus.rready <= 1'b1;
    lite_read(address, $urandom_range(2, 0));
    lite_wait_count(1'b1, count, what);
    data = lite_r_data;
  endtask

  // first cycle after a reset: a read and a write at once
  task automatic lite_first_access(string what);
    int unsigned reads = lite_r_count + 1;
    int unsigned writes = lite_b_count + 1;
    logic [31:0] quality = 32'($urandom) & 32'h00FF_FFFF;
    logic [31:0] value;
    bus.bready <= 1'b1;
    bus.rready <= 1'b1;
    fork
      lite_read(umt_pkg::REG_SCREEN_THRESH, 0);
      lite_write(umt_pkg::REG_SCREEN_QUALITY, quality, 4'hF, 0, 0);
    join
    lite_wait_count(1'b1, reads, what);
    lite_wait_count(1'b0, writes, what);
    $display("axil_timing: %s, rst_ni high from cycle %0d, AR taken in %0d, AW in %0d, W in %0d, R in %0d, B in %0d",
             what, lite_first_high, lite_ar_at, lite_aw_at, lite_w_at, lite_r_at, lite_b_at);
    if (lite_ar_at != lite_first_high + 1 || lite_aw_at != lite_first_high + 1 ||
        lite_w_at != lite_first_high + 1)
      fail($sformatf("%s: first access taken in cycles %0d (AR), %0d (AW), %0d (W) after reset, expected the second",
                     what, lite_ar_at - lite_first_high + 1, lite_aw_at - lite_first_high + 1,
                     lite_w_at - lite_first_high + 1));
    if (lite_r_data !== 32'(UMT_RESET_THRESH))
      fail($sformatf("%s: SCREEN_THRESH read %0d in the first cycle, reset value %0d", what,
                     lite_r_data, UMT_RESET_THRESH));
    lite_read_value(umt_pkg::REG_SCREEN_QUALITY, value, what);
    if (value !== quality)
      fail($sformatf("%s: SCREEN_QUALITY reads %08h after the first-cycle write of %08h", what,
                     value, quality));
  endtask

  // BREADY held: a second write and a read are presented, the read goes through
  task automatic lite_held_write(int unsigned hold);
    logic [31:0] first_value = 32'($urandom) & 32'h0000_0FFF;
    logic [31:0] second_value = 32'($urandom) & 32'h0000_0FFF;
    logic [31:0] value;
    int unsigned writes;
    int unsigned write_requests;
    longint first_response;

    bus.bready <= 1'b0;
    lite_write(umt_pkg::REG_SCREEN_THRESH, first_value, 4'hF, 0, 0);
    writes = lite_b_count;
    write_requests = lite_aw_count;
    lite_second_done = 1'b0;
    fork
      begin
        lite_write(umt_pkg::REG_SCREEN_THRESH, second_value, 4'hF, $urandom_range(2, 0),
                   $urandom_range(2, 0));
        lite_second_done = 1'b1;
      end
    join_none
    lite_read_value(umt_pkg::REG_SCREEN_THRESH, value, "read with BREADY held");
    if (value !== first_value)
      fail($sformatf("read with BREADY held returned %0d, the held write wrote %0d", value,
                     first_value));
    wait_cycles(hold);
    #0;
    if (lite_b_count != writes || lite_aw_count != write_requests)
      fail($sformatf("with BREADY held %0d cycles: %0d responses and %0d writes taken", hold,
                     lite_b_count - writes, lite_aw_count - write_requests));
    if (bus.bvalid !== 1'b1) fail("BVALID low while the first write's response was held");
    bus.bready <= 1'b1;
    lite_wait_count(1'b0, writes + 1, "first write's response");
    first_response = lite_b_at;
    wait (lite_second_done);
    lite_wait_count(1'b0, writes + 2, "second write's response");
    $display("axil_timing: BREADY held %0d cycles, read AR %0d R %0d, first B %0d, second AW %0d W %0d B %0d",
             hold, lite_ar_at, lite_r_at, first_response, lite_aw_at, lite_w_at, lite_b_at);
    if (lite_ar_at >= first_response || lite_r_at >= first_response)
      fail("the read did not go through while the write response was held");
    if (lite_aw_at < first_response || lite_w_at < first_response)
      fail("the second write was taken before the first write's response");
    lite_read_value(umt_pkg::REG_SCREEN_THRESH, value, "read after the second write");
    if (value !== second_value)
      fail($sformatf("SCREEN_THRESH reads %0d after the second write of %0d", value, second_value));
  endtask

  // RREADY held: a write goes through, a second read waits for the first R handshake
  task automatic lite_held_read(int unsigned hold);
    logic [31:0] old_value;
    logic [31:0] new_value = 32'($urandom) & 32'h00FF_FFFF;
    logic [31:0] first_data;
    int unsigned reads;
    int unsigned read_requests;
    int unsigned writes;
    longint first_response;

    old_value = lite_value[umt_pkg::REG_SCREEN_QUALITY];
    bus.rready <= 1'b0;
    bus.bready <= 1'b1;
    reads = lite_r_count;
    lite_read(umt_pkg::REG_SCREEN_QUALITY, 0);
    read_requests = lite_ar_count;
    wait_cycles(2 + hold);
    writes = lite_b_count;
    lite_write(umt_pkg::REG_SCREEN_QUALITY, new_value, 4'hF, $urandom_range(2, 0),
               $urandom_range(2, 0));
    lite_wait_count(1'b0, writes + 1, "write with RREADY held");
    lite_second_done = 1'b0;
    fork
      begin
        lite_read(umt_pkg::REG_SCREEN_QUALITY, 0);
        lite_second_done = 1'b1;
      end
    join_none
    wait_cycles(hold);
    #0;
    if (lite_r_count != reads || lite_ar_count != read_requests)
      fail($sformatf("with RREADY held: %0d read responses and %0d reads taken",
                     lite_r_count - reads, lite_ar_count - read_requests));
    if (bus.rvalid !== 1'b1) fail("RVALID low while the first read's data was held");
    bus.rready <= 1'b1;
    lite_wait_count(1'b1, reads + 1, "first read's data");
    first_data = lite_r_data;
    first_response = lite_r_at;
    wait (lite_second_done);
    lite_wait_count(1'b1, reads + 2, "second read's data");
    $display("axil_timing: RREADY held, write AW %0d B %0d, first R %0d, second AR %0d R %0d",
             lite_aw_at, lite_b_at, first_response, lite_ar_at, lite_r_at);
    if (first_data !== old_value)
      fail($sformatf("held read returned %08h, expected %08h", first_data, old_value));
    if (lite_r_data !== new_value)
      fail($sformatf("second read returned %08h, expected %08h", lite_r_data, new_value));
    if (lite_b_at >= first_response) fail("the write did not go through while RREADY was held");
    if (lite_ar_at < first_response) fail("the second read was taken before the first R handshake");
  endtask

  // reset while RVALID and BVALID wait for their ready signals
  task automatic lite_reset_held();
    bus.rready <= 1'b0;
    bus.bready <= 1'b0;
    fork
      lite_write(umt_pkg::REG_SCREEN_THRESH, 32'($urandom_range(4095, 49)), 4'hF, 0, 0);
      lite_read(umt_pkg::REG_SCREEN_QUALITY, 0);
    join
    wait_cycles($urandom_range(6, 3));
    if (bus.rvalid !== 1'b1 || bus.bvalid !== 1'b1)
      fail("RVALID or BVALID not waiting before the reset");
    env.reset($urandom_range(12, 2));
    if (!lite_reset_met_read || !lite_reset_met_write)
      fail("the reset did not meet RVALID and BVALID waiting for their ready signals");
    lite_first_access("access after a reset that met a held read");
  endtask

  // random ready signals for the soak
  task automatic lite_ready_noise();
    while (lite_soak_running) begin
      bus.bready <= ($urandom_range(99, 0) < 60);
      bus.rready <= ($urandom_range(99, 0) < 60);
      @(posedge sif.clk);
    end
  endtask

  function logic [15:0] lite_pick_address();
    case ($urandom_range(9, 0))
      0, 1, 2: return umt_pkg::REG_SCREEN_THRESH;
      3, 4: return umt_pkg::REG_SCREEN_QUALITY;
      5, 6: return umt_pkg::REG_RING_IRQ_FILL;
      7, 8: return umt_pkg::REG_ID;
      default: return LITE_UNMAPPED;
    endcase
  endfunction

  // reads and writes at once, to every kind of address
  task automatic lite_soak();
    int unsigned waited = 0;
    lite_soak_running = 1'b1;
    fork
      lite_ready_noise();
    join_none
    fork
      for (int n = 0; n < int'(LITE_SOAK_ACCESSES); n++) begin
        int unsigned aw_delay = $urandom_range(3, 0);
        int unsigned w_delay = ($urandom_range(3, 0) == 0) ? $urandom_range(3, 0) : aw_delay;
        logic [15:0] address = lite_pick_address();
        logic [3:0] strobe = 4'hF;
        // a partial write to a read-only register meets two rules of the map, so it is left out
        if (address != umt_pkg::REG_ID && $urandom_range(9, 0) == 0) strobe = 4'($urandom_range(14, 0));
        lite_write(address, $urandom, strobe, aw_delay, w_delay);
      end
      for (int n = 0; n < int'(LITE_SOAK_ACCESSES); n++)
        lite_read(lite_pick_address(), $urandom_range(3, 0));
    join
    while ((lite_b_expected || lite_r_expected) && waited < WAIT_LIMIT) begin
      @(posedge sif.clk);
      waited++;
    end
    lite_soak_running = 1'b0;
    @(posedge sif.clk);
    bus.bready <= 1'b0;
    bus.rready <= 1'b0;
    $display("axil_timing: soak of %0d writes and %0d reads done at cycle %0d", lite_b_count,
             lite_r_count, lite_cycle);
  endtask

  task automatic axil_timing();
    env.fw_hold = 1'b1;
    fork
      lite_monitor();
    join_none
    env.reset($urandom_range(30, 2));
    lite_first_access("first access after reset");
    for (int n = 0; n < 4; n++) begin
      lite_held_write($urandom_range(24, 2));
      lite_held_read($urandom_range(24, 2));
    end
    lite_reset_held();
    lite_soak();
    lite_reset_held();
    $display("axil_timing: %0d AR, %0d AW, %0d W, %0d R and %0d B handshakes, %0d rule violations",
             lite_ar_count, lite_aw_count, lite_w_count, lite_r_count, lite_b_count, lite_errors);
  endtask
endclass

`endif
