`ifndef UMT_ENV_SVH
`define UMT_ENV_SVH

// decode times reported by the engines' probe
class umt_decode_times;
  int unsigned cycles[$];
  int unsigned engine[$];

  function void add(int unsigned engine_index, int unsigned value);
    cycles.push_back(value);
    engine.push_back(engine_index);
  endfunction

  function void clear();
    cycles.delete();
    engine.delete();
  endfunction
endclass

class umt_env;
  umt_axil_driver axil;
  umt_axil_driver firmware_axil;
  umt_axis_driver axis;
  umt_axi_mem mem;
  umt_slot_seq seq;
  umt_scoreboard scoreboard;
  umt_order_checker order;
  umt_decode_times decode_times;
  umt_error_log log;
  virtual umt_slot_if sif;

  // reset handshake with the testbench module
  mailbox #(int unsigned) reset_request;
  mailbox #(int unsigned) reset_done;
  int unsigned reset_cycles;

  // firmware reading the ring, delays in cycles between polls
  int unsigned fw_min_delay = 20;
  int unsigned fw_max_delay = 400;
  int unsigned fw_max_batch = 64;
  bit fw_hold;
  int unsigned fw_errors;
  string fw_first_error;
  int unsigned records_read;
  int unsigned lost_records;
  bit stopping;
  local process workers[$];
  local int unsigned read_index;
  local int unsigned reset_epoch;

  function new(virtual umt_axil_if seq_bus, virtual umt_axil_if firmware_bus,
               virtual umt_axis_if stream_bus, virtual umt_axi_if memory_bus,
               virtual umt_slot_if slot_bus, umt_decode_times times);
    log = new();
    axil = new(seq_bus);
    firmware_axil = new(firmware_bus);
    axis = new(stream_bus);
    mem = new(memory_bus);
    sif = slot_bus;
    seq = new(axil, axis, slot_bus);
    axil.log = log;
    firmware_axil.log = log;
    mem.log = log;
    seq.log = log;
    scoreboard = new();
    order = new();
    decode_times = times;
    reset_request = new();
    reset_done = new();
  endfunction

  task automatic start_bus_models();
    axil.init();
    firmware_axil.init();
    axis.init();
    seq.init();
    fork
      begin
        workers.push_back(process::self());
        mem.run();
      end
      begin
        workers.push_back(process::self());
        collect_slots();
      end
      begin
        workers.push_back(process::self());
        firmware();
      end
    join_none
  endtask

  // background processes end before $finish, because Verilator 5.052 can crash while
  // tearing down processes that still wait
  function void stop();
    stopping = 1'b1;
    foreach (workers[i]) if (workers[i] != null) workers[i].kill();
    workers.delete();
  endfunction

  // reset of the block, released after the given cycles
  task automatic reset(int unsigned cycles);
    int unsigned done;
    reset_epoch++;
    void'(reset_request.try_put(cycles));
    reset_done.get(done);
    scoreboard.drop_pending();
    order.reset();
    flush_records();
    read_index = 0;
  endtask

  function void flush_records();
    umt_axi_record rec;
    while (mem.records.try_get(rec));
  endfunction

  // ring settings as the sequencer writes them
  function int unsigned ring_size();
    return 1 << seq.ring_log2;
  endfunction

  // a test that read the ring with its own firmware while fw_hold was set hands back its
  // read index, because the background firmware would otherwise wait for records that the
  // test has already taken
  function void fw_release(int unsigned index);
    read_index = index;
    fw_hold = 1'b0;
  endfunction

  // the configuration resets the ring indices
  function void ring_configured();
    read_index = 0;
    mem.ring_base = seq.ring_base;
    mem.ring_records = ring_size();
  endfunction

  // polled rather than a blocking get, because Verilator 5.052 can crash while tearing
  // down a mailbox that a process still waits on
  local task automatic collect_slots();
    while (!stopping) begin
      umt_slot_txn txn;
      @(posedge sif.clk);
      while (seq.issued.try_get(txn)) scoreboard.add_slot(txn);
    end
  endtask

  local function void fw_fail(string text);
    fw_errors++;
    if (fw_first_error == "") fw_first_error = text;
    $display("error: firmware: %s", text);
  endfunction

  local task automatic wait_cycles(int unsigned cycles);
    for (int unsigned i = 0; i < cycles && !stopping; i++) @(posedge sif.clk);
  endtask

  // polls the write index, checks each new record in the ring against the write that the
  // memory saw, and hands it to the checkers before freeing the space
  local task automatic firmware();
    while (!stopping) begin
      logic [31:0] value;
      int unsigned write_index;
      int unsigned epoch;
      int unsigned batch;
      wait_cycles($urandom_range(fw_max_delay, fw_min_delay));
      if (stopping) break;
      if (fw_hold || !sif.rst_n || mem.ring_records == 0) continue;
      epoch = reset_epoch;
      firmware_axil.read_ok(umt_pkg::REG_RING_WR_IDX, value);
      if (firmware_axil.aborted || epoch != reset_epoch) continue;
      write_index = value[umt_pkg::RING_IDX_W-1:0];
      begin
        string problems = scoreboard.sw.check_register(value, '{"UMT_RING_IDX"},
                                                       '{longint'(write_index)});
        if (problems != "") fw_fail({"RING_WR_IDX read through the register header: ", problems});
      end
      batch = 0;
      while (read_index != write_index && batch < fw_max_batch && epoch == reset_epoch) begin
        bit ok;
        consume_one(ok);
        if (!ok) break;
        read_index = (read_index + 1) % (2 * ring_size());
        batch++;
      end
      if (batch == 0 || epoch != reset_epoch) continue;
      wait_cycles($urandom_range(8, 0));
      if (epoch != reset_epoch) continue;
      firmware_axil.write_ok(umt_pkg::REG_RING_RD_IDX, 32'(read_index));
    end
  endtask

  local task automatic consume_one(output bit ok);
    umt_axi_record sent;
    logic [umt_pkg::AXI_ADDR_W-1:0] address;
    umt_pkg::rec_t in_ring;
    umt_pkg::rec_hdr_t ring_hdr;
    umt_pkg::rec_hdr_t sent_hdr;
    ok = 1'b0;

    // the write response precedes the index update by a few cycles at most
    for (int tries = 0; tries < 16 && !mem.records.try_get(sent); tries++) @(posedge sif.clk);
    if (sent == null) begin
      fw_fail($sformatf("write index passed ring index %0d with no record written", read_index));
      return;
    end
    address = seq.ring_base + umt_pkg::AXI_ADDR_W'(umt_pkg::REC_BYTES * (read_index % ring_size()));
    if (sent.address != address)
      fw_fail($sformatf(
              "ring index %0d written at %h, expected %h", read_index, sent.address, address));
    in_ring  = mem.read_record(address);
    ring_hdr = in_ring[$bits(umt_pkg::rec_hdr_t)-1:0];
    sent_hdr = sent.data[$bits(umt_pkg::rec_hdr_t)-1:0];
    if (sent.resp == umt_pkg::AXI_RESP_OKAY) begin
      if (in_ring != sent.data)
        fw_fail($sformatf("ring index %0d does not hold the record written", read_index));
    end else begin
      lost_records++;
      if (ring_hdr.seq == sent_hdr.seq && in_ring != '0)
        fw_fail($sformatf(
                "failed write at ring index %0d left a record with its sequence number", read_index
                ));
    end
    records_read++;
    begin
      string problems = scoreboard.sw.check_seq(sent.data, order.expected_seq());
      if (problems != "") fw_fail($sformatf("ring index %0d read through the register header: %s",
                                            read_index, problems));
    end
    order.check(sent.data);
    scoreboard.add_record((sent.resp == umt_pkg::AXI_RESP_OKAY) ? in_ring : sent.data);
    ok = 1'b1;
  endtask

  // all issued slots closed, or the bound passed
  task automatic drain(longint unsigned max_cycles);
    longint unsigned waited = 0;
    repeat (2) @(posedge sif.clk);
    while ((scoreboard.pending() != 0 || seq.issued.num() != 0 || mem.records.num() != 0) &&
           waited < max_cycles) begin
      @(posedge sif.clk);
      waited++;
    end
  endtask

  // driver and monitor failures (AXI4 write port protocol, AXI4-Lite responses, slot
  // counter) are counted once, in the log
  function int unsigned errors();
    return scoreboard.errors + order.errors + fw_errors + log.count;
  endfunction

  function string first_error();
    if (log.first != "") return log.first;
    if (order.first_error != "") return order.first_error;
    if (scoreboard.first_error != "") return scoreboard.first_error;
    if (fw_first_error != "") return fw_first_error;
    return "";
  endfunction
endclass

`endif
