`ifndef UMT_GAP_TESTS_SVH
`define UMT_GAP_TESTS_SVH

class umt_gap_tests extends umt_edge_tests;
  localparam int unsigned ACCESS_LEAD = 12;
  localparam int unsigned READY_SLOTS = 6;
  localparam int unsigned READY_SLOT_BEATS = 13000;
  localparam int unsigned DUPLICATE_ROUNDS = 3;
  localparam int unsigned DUPLICATE_SLOT_CYCLES = 20000;
  localparam real DUPLICATE_ESN0 = 14.0;
  localparam int unsigned SATURATION_TICKS = 300;
  localparam int unsigned OVERRUN_FIELD_MAX = 255;
  localparam logic [31:0] OVERLAP_BIT = 32'(1) << umt_pkg::ERR_CELL_OVERLAP;
  localparam logic [31:0] DEADLINE_BIT = 32'(1) << umt_pkg::ERR_ENUM_DEADLINE;

  // stamps taken by one process, so offsets between them are exact
  longint unsigned stamp_cycle;
  longint unsigned stamp_tick;
  longint unsigned stamp_aw;
  longint unsigned stamp_w;
  longint unsigned stamp_ar;
  longint unsigned stamp_resp;
  int unsigned stamp_resps;

  // valid delay minus handshake offset, learned from each access
  int access_shift = 1;

  function new(umt_env environment);
    super.new(environment);
  endfunction

  task automatic run(input string name, output bit known, output bit test_failed,
                     output string test_reason);
    super.run("", known, test_failed, test_reason);
    known = 1'b1;
    failed = 1'b0;
    reason = "";
    fork
      stamp_monitor();
    join_none
    case (name)
      "stream_ready": stream_ready();
      "clear_meets_event": clear_meets_event();
      "rnti_duplicates": rnti_duplicates();
      "overrun_saturation": overrun_saturation();
      default: known = 1'b0;
    endcase
    if (known && !failed && ring_errors != 0) fail(ring_first_error);
    test_failed = failed;
    test_reason = reason;
  endtask

  local task automatic stamp_monitor();
    forever begin
      @(posedge sif.clk);
      stamp_cycle++;
      if (!sif.rst_n) continue;
      if (sif.slot_tick) stamp_tick = stamp_cycle;
      if (bus.awvalid && bus.awready) stamp_aw = stamp_cycle;
      if (bus.wvalid && bus.wready) stamp_w = stamp_cycle;
      if (bus.arvalid && bus.arready) stamp_ar = stamp_cycle;
      if (wr_bus.bvalid && wr_bus.bready) begin
        stamp_resp = stamp_cycle;
        stamp_resps++;
      end
    end
  endtask

  // stream port ready

  umt_slot_txn ready_plan[READY_SLOTS];
  umt_slot_txn ready_txn;
  umt_beat_t ready_beats[$];
  int unsigned ready_started;
  int unsigned ready_table;
  int unsigned ready_index;
  int unsigned ready_round;
  int unsigned ready_rounds;
  int unsigned ready_cell;
  int unsigned ready_beat;
  bit ready_tick_due;
  bit ready_done;
  longint unsigned ready_offered;
  longint unsigned ready_accepted;
  int unsigned ready_ticks_with_beat;

  // cell 0 alternates between one symbol of 16 CCEs and two interleaved symbols of 24, so
  // the set changes at every tick. Cell 1 stays at global CCE 32.
  function umt_pkg::coreset_t ready_shape(int unsigned slot_index);
    umt_pkg::coreset_t cs = plain_coreset(0, 16);
    if (slot_index % 2 == 1) begin
      cs.num_cce = 24;
      cs.duration = 2'd2;
      cs.interleaved = 1'b1;
      cs.bundle_size = 3'd2;
      cs.il_size = 3'd2;
      cs.shift_index = 9'($urandom_range(274, 0));
    end
    return cs;
  endfunction

  // 38 short decodes on both cells, so the engines read the decode bank all through the
  // next slot's stream
  function umt_slot_txn ready_slot(int unsigned slot_index);
    umt_slot_txn txn = new();
    int unsigned next = 0;
    byte values[$];
    txn.name = $sformatf("stream_ready_%0d", slot_index);
    txn.coreset[0] = ready_shape(slot_index);
    txn.coreset[1] = plain_coreset(2, 16);
    for (int r = 0; r < 4; r++) txn.pool[r] = '{valid: 1'b1, value: 16'($urandom_range(16'hFFEF, 1))};
    txn.rnti_set[0] = 16'h000F;

    txn.desc[0] = '{valid: 1'b1, two_sizes: 1'b0, cell_id: 0, rnti_set: 0, dci_size0: 12,
                    dci_size1: 0, cinit: 31'($urandom_range(1007, 0)), cand_first: 0,
                    cand_count: 8, pbch: 1'b0, v_mask: 0};
    for (int i = 0; i < 8; i++) txn.cand[next++] = '{first_cce: 8'(i), al: umt_pkg::AL1};
    txn.desc[1] = '{valid: 1'b1, two_sizes: 1'b1, cell_id: 1, rnti_set: 0, dci_size0: 20,
                    dci_size1: 33, cinit: 31'($urandom_range(1007, 0)), cand_first: 8'(next),
                    cand_count: 4, pbch: 1'b0, v_mask: 0};
    for (int i = 0; i < 4; i++) txn.cand[next++] = '{first_cce: 8'(2 * i), al: umt_pkg::AL2};
    txn.desc[2] = '{valid: 1'b1, two_sizes: 1'b0, cell_id: 0, rnti_set: 0, dci_size0: 40,
                    dci_size1: 0, cinit: 31'($urandom_range(1007, 0)), cand_first: 8'(next),
                    cand_count: 2, pbch: 1'b0, v_mask: 0};
    txn.cand[next++] = '{first_cce: 8'd0, al: umt_pkg::AL16};
    txn.cand[next++] = '{first_cce: 8'd8, al: umt_pkg::AL8};
    txn.desc[3] = '{valid: 1'b1, two_sizes: 1'b0, cell_id: 1, rnti_set: 0, dci_size0: 30,
                    dci_size1: 0, cinit: 31'($urandom_range(1007, 0)), cand_first: 8'(next),
                    cand_count: 4, pbch: 1'b0, v_mask: 0};
    for (int i = 0; i < 4; i++) txn.cand[next++] = '{first_cce: 8'(4 * i), al: umt_pkg::AL4};
    txn.desc[4] = '{valid: 1'b1, two_sizes: 1'b0, cell_id: 1, rnti_set: 0, dci_size0: 12,
                    dci_size1: 0, cinit: 31'($urandom_range(1007, 0)), cand_first: 8'(next),
                    cand_count: 8, pbch: 1'b0, v_mask: 0};
    for (int i = 0; i < 8; i++) txn.cand[next++] = '{first_cce: 8'(8 + i), al: umt_pkg::AL1};
    txn.desc[5] = '{valid: 1'b1, two_sizes: 1'b1, cell_id: 0, rnti_set: 0, dci_size0: 20,
                    dci_size1: 33, cinit: 31'($urandom_range(1007, 0)), cand_first: 8'(next),
                    cand_count: 4, pbch: 1'b0, v_mask: 0};
    for (int i = 0; i < 4; i++) txn.cand[next++] = '{first_cce: 8'(8 + 2 * i), al: umt_pkg::AL2};

    for (int c = 0; c < 2; c++) begin
      values.delete();
      noise(values, int'(txn.coreset[c].num_cce));
      txn.set_cell_llrs(c, values);
    end
    return txn;
  endfunction

  // one beat every cycle, with slot_tick_i when a tick is due
  task automatic ready_send(umt_beat_t data, logic [3:0] user, bit last);
    bit tick_now = ready_tick_due;
    ready_tick_due = 1'b0;
    stream.tvalid <= 1'b1;
    stream.tdata  <= data;
    stream.tuser  <= user;
    stream.tlast  <= last;
    if (tick_now) sif.slot_tick <= 1'b1;
    forever begin
      @(posedge sif.clk);
      ready_offered++;
      if (tick_now) begin
        sif.slot_tick <= 1'b0;
        if (stream.tready) ready_ticks_with_beat++;
        ready_ticked();
        tick_now = 1'b0;
      end
      if (stream.tready) break;
    end
    ready_accepted++;
  endtask

  // the new filling slot takes the next plan's LLRs
  function void ready_ticked();
    count_tick();
    ready_started++;
    if (ready_started < READY_SLOTS) begin
      umt_slot_txn next = ready_plan[ready_started];
      if (umt_slot_seq::coresets_differ(filling, next))
        fail($sformatf("stream_ready: slot %0d started with other CORESET settings than planned",
                       filling.slot));
      for (int c = 0; c < 2; c++) filling.set_cell_llrs(c, next.stream_llr[c]);
    end
  endfunction

  task automatic ready_tick_alone();
    stream.tvalid <= 1'b0;
    sif.slot_tick <= 1'b1;
    @(posedge sif.clk);
    sif.slot_tick <= 1'b0;
    ready_ticked();
  endtask

  // blocks back to back, with the last beat of a slot in the cycle before its tick. The first
  // beat of an even slot comes with slot_tick_i and that of an odd slot one cycle later.
  task automatic ready_stream();
    for (ready_index = 0; ready_index < READY_SLOTS; ready_index++) begin
      int unsigned round_beats = 0;
      ready_txn = ready_plan[ready_index];
      for (int c = 0; c < 2; c++) round_beats += (ready_txn.stream_llr[c].size() + 15) / 16;
      ready_rounds = READY_SLOT_BEATS / round_beats;
      if (ready_index != 0 && ready_index % 2 == 1) ready_tick_alone();
      else if (ready_index != 0) ready_tick_due = 1'b1;
      for (ready_round = 0; ready_round < ready_rounds; ready_round++) begin
        for (ready_cell = 0; ready_cell < 2; ready_cell++) begin
          umt_axis_driver::pack(ready_txn.stream_llr[ready_cell], ready_beats);
          for (ready_beat = 0; ready_beat < ready_beats.size(); ready_beat++) begin
            logic [3:0] user = (ready_beat == 0) ? {3'(ready_cell), 1'b1} : {3'($urandom), 1'b0};
            ready_send(ready_beats[ready_beat], user, ready_beat == ready_beats.size() - 1);
          end
        end
      end
    end
    stream.tvalid <= 1'b0;
    stream.tlast  <= 1'b0;
    ready_tick_alone();
    ready_done = 1'b1;
  endtask

  task automatic stream_ready();
    for (int s = 0; s < READY_SLOTS; s++) ready_plan[s] = ready_slot(s);
    env.mem.aw_ready_percent = $urandom_range(100, 40);
    env.mem.w_ready_percent = $urandom_range(100, 40);
    env.mem.min_resp_delay = 0;
    env.mem.max_resp_delay = $urandom_range(20, 0);
    env.fw_min_delay = 20;
    env.fw_max_delay = $urandom_range(400, 40);
    env.fw_max_batch = $urandom_range(16, 1);
    env.fw_hold = 1'b0;
    bring_up(6);
    issue_slots = 1'b1;
    ring_check = 1'b1;
    write_coresets(ready_plan[0].coreset);
    commit_coresets(ready_plan[0].coreset, env.seq.hw_slot + 1);
    wait_ticks_apart(300);
    tick_slot();
    for (int c = 0; c < 2; c++) filling.set_cell_llrs(c, ready_plan[0].stream_llr[c]);

    ready_started = 0;
    ready_done = 1'b0;
    ready_tick_due = 1'b0;
    ready_offered = 0;
    ready_accepted = 0;
    ready_ticks_with_beat = 0;
    fork
      ready_stream();
    join_none

    // tables of each slot while it fills, and the next slot's CORESET set for its tick
    for (ready_table = 0; ready_table < READY_SLOTS; ready_table++) begin
      wait (ready_started == ready_table);
      late_tables(ready_plan[ready_table]);
      if (ready_table + 1 < READY_SLOTS) begin
        write_coresets(ready_plan[ready_table+1].coreset);
        commit_coresets(ready_plan[ready_table+1].coreset, env.seq.hw_slot + 1);
      end
    end
    wait (ready_done);
    settle();
    expect_error(-1, "stream_ready");
    $display("stream_ready: %0d beats accepted in %0d cycles with tvalid high, %0d ticks with a beat accepted in their cycle",
             ready_accepted, ready_offered, ready_ticks_with_beat);
    if (ready_accepted != ready_offered)
      fail($sformatf("stream_ready: %0d cycles with tvalid high and tready low",
                     ready_offered - ready_accepted));
    ring_check = 1'b0;
  endtask

  // a register write or read timed against a tick

  // slot_tick_i rises ACCESS_LEAD cycles from now, and one access is aimed to have its
  // handshake aim cycles after the cycle in which slot_tick_i is high; reached is the offset
  // that the stamps show
  task automatic tick_access(input bit do_write, input logic [15:0] address,
                             input logic [31:0] data, input int aim, output int reached,
                             output logic [31:0] value);
    int delay = aim + int'(ACCESS_LEAD) - access_shift;
    logic [1:0] w_resp;
    logic [1:0] r_resp;
    longint unsigned handshake;
    if (delay < 0) delay = 0;
    fork
      begin
        repeat (ACCESS_LEAD) @(posedge sif.clk);
        sif.slot_tick <= 1'b1;
        @(posedge sif.clk);
        sif.slot_tick <= 1'b0;
        count_tick();
      end
      raw_access(do_write, address, data, 4'hF, delay, delay, !do_write, address, delay, w_resp,
                 value, r_resp);
    join
    handshake = do_write ? ((stamp_aw > stamp_w) ? stamp_aw : stamp_w) : stamp_ar;
    reached = int'(longint'(handshake) - longint'(stamp_tick));
    access_shift += reached - aim;
    if ((do_write ? w_resp : r_resp) !== umt_pkg::AXI_RESP_OKAY)
      fail($sformatf("access to %04h at tick offset %0d answered %0d", address, reached,
                     do_write ? w_resp : r_resp));
  endtask

  task automatic event_idle(int unsigned cycles);
    wait_ticks_apart(cycles);
    fw_consume();
  endtask

  // ERR_STATUS against CELL_OVERLAP, raised in t + 2 of every tick into an overlapping set
  task automatic clear_overlap();
    umt_pkg::coreset_t cells[umt_pkg::NUM_CELLS];
    int reached;
    logic [31:0] value;
    logic [31:0] status;
    logic [31:0] first;
    logic [31:0] earlier_first;
    bit pre;
    bit expect_set;
    bit read_hit[int];
    bit clear_hit[int];
    bit set_hit[int];

    bring_up(8);
    issue_slots = 1'b0;
    ring_check = 1'b1;
    foreach (cells[c]) cells[c] = plain_coreset(0, 16);
    write_coresets(cells);
    commit_coresets(cells, env.seq.hw_slot + 1);
    wait_ticks_apart(300);
    tick_slot();

    // a read accepted in the raising cycle still returns the old value
    for (int aim = 0; aim <= 5; aim++) begin
      event_idle(300);
      wr_expect(umt_pkg::REG_ERR_STATUS, ERR_ALL, 0, "ERR_STATUS clear");
      tick_access(1'b0, umt_pkg::REG_ERR_STATUS, 0, aim, reached, value);
      read_hit[reached] = 1'b1;
      $display("clear_meets_event: CELL_OVERLAP, ERR_STATUS read at tick offset %0d: %03h", reached, value);
      if (value[umt_pkg::ERR_CELL_OVERLAP] != (reached >= 3))
        fail($sformatf("CELL_OVERLAP: ERR_STATUS read at tick offset %0d gave %03h, the error is raised in t+2",
                       reached, value));
    end
    if (!read_hit.exists(2) || !read_hit.exists(3)) fail("CELL_OVERLAP: reads at t+2 and t+3 not reached");

    // the write swept over the raising cycle, from a clear register and then with the bit
    // left set by the point before
    for (int pass = 0; pass < 2; pass++) begin
      for (int aim = -2; aim <= 5; aim++) begin
        event_idle(300);
        if (pass == 0) wr_expect(umt_pkg::REG_ERR_STATUS, ERR_ALL, 0, "ERR_STATUS clear");
        rd(umt_pkg::REG_ERR_STATUS, status);
        rd(umt_pkg::REG_ERR_FIRST, earlier_first);
        pre = status[umt_pkg::ERR_CELL_OVERLAP];
        tick_access(1'b1, umt_pkg::REG_ERR_STATUS, ERR_ALL, aim, reached, value);
        wait_cycles(8);
        rd(umt_pkg::REG_ERR_STATUS, status);
        rd(umt_pkg::REG_ERR_FIRST, first);
        expect_set = reached <= 2;
        if (pre) set_hit[reached] = 1'b1;
        else clear_hit[reached] = 1'b1;
        $display("clear_meets_event: CELL_OVERLAP, bit %0s, ERR_STATUS cleared at tick offset %0d: ERR_STATUS %03h, ERR_FIRST %08h",
                 pre ? "set" : "clear", reached, status, first);
        if (status[UMT_NUM_ERR-1:0] != UMT_NUM_ERR'(expect_set ? OVERLAP_BIT : 0))
          fail($sformatf("CELL_OVERLAP: ERR_STATUS cleared at tick offset %0d with the bit %0s reads %03h, expected %03h",
                         reached, pre ? "set" : "clear", status, expect_set ? OVERLAP_BIT : 0));
        else if (expect_set && (!first[8] || first[3:0] != 4'(umt_pkg::ERR_CELL_OVERLAP)))
          fail($sformatf("CELL_OVERLAP: ERR_STATUS cleared at tick offset %0d: ERR_FIRST %08h", reached, first));
        else if (expect_set && first[31:16] != 16'(env.seq.hw_slot) &&
                 !(pre && reached == 2 && first[31:16] == earlier_first[31:16]))
          fail($sformatf("CELL_OVERLAP: ERR_STATUS cleared at tick offset %0d: ERR_FIRST slot %0d, expected %0d",
                         reached, first[31:16], env.seq.hw_slot));
        else if (!expect_set && first[8])
          fail($sformatf("CELL_OVERLAP: ERR_FIRST %08h valid after ERR_STATUS was cleared at tick offset %0d",
                         first, reached));
      end
    end
    for (int offset = 1; offset <= 3; offset++)
      if (!clear_hit.exists(offset))
        fail($sformatf("CELL_OVERLAP: no clear at tick offset %0d with the bit clear", offset));
    if (!set_hit.exists(2)) fail("CELL_OVERLAP: no clear at t+2 with the bit set");
    wr_expect(umt_pkg::REG_ERR_STATUS, ERR_ALL, 0, "ERR_STATUS clear");
  endtask

  // ENUM_DEADLINE, raised in t + 1 of a deadline inside the walk, and ABORT_COUNT, which
  // counts the ABORT records that the deadline queues
  umt_slot_txn deadline_plan;
  byte deadline_llrs[$];

  task automatic deadline_point(input bit do_write, input logic [15:0] address,
                                input logic [31:0] data, input int aim, output int reached,
                                output logic [31:0] value, output int unsigned aborts,
                                output int unsigned victim);
    event_idle(300);
    got.delete();
    got_resp.delete();
    got_index.delete();
    late_tables(deadline_plan, 1'b0);
    env.axis.send_block(0, deadline_llrs);
    wait_ticks_apart(300);
    victim = filling.slot;
    tick_slot();
    tick_access(do_write, address, data, aim, reached, value);
    wait_cycles(400);
    fw_consume();
    aborts = 0;
    foreach (got[i]) begin
      umt_pkg::rec_hdr_t hdr = header(got[i]);
      umt_pkg::rec_slot_end_t slot_end = umt_pkg::rec_slot_end_t'(got[i]);
      if (int'(hdr.slot) != victim) continue;
      if (hdr.rec_type == umt_pkg::REC_ABORT) aborts++;
      if (hdr.rec_type == umt_pkg::REC_SLOT_END && !slot_end.flags[UMT_SE_ENUM_DEADLINE])
        fail($sformatf("deadline %0d cycles into the slot: %s", ACCESS_LEAD + 1,
                       umt_scoreboard::describe(got[i])));
    end
  endtask

  task automatic clear_deadline();
    umt_pkg::coreset_t cells[umt_pkg::NUM_CELLS];
    int reached;
    logic [31:0] value;
    logic [31:0] status;
    logic [31:0] first;
    logic [31:0] earlier_first;
    int unsigned aborts;
    int unsigned victim;
    int unsigned total = 0;
    int unsigned full_run = 0;
    int count_at[int];
    int rise = -1;
    int top = -1;
    bit pre;
    bit expect_set;
    bit read_hit[int];
    bit clear_hit[int];
    bit set_hit[int];
    int unsigned met = 0;

    deadline_plan = skip_tables(16);
    deadline_llrs.delete();
    noise(deadline_llrs, 16);
    foreach (cells[c]) cells[c] = '0;
    cells[0] = plain_coreset(0, 16);
    bring_up(8);
    issue_slots = 1'b0;
    ring_check = 1'b1;
    write_coresets(cells);
    commit_coresets(cells, env.seq.hw_slot + 1);
    wait_ticks_apart(300);
    tick_slot();

    // reads
    for (int aim = 0; aim <= 3; aim++) begin
      wr_expect(umt_pkg::REG_ERR_STATUS, ERR_ALL, 0, "ERR_STATUS clear");
      deadline_point(1'b0, umt_pkg::REG_ERR_STATUS, 0, aim, reached, value, aborts, victim);
      read_hit[reached] = 1'b1;
      $display("clear_meets_event: ENUM_DEADLINE, ERR_STATUS read at tick offset %0d: %03h, %0d ABORT records",
               reached, value, aborts);
      if (value[umt_pkg::ERR_ENUM_DEADLINE] != (reached >= 2))
        fail($sformatf("ENUM_DEADLINE: ERR_STATUS read at tick offset %0d gave %03h, the error is raised in t+1",
                       reached, value));
      if (aborts == 0) fail("ENUM_DEADLINE: the deadline queued no ABORT record");
      total = aborts;
    end
    if (!read_hit.exists(1) || !read_hit.exists(2)) fail("ENUM_DEADLINE: reads at t+1 and t+2 not reached");

    // ERR_STATUS writes
    for (int pass = 0; pass < 2; pass++) begin
      for (int aim = -2; aim <= 3; aim++) begin
        if (pass == 0) wr_expect(umt_pkg::REG_ERR_STATUS, ERR_ALL, 0, "ERR_STATUS clear");
        rd(umt_pkg::REG_ERR_STATUS, status);
        rd(umt_pkg::REG_ERR_FIRST, earlier_first);
        pre = status[umt_pkg::ERR_ENUM_DEADLINE];
        deadline_point(1'b1, umt_pkg::REG_ERR_STATUS, ERR_ALL, aim, reached, value, aborts, victim);
        rd(umt_pkg::REG_ERR_STATUS, status);
        rd(umt_pkg::REG_ERR_FIRST, first);
        expect_set = reached <= 1;
        if (pre) set_hit[reached] = 1'b1;
        else clear_hit[reached] = 1'b1;
        $display("clear_meets_event: ENUM_DEADLINE, bit %0s, ERR_STATUS cleared at tick offset %0d: ERR_STATUS %03h, ERR_FIRST %08h",
                 pre ? "set" : "clear", reached, status, first);
        if (status[UMT_NUM_ERR-1:0] != UMT_NUM_ERR'(expect_set ? DEADLINE_BIT : 0))
          fail($sformatf("ENUM_DEADLINE: ERR_STATUS cleared at tick offset %0d with the bit %0s reads %03h, expected %03h",
                         reached, pre ? "set" : "clear", status, expect_set ? DEADLINE_BIT : 0));
        else if (expect_set && (!first[8] || first[3:0] != 4'(umt_pkg::ERR_ENUM_DEADLINE)))
          fail($sformatf("ENUM_DEADLINE: ERR_STATUS cleared at tick offset %0d: ERR_FIRST %08h", reached, first));
        else if (expect_set && first[31:16] != 16'(victim + 1) &&
                 !(pre && reached == 1 && first[31:16] == earlier_first[31:16]))
          fail($sformatf("ENUM_DEADLINE: ERR_STATUS cleared at tick offset %0d: ERR_FIRST slot %0d, expected %0d",
                         reached, first[31:16], victim + 1));
        else if (!expect_set && first[8])
          fail($sformatf("ENUM_DEADLINE: ERR_FIRST %08h valid after ERR_STATUS was cleared at tick offset %0d",
                         first, reached));
        if (aborts != total)
          fail($sformatf("ENUM_DEADLINE: %0d ABORT records, %0d at the first point", aborts, total));
      end
    end
    for (int offset = 0; offset <= 2; offset++)
      if (!clear_hit.exists(offset))
        fail($sformatf("ENUM_DEADLINE: no clear at tick offset %0d with the bit clear", offset));
    if (!set_hit.exists(1)) fail("ENUM_DEADLINE: no clear at t+1 with the bit set");

    // ABORT_COUNT read at every offset until it holds every ABORT record of the slot
    for (int aim = 0; aim <= 64 && full_run < 3; aim++) begin
      wr_expect(umt_pkg::REG_ABORT_COUNT, 0, 0, "ABORT_COUNT clear");
      deadline_point(1'b0, umt_pkg::REG_ABORT_COUNT, 0, aim, reached, value, aborts, victim);
      count_at[reached] = int'(value);
      if (aborts != total)
        fail($sformatf("ABORT_COUNT: %0d ABORT records, %0d at the first point", aborts, total));
      if (value == total) full_run++;
      else full_run = 0;
      if (value != 0 && rise < 0) rise = reached;
      if (value == total && top < 0) top = reached;
    end
    for (int offset = 0; offset <= 64; offset++)
      if (count_at.exists(offset))
        $display("clear_meets_event: ABORT_COUNT read at tick offset %0d: %0d of %0d", offset,
                 count_at[offset], total);
    if (rise < 0 || top < 0) begin
      fail($sformatf("ABORT_COUNT never reached the %0d ABORT records of the slot", total));
      return;
    end
    for (int offset = rise; offset <= top; offset++)
      if (!count_at.exists(offset)) fail($sformatf("ABORT_COUNT: no read at tick offset %0d", offset));
    if (count_at.exists(1) && count_at[1] != 0)
      fail($sformatf("ABORT_COUNT read at t+1 gave %0d before the deadline could queue a record", count_at[1]));

    // a write that meets a record queued in its cycle leaves that record counted
    for (int aim = rise - 2; aim <= top + 1; aim++) begin
      int expected;
      deadline_point(1'b1, umt_pkg::REG_ABORT_COUNT, $urandom, aim, reached, value, aborts, victim);
      rd(umt_pkg::REG_ABORT_COUNT, value);
      if (!count_at.exists(reached) && reached >= rise) continue;
      expected = int'(total) - (count_at.exists(reached) ? count_at[reached] : 0);
      if (count_at.exists(reached + 1) && count_at[reached+1] > (count_at.exists(reached) ? count_at[reached] : 0))
        met++;
      $display("clear_meets_event: ABORT_COUNT cleared at tick offset %0d: %0d, expected %0d", reached, value,
               expected);
      if (int'(value) != expected)
        fail($sformatf("ABORT_COUNT cleared at tick offset %0d reads %0d, expected %0d of %0d ABORT records",
                       reached, value, expected, total));
    end
    if (met == 0) fail("ABORT_COUNT: no clear met a cycle in which a record was queued");
    wr_expect(umt_pkg::REG_ERR_STATUS, ERR_ALL, 0, "ERR_STATUS clear");
  endtask

  // OVERRUN_COUNT against the overrun of a tick while the write port is stalled
  task automatic clear_overrun();
    int reached;
    logic [31:0] value;
    int unsigned ticks = 0;
    int unsigned slot_ends;
    int unsigned overruns;
    int first;
    int count_at[int];
    int edge_offset = -100;
    bit counted = 1'b0;
    bit met[int];

    bring_up(1);
    issue_slots = 1'b0;
    ring_check = 1'b1;
    got.delete();
    got_resp.delete();
    got_index.delete();
    first = int'(env.seq.hw_slot);
    env.mem.stall = 1'b1;
    value = 0;
    while (value == 0 && ticks < 40) begin
      wait_ticks_apart(300);
      tick_slot();
      ticks++;
      wait_cycles(100);
      rd(umt_pkg::REG_OVERRUN_COUNT, value);
    end
    if (value == 0) begin
      fail($sformatf("OVERRUN_COUNT still 0 after %0d ticks with the port stalled", ticks));
      env.mem.stall = 1'b0;
      return;
    end

    // from here every tick is an overrun; reads find its cycle
    for (int aim = -1; aim <= 5; aim++) begin
      wait_ticks_apart(300);
      wr_expect(umt_pkg::REG_OVERRUN_COUNT, 0, 0, "OVERRUN_COUNT clear");
      tick_access(1'b0, umt_pkg::REG_OVERRUN_COUNT, 0, aim, reached, value);
      ticks++;
      count_at[reached] = int'(value);
      $display("clear_meets_event: OVERRUN_COUNT read at tick offset %0d: %0d", reached, value);
    end
    // an associative array walks its int keys as unsigned, so the offsets are walked in order
    for (int offset = -8; offset <= 40; offset++) begin
      if (!count_at.exists(offset)) continue;
      if (count_at[offset] > 1 || (count_at[offset] == 0 && counted))
        fail($sformatf("OVERRUN_COUNT reads do not step once from 0 to 1: %0d at tick offset %0d",
                       count_at[offset], offset));
      if (count_at[offset] == 0) edge_offset = offset;
      else counted = 1'b1;
    end
    if (edge_offset < -1 || !count_at.exists(edge_offset + 1) || count_at[edge_offset+1] != 1) begin
      fail("OVERRUN_COUNT reads did not find the cycle of the overrun");
      env.mem.stall = 1'b0;
      return;
    end
    $display("clear_meets_event: the overrun is counted at tick offset %0d", edge_offset);

    // any write clears, and a write in the counting cycle leaves the count at 1
    for (int pass = 0; pass < 2; pass++) begin
      for (int aim = edge_offset - 2; aim <= edge_offset + 2; aim++) begin
        logic [31:0] held;
        wait_ticks_apart(300);
        if (pass == 0) wr_expect(umt_pkg::REG_OVERRUN_COUNT, 0, 0, "OVERRUN_COUNT clear");
        rd(umt_pkg::REG_OVERRUN_COUNT, held);
        tick_access(1'b1, umt_pkg::REG_OVERRUN_COUNT, $urandom, aim, reached, value);
        ticks++;
        wait_cycles(20);
        rd(umt_pkg::REG_OVERRUN_COUNT, value);
        $display("clear_meets_event: OVERRUN_COUNT %0d, cleared at tick offset %0d: %0d", held, reached, value);
        if (value != ((reached <= edge_offset) ? 1 : 0))
          fail($sformatf("OVERRUN_COUNT of %0d cleared at tick offset %0d, overrun counted at tick offset %0d, reads %0d",
                         held, reached, edge_offset, value));
        if (reached == edge_offset) met[pass] = 1'b1;
      end
    end
    if (!met.exists(0) || !met.exists(1))
      fail("OVERRUN_COUNT: no clear in the cycle in which the overrun is counted, from 0 and from 1");

    // released, then every tick is a SLOT_END or an overrun
    env.mem.stall = 1'b0;
    fw_run = 1'b1;
    fw_gap_min = 20;
    fw_gap_max = 60;
    fw_batch = 2;
    fork
      fw_loop();
    join_none
    for (int n = 0; n < 3; n++) begin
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
      fail($sformatf("OVERRUN_COUNT sweep: %0d slot ends and %0d overruns for %0d ticks", slot_ends,
                     overruns, ticks));
    check_errors(32'(1) << umt_pkg::ERR_OVERRUN, "OVERRUN_COUNT sweep");
  endtask

  // IRQ_STATUS bit 0 against the write response of a SLOT_END
  task automatic clear_irq();
    int reached;
    logic [31:0] value;
    int unsigned responses;
    int lag;
    int delta;
    int bit_at[int];
    int edge_offset = -100;
    bit set_seen = 1'b0;
    bit pre;
    bit clear_hit[int];
    bit set_hit[int];

    bring_up(8);
    issue_slots = 1'b0;
    ring_check = 1'b1;
    event_idle(300);
    responses = stamp_resps;
    tick_slot();
    wait_cycles(200);
    if (stamp_resps != responses + 1) begin
      fail($sformatf("IRQ_STATUS: %0d write responses after a tick without tables", stamp_resps - responses));
      return;
    end
    lag = int'(longint'(stamp_resp) - longint'(stamp_tick));
    $display("clear_meets_event: SLOT_END write response %0d cycles after slot_tick_i", lag);

    // reads relative to the response cycle
    for (int aim = lag - 2; aim <= lag + 3; aim++) begin
      event_idle(300);
      wr_expect(umt_pkg::REG_IRQ_STATUS, 1, 0, "IRQ_STATUS clear");
      responses = stamp_resps;
      tick_access(1'b0, umt_pkg::REG_IRQ_STATUS, 0, aim, reached, value);
      wait_cycles(200);
      if (stamp_resps != responses + 1) fail("IRQ_STATUS: not one write response per tick");
      delta = reached - int'(longint'(stamp_resp) - longint'(stamp_tick));
      bit_at[delta] = int'(value[0]);
      $display("clear_meets_event: IRQ_STATUS read %0d cycles after the SLOT_END response: %0h",
               delta, value[2:0]);
      if (delta <= 0 && value[0])
        fail($sformatf("IRQ_STATUS bit 0 read %0d cycles after the SLOT_END response is already set", delta));
    end
    for (int offset = -8; offset <= 40; offset++) begin
      if (!bit_at.exists(offset)) continue;
      if (bit_at[offset] == 0 && set_seen)
        fail($sformatf("IRQ_STATUS bit 0 read %0d cycles after the SLOT_END response is clear again", offset));
      if (bit_at[offset] == 0) edge_offset = offset;
      else set_seen = 1'b1;
    end
    if (!bit_at.exists(edge_offset) || !bit_at.exists(edge_offset + 1)) begin
      fail("IRQ_STATUS reads did not find the cycle in which bit 0 is set");
      return;
    end
    $display("clear_meets_event: IRQ_STATUS bit 0 is set %0d cycles after the SLOT_END response",
             edge_offset);

    for (int pass = 0; pass < 2; pass++) begin
      for (int step = edge_offset - 2; step <= edge_offset + 2; step++) begin
        event_idle(300);
        if (pass == 0) wr_expect(umt_pkg::REG_IRQ_STATUS, 1, 0, "IRQ_STATUS clear");
        rd(umt_pkg::REG_IRQ_STATUS, value);
        pre = value[0];
        responses = stamp_resps;
        tick_access(1'b1, umt_pkg::REG_IRQ_STATUS, 1, step + lag, reached, value);
        wait_cycles(200);
        if (stamp_resps != responses + 1) fail("IRQ_STATUS: not one write response per tick");
        delta = reached - int'(longint'(stamp_resp) - longint'(stamp_tick));
        rd(umt_pkg::REG_IRQ_STATUS, value);
        if (pre) set_hit[delta] = 1'b1;
        else clear_hit[delta] = 1'b1;
        $display("clear_meets_event: IRQ_STATUS bit 0 %0s, cleared %0d cycles after the SLOT_END response: %0h",
                 pre ? "set" : "clear", delta, value[2:0]);
        if (value[0] != (delta <= edge_offset))
          fail($sformatf("IRQ_STATUS bit 0 cleared %0d cycles after the SLOT_END response reads %0b, set in %0d",
                         delta, value[0], edge_offset));
      end
    end
    if (!clear_hit.exists(edge_offset) || !set_hit.exists(edge_offset))
      fail("IRQ_STATUS: no clear in the cycle in which bit 0 is set, with the bit clear and set");
  endtask

  task automatic clear_meets_event();
    env.fw_hold = 1'b1;
    env.mem.aw_ready_percent = 100;
    env.mem.w_ready_percent = 100;
    env.mem.min_resp_delay = 2;
    env.mem.max_resp_delay = 2;
    clear_overlap();
    clear_deadline();
    clear_overrun();
    clear_irq();
    ring_check = 1'b0;
    env.fw_release(fw_index);
  endtask

  // duplicate and reserved RNTI values

  umt_slot_txn duplicate_plan[$];
  int unsigned duplicate_slot[$];
  byte duplicate_llrs[$];
  int unsigned duplicate_round;

  // a pool with one value at two or three valid entries and one invalid, SI-RNTI, P-RNTI
  // and 0x0000 among the values, one DCI per value on its own AL4 candidate, and a second
  // descriptor with another set that shares the first candidate
  function umt_slot_txn duplicate_slot_plan(umt_pkg::coreset_t shape);
    umt_slot_txn txn = new();
    int unsigned entries[$];
    logic [15:0] taken[$];
    logic [15:0] repeated = 16'($urandom_range(16'hFFEF, 1));
    logic [15:0] other;
    int unsigned size = $urandom_range(60, 20);
    logic [umt_pkg::CINIT_W-1:0] cinit = umt_pkg::CINIT_W'($urandom_range(1007, 0));
    int unsigned counts[5];
    logic [15:0] values[5];
    real n0 = umt_encoder::esn0_to_n0(DUPLICATE_ESN0);
    int unsigned highest = 0;

    do other = 16'($urandom_range(16'hFFEF, 1)); while (other == repeated);
    values = '{repeated, 16'hFFFF, 16'hFFFE, 16'h0000, other};
    counts = '{$urandom_range(3, 2), $urandom_range(2, 1), $urandom_range(2, 1), 1, 1};
    for (int r = 0; r < umt_pkg::NUM_RNTI; r++) entries.push_back(r);
    entries.shuffle();
    foreach (values[v]) taken.push_back(values[v]);

    // valid copies, then one invalid copy of every value but the reserved P-RNTI and SI-RNTI
    foreach (values[v]) begin
      for (int n = 0; n < int'(counts[v]); n++)
        txn.pool[entries.pop_front()] = '{valid: 1'b1, value: values[v]};
      if (v == 0 || v >= 3) txn.pool[entries.pop_front()] = '{valid: 1'b0, value: values[v]};
    end
    while (entries.size() != 0) begin
      logic [15:0] filler;
      do filler = 16'($urandom_range(16'hFFEF, 1)); while (filler inside {taken});
      taken.push_back(filler);
      txn.pool[entries.pop_front()] = '{valid: 1'b1, value: filler};
    end
    txn.rnti_set[0] = 16'hFFFF;
    // set 1 holds one valid copy of the repeated value, the highest, and random others
    txn.rnti_set[1] = 16'($urandom);
    for (int r = 0; r < umt_pkg::NUM_RNTI; r++) begin
      if (txn.pool[r].value != repeated) continue;
      txn.rnti_set[1] = txn.rnti_set[1] & ~(16'(1) << r);
      if (txn.pool[r].valid) highest = r;
    end
    txn.rnti_set[1][highest] = 1'b1;

    txn.coreset[0] = shape;
    txn.desc[0] = '{valid: 1'b1, two_sizes: 1'b0, cell_id: 0, rnti_set: 0, dci_size0: 8'(size),
                    dci_size1: 0, cinit: cinit, cand_first: 0, cand_count: 6,
                    pbch: 1'b0, v_mask: 0};
    txn.desc[1] = '{valid: 1'b1, two_sizes: 1'b0, cell_id: 0, rnti_set: 1, dci_size0: 8'(size),
                    dci_size1: 0, cinit: cinit, cand_first: 6, cand_count: 2,
                    pbch: 1'b0, v_mask: 0};
    for (int i = 0; i < 6; i++) txn.cand[i] = '{first_cce: 8'(4 * i), al: umt_pkg::AL4};
    txn.cand[6] = '{first_cce: 8'd24, al: umt_pkg::AL4};
    txn.cand[7] = '{first_cce: 8'd0, al: umt_pkg::AL4};

    // candidate 5 carries no DCI
    for (int i = 0; i < 7; i++) begin
      umt_dci_tx tx;
      if (i == 5) continue;
      tx = new();
      tx.cell_id = 0;
      tx.first_cce = txn.cand[i].first_cce;
      tx.al = umt_pkg::AL4;
      tx.dci_size = size;
      tx.rnti = (i == 6) ? repeated : values[i];
      tx.cinit = cinit;
      repeat (size) tx.payload.push_back(1'($urandom));
      txn.tx.push_back(tx);
    end
    foreach (txn.tx[t]) begin
      int unsigned indices[$];
      duplicate_expected(txn, txn.tx[t], indices);
      txn.tx[t].ref_ok = indices.size() != 0;
    end

    duplicate_llrs.delete();
    repeat (shape.num_cce * umt_pkg::LLRS_PER_CCE) duplicate_llrs.push_back(umt_encoder::channel_llr(0, n0));
    foreach (txn.tx[t]) begin
      bit bits[$];
      int unsigned slots[$];
      umt_encoder::encode(txn.tx[t].payload, txn.tx[t].rnti, txn.tx[t].al, txn.tx[t].cinit, bits);
      umt_encoder::candidate_slots(shape, txn.tx[t].first_cce, txn.tx[t].al, slots);
      foreach (bits[i]) begin
        int unsigned index = slots[i/umt_pkg::LLRS_PER_REG] * umt_pkg::LLRS_PER_REG +
            i % umt_pkg::LLRS_PER_REG;
        duplicate_llrs[index] = umt_encoder::channel_llr(bits[i] ? -1 : 1, n0);
      end
    end
    txn.set_cell_llrs(0, duplicate_llrs);
    return txn;
  endfunction

  // pool entries that hold the DCI's RNTI within the merged mask of its decode, lowest first
  static function void duplicate_expected(umt_slot_txn txn, umt_dci_tx tx,
                                         ref int unsigned indices[$]);
    logic [umt_pkg::NUM_RNTI-1:0] mask = '0;
    indices.delete();
    foreach (txn.desc[d]) begin
      if (!txn.desc[d].valid) continue;
      for (int i = txn.desc[d].cand_first; i < txn.desc[d].cand_first + txn.desc[d].cand_count; i++)
        if (txn.cand[i].first_cce == tx.first_cce && txn.cand[i].al == tx.al)
          for (int r = 0; r < umt_pkg::NUM_RNTI; r++)
            if (txn.rnti_set[txn.desc[d].rnti_set][r] && txn.pool[r].valid) mask[r] = 1'b1;
    end
    for (int r = 0; r < umt_pkg::NUM_RNTI; r++)
      if (mask[r] && txn.pool[r].value == tx.rnti) indices.push_back(r);
  endfunction

  // DCI records of each sent DCI in the order written, one per expected pool entry
  function void duplicate_check(int unsigned round);
    umt_slot_txn txn = duplicate_plan[round];
    int unsigned slot = duplicate_slot[round];
    foreach (txn.tx[t]) begin
      int unsigned expected[$];
      int unsigned seen[$];
      bit same;
      string seen_text = "";
      string expected_text = "";
      duplicate_expected(txn, txn.tx[t], expected);
      foreach (port_rec[i]) begin
        umt_pkg::rec_dci_t dci = umt_pkg::rec_dci_t'(port_rec[i]);
        if (int'(dci.hdr.slot) != slot || dci.hdr.rec_type != umt_pkg::REC_DCI) continue;
        if (dci.cand.cell_id != 0 || dci.cand.first_cce != txn.tx[t].first_cce ||
            dci.cand.al != txn.tx[t].al || dci.cand.dci_size != txn.tx[t].dci_size)
          continue;
        seen.push_back(dci.rnti_idx);
        seen_text = {seen_text, $sformatf(" %0d", dci.rnti_idx)};
        if (dci.rnti != txn.tx[t].rnti)
          fail($sformatf("slot %0d: DCI sent to %04h reported for RNTI %04h at index %0d", slot,
                         txn.tx[t].rnti, dci.rnti, dci.rnti_idx));
      end
      foreach (expected[i]) expected_text = {expected_text, $sformatf(" %0d", expected[i])};
      $display("rnti_duplicates: slot %0d, DCI to %04h on CCE %0d: entries%s written in order%s",
               slot, txn.tx[t].rnti, txn.tx[t].first_cce, expected_text, seen_text);
      same = seen.size() == expected.size();
      foreach (seen[i]) if (same && seen[i] != expected[i]) same = 1'b0;
      if (!same)
        fail($sformatf("slot %0d: DCI to %04h on CCE %0d gave DCI records for pool entries%s in that order, expected%s",
                       slot, txn.tx[t].rnti, txn.tx[t].first_cce, seen_text, expected_text));
    end
  endfunction

  task automatic rnti_duplicates();
    umt_pkg::coreset_t cells[umt_pkg::NUM_CELLS];
    int unsigned missed_before;
    foreach (cells[c]) cells[c] = '0;
    cells[0] = plain_coreset(0, 32);
    env.seq.slot_cycles = DUPLICATE_SLOT_CYCLES;
    env.fw_hold = 1'b0;
    bring_up(6);
    issue_slots = 1'b1;
    ring_check = 1'b1;
    missed_before = env.scoreboard.tx_reference_missed;
    write_coresets(cells);
    commit_coresets(cells, env.seq.hw_slot + 1);
    wait_ticks_apart(300);
    tick_slot();
    port_rec.delete();
    port_rec_cycle.delete();
    for (duplicate_round = 0; duplicate_round < DUPLICATE_ROUNDS; duplicate_round++) begin
      duplicate_plan.push_back(duplicate_slot_plan(cells[0]));
      duplicate_plan[duplicate_round].print();
      late_tables(duplicate_plan[duplicate_round]);
      filling.tx = duplicate_plan[duplicate_round].tx;
      send_cell(0, duplicate_llrs);
      duplicate_slot.push_back(filling.slot);
      wait_ticks_apart(DUPLICATE_SLOT_CYCLES);
      tick_slot();
    end
    settle();
    for (int round = 0; round < DUPLICATE_ROUNDS; round++) duplicate_check(round);
    if (env.scoreboard.tx_reference_missed != missed_before)
      fail($sformatf("%0d DCIs sent at %0.1f dB were not reported",
                     env.scoreboard.tx_reference_missed - missed_before, DUPLICATE_ESN0));
    expect_error(-1, "rnti_duplicates");
    ring_check = 1'b0;
  endtask

  // saturation of the SLOT_END overrun field

  task automatic overrun_saturation();
    logic [31:0] value;
    int unsigned ticks = 0;
    int unsigned slot_ends = 0;
    int unsigned missing = 0;
    int unsigned runs = 0;
    int unsigned carriers = 0;
    int carrier = -1;
    int first;
    int previous;
    int unsigned none[$];

    env.fw_hold = 1'b1;
    bring_up(1);
    issue_slots = 1'b0;
    ring_check = 1'b1;
    got.delete();
    got_resp.delete();
    got_index.delete();
    first = int'(env.seq.hw_slot);

    // the ring of two stays full across every tick
    for (int n = 0; n < int'(SATURATION_TICKS); n++) begin
      wait_ticks_apart(400);
      tick_slot();
      ticks++;
    end
    wait_cycles(200);
    check_indices(2, "ring held full");
    rd(umt_pkg::REG_OVERRUN_COUNT, value);
    $display("overrun_saturation: OVERRUN_COUNT %0d after %0d ticks with the ring held full", value, ticks);

    // released between ticks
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

    // every tick gives a SLOT_END or a missing slot number
    previous = first - 1;
    foreach (got[i]) begin
      umt_pkg::rec_hdr_t hdr = header(got[i]);
      umt_pkg::rec_slot_end_t slot_end = umt_pkg::rec_slot_end_t'(got[i]);
      int unsigned gap;
      if (hdr.rec_type != umt_pkg::REC_SLOT_END) begin
        fail($sformatf("record %0d: %s", i, umt_scoreboard::describe(got[i])));
        continue;
      end
      gap = (int'(hdr.slot) - previous - 1 + 65536) % 65536;
      if (gap != 0) runs++;
      missing += gap;
      if (slot_end.overrun != 0) begin
        carriers++;
        carrier = i;
      end
      previous = int'(hdr.slot);
      slot_ends++;
    end
    $display("overrun_saturation: %0d SLOT_END records, %0d slots not decoded in %0d runs, %0d records with overruns",
             slot_ends, missing, runs, carriers);
    if (slot_ends + missing != ticks)
      fail($sformatf("%0d SLOT_END records and %0d missing slots for %0d ticks", slot_ends, missing, ticks));
    if (missing <= OVERRUN_FIELD_MAX)
      fail($sformatf("only %0d slots were overrun, too few to saturate the field", missing));

    // no SLOT_END is queued while the ring is held, so the first one queued after the release
    // takes every overrun, saturated by the model
    if (carriers != 1) fail($sformatf("%0d SLOT_END records carry overruns, expected one", carriers));
    foreach (got[i]) begin
      umt_pkg::rec_hdr_t hdr = header(got[i]);
      umt_slot_txn idle = new();
      umt_model_slot outcome;
      umt_pkg::rec_t expected;
      if (hdr.rec_type != umt_pkg::REC_SLOT_END) continue;
      idle.slot = hdr.slot;
      outcome = env.scoreboard.model.predict(idle);
      expected = outcome.slot_end_record(none, (i == carrier) ? missing : 0);
      if (umt_scoreboard::without_seq(got[i]) != expected)
        fail($sformatf("record %0d:\n  seen  %s\n  model %s", i, umt_scoreboard::describe(got[i]),
                       umt_scoreboard::describe(expected)));
      else if (i == carrier)
        $display("overrun_saturation: record %0d, %s", i, umt_scoreboard::describe(got[i]));
    end

    // the specification gives no width for OVERRUN_COUNT, so a saturated value is reported
    rd(umt_pkg::REG_OVERRUN_COUNT, value);
    $display("overrun_saturation: OVERRUN_COUNT %0d for %0d slots not decoded", value, missing);
    if (value != missing && !(value < missing && ((value + 1) & value) == 0))
      fail($sformatf("OVERRUN_COUNT %0d for %0d slots not decoded", value, missing));
    check_errors(32'(1) << umt_pkg::ERR_OVERRUN, "overrun_saturation");
    ring_check = 1'b0;
  endtask
endclass

`endif
