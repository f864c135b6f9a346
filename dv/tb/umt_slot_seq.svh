`ifndef UMT_SLOT_SEQ_SVH
`define UMT_SLOT_SEQ_SVH

// register fields of the interface specification, section Register map
localparam logic [umt_pkg::AXIL_ADDR_W-1:0] UMT_CORESET_STRIDE = 16'h0010;
localparam logic [umt_pkg::AXIL_ADDR_W-1:0] UMT_DESC_STRIDE = 16'h0010;
localparam int unsigned UMT_CTRL_ENABLE = 0;
localparam int unsigned UMT_CTRL_DTX_EN = 1;
localparam int unsigned UMT_RESET_THRESH = 48;
localparam int unsigned UMT_RESET_MIN_MEAN = 8;
localparam int unsigned UMT_RESET_ZERO_MAX = 64;
localparam int unsigned UMT_RESET_BAL_BAND = 128;
localparam int unsigned UMT_NUM_ERR = 14;
localparam int unsigned UMT_ERR_ENUM_DEADLINE = 12;
localparam int unsigned UMT_ERR_CELL_OVERLAP = 13;
localparam int unsigned UMT_SE_ENUM_DEADLINE = 2;
localparam int unsigned UMT_SKIP_CELL_OVERLAP = 10;

class umt_slot_seq;
  umt_axil_driver axil;
  umt_axis_driver axis;
  virtual umt_slot_if sif;

  int unsigned slot_cycles = 71875;
  umt_pkg::screen_cfg_t screen;
  logic [umt_pkg::AXI_ADDR_W-1:0] ring_base = 40'h00_8000_0000;
  int unsigned ring_log2 = 4;
  logic [2:0] irq_enable = 3'b111;

  // slot counter as the sequencer tracks it, checked against SLOT
  int unsigned hw_slot;
  int unsigned slot_errors;
  string first_slot_error;
  umt_error_log log;
  longint unsigned cycles_since_tick;

  // every slot after its tick, for the model and the scoreboard
  mailbox #(umt_slot_txn) issued;
  // every issued slot is held to the end of the run, because Verilator 5.052 freed slot
  // handles that a mailbox still held once the task that built them returned
  static umt_slot_txn keep_alive[$];

  // cancel makes a running sequence return after its current transfer; stop ends the
  // cycle counter
  bit cancel;
  bit stop;

  function new(umt_axil_driver axil_driver, umt_axis_driver axis_driver,
               virtual umt_slot_if slot_bus);
    axil = axil_driver;
    axis = axis_driver;
    sif = slot_bus;
    issued = new();
    screen.thresh = umt_pkg::THRESH_W'(UMT_RESET_THRESH);
    screen.min_mean = 8'(UMT_RESET_MIN_MEAN);
    screen.zero_max = 8'(UMT_RESET_ZERO_MAX);
    screen.bal_band = 8'(UMT_RESET_BAL_BAND);
    screen.dtx_enable = 1'b0;
  endfunction

  task automatic init();
    sif.slot_tick <= 1'b0;
    fork
      count_cycles();
    join_none
  endtask

  local task automatic count_cycles();
    while (!stop) begin
      @(posedge sif.clk);
      cycles_since_tick++;
    end
  endtask

  // register encodings

  static function logic [31:0] coreset_cfg0(umt_pkg::coreset_t cs);
    return {15'd0, cs.num_cce, 4'd0, cs.base16};
  endfunction

  static function logic [31:0] coreset_cfg1(umt_pkg::coreset_t cs);
    return {
      cs.pbch,
      6'd0,
      cs.shift_index,
      1'b0,
      cs.il_size,
      1'b0,
      cs.bundle_size,
      3'd0,
      cs.interleaved,
      2'd0,
      cs.duration
    };
  endfunction

  static function logic [31:0] desc_word(umt_pkg::desc_t d, int unsigned word);
    case (word)
      0: return {20'd0, d.rnti_set, 1'b0, d.cell_id, 1'b0, d.pbch, d.two_sizes, d.valid};
      1: return {8'd0, d.v_mask, d.dci_size1, d.dci_size0};
      2: return {1'b0, d.cinit};
      default: return {15'd0, d.cand_count, d.cand_first};
    endcase
  endfunction

  static function logic [31:0] cand_word(umt_pkg::cand_t c);
    return {21'd0, c.al, c.first_cce};
  endfunction

  static function logic [31:0] ctrl_word(bit enable, bit dtx_enable);
    logic [31:0] ctrl = '0;
    ctrl[UMT_CTRL_ENABLE] = enable;
    ctrl[UMT_CTRL_DTX_EN] = dtx_enable;
    return ctrl;
  endfunction

  static function logic [31:0] quality_word(umt_pkg::screen_cfg_t cfg);
    return {8'd0, cfg.bal_band, cfg.zero_max, cfg.min_mean};
  endfunction

  // static setup, with ENABLE low while the ring is written
  task automatic configure();
    axil.write_ok(umt_pkg::REG_CTRL, ctrl_word(1'b0, screen.dtx_enable));
    axil.write_ok(umt_pkg::REG_RING_BASE_LO, {ring_base[31:5], 5'd0});
    axil.write_ok(umt_pkg::REG_RING_BASE_HI, {24'd0, ring_base[39:32]});
    axil.write_ok(umt_pkg::REG_RING_SIZE, ring_log2);
    axil.write_ok(umt_pkg::REG_SCREEN_THRESH, 32'(screen.thresh));
    axil.write_ok(umt_pkg::REG_SCREEN_QUALITY, quality_word(screen));
    axil.write_ok(umt_pkg::REG_IRQ_ENABLE, 32'(irq_enable));
    axil.write_ok(umt_pkg::REG_CTRL, ctrl_word(1'b1, screen.dtx_enable));
    read_slot(hw_slot);
  endtask

  task automatic read_slot(output int unsigned slot);
    logic [31:0] value;
    axil.read_ok(umt_pkg::REG_SLOT, value);
    slot = int'(value[umt_pkg::SLOT_W-1:0]);
  endtask

  function void slot_error(string text);
    slot_errors++;
    if (first_slot_error == "") first_slot_error = text;
    umt_report_error(log, "slot sequencer", text);
  endfunction

  task automatic check_slot();
    int unsigned slot;
    read_slot(slot);
    if (!axil.aborted && slot != hw_slot) begin
      slot_error($sformatf("slot counter %0d, expected %0d", slot, hw_slot));
      hw_slot = slot;
    end
  endtask

  task automatic tick();
    @(posedge sif.clk);
    sif.slot_tick <= 1'b1;
    @(posedge sif.clk);
    sif.slot_tick <= 1'b0;
    cycles_since_tick = 0;
    hw_slot = (hw_slot + 1) % (1 << umt_pkg::SLOT_W);
  endtask

  task automatic wait_slot_end();
    while (!cancel && cycles_since_tick + 1 < longint'(slot_cycles)) @(posedge sif.clk);
  endtask

  task automatic write_coresets(umt_slot_txn txn);
    for (int c = 0; c < umt_pkg::NUM_CELLS && !cancel; c++) begin
      logic [umt_pkg::AXIL_ADDR_W-1:0] address;
      address = umt_pkg::CORESET_BASE + umt_pkg::AXIL_ADDR_W'(c) * UMT_CORESET_STRIDE;
      axil.write_ok(address, coreset_cfg0(txn.coreset[c]));
      axil.write_ok(address + 16'h4, coreset_cfg1(txn.coreset[c]));
    end
  endtask

  task automatic commit_coresets(input int unsigned first_slot, output logic [1:0] resp);
    axil.write(umt_pkg::REG_CORESET_COMMIT, first_slot % (1 << umt_pkg::SLOT_W), resp);
  endtask

  // complete tables, every entry written
  task automatic write_tables(umt_slot_txn txn);
    for (int d = 0; d < umt_pkg::NUM_DESC && !cancel; d++) begin
      for (int word = 0; word < 4 && !cancel; word++) begin
        axil.write_ok(
            umt_pkg::DESC_BASE + umt_pkg::AXIL_ADDR_W'(d) * UMT_DESC_STRIDE +
                          umt_pkg::AXIL_ADDR_W'(4 * word),
            desc_word(txn.desc[d], word));
      end
    end
    for (int i = 0; i < umt_pkg::NUM_CAND && !cancel; i++) begin
      axil.write_ok(umt_pkg::CAND_BASE + umt_pkg::AXIL_ADDR_W'(4 * i), cand_word(txn.cand[i]));
    end
    for (int r = 0; r < umt_pkg::NUM_RNTI && !cancel; r++) begin
      axil.write_ok(umt_pkg::RNTI_POOL_BASE + umt_pkg::AXIL_ADDR_W'(4 * r), {
                    15'd0, txn.pool[r].valid, txn.pool[r].value});
    end
    for (int s = 0; s < umt_pkg::NUM_RNTI_SETS && !cancel; s++) begin
      axil.write_ok(umt_pkg::RNTI_SET_BASE + umt_pkg::AXIL_ADDR_W'(4 * s), {16'd0, txn.rnti_set[s]
                    });
    end
  endtask

  task automatic commit(input int unsigned slot, output logic [1:0] resp);
    axil.write(umt_pkg::REG_COMMIT, slot % (1 << umt_pkg::SLOT_W), resp);
  endtask

  task automatic stream(umt_slot_txn txn);
    for (int c = 0; c < umt_pkg::NUM_CELLS && !cancel; c++) begin
      if (txn.early_llr[c].size() != 0) axis.send_block(c, txn.early_llr[c]);
      if (txn.cell_streamed[c]) axis.send_block(c, txn.stream_llr[c]);
    end
  endtask

  // coresets of the first slot take effect at the tick that starts it
  task automatic start(umt_slot_txn first);
    logic [1:0] resp;
    check_slot();
    write_coresets(first);
    if (cancel) return;
    commit_coresets(hw_slot + 1, resp);
    if (resp !== umt_pkg::AXI_RESP_OKAY && !axil.aborted) slot_error("CORESET commit refused at start");
    if (cancel) return;
    tick();
  endtask

  // one slot: tables and a late commit for the filling slot, the llrs, then the tick; the
  // next slot's coresets are committed during this one when they differ
  task automatic run_slot(umt_slot_txn txn, umt_slot_txn next = null);
    fill_slot(txn, next);
    if (cancel) return;
    end_slot(txn);
  endtask

  // a slot up to its tick
  task automatic fill_slot(umt_slot_txn txn, umt_slot_txn next = null);
    logic [1:0] resp;
    if (cancel) return;
    check_slot();
    txn.slot   = hw_slot;
    txn.screen = screen;
    if (next != null && coresets_differ(txn, next)) begin
      write_coresets(next);
      if (cancel) return;
      commit_coresets(hw_slot + 1, resp);
      if (resp !== umt_pkg::AXI_RESP_OKAY && !axil.aborted)
        slot_error($sformatf("CORESET commit for slot %0d refused", hw_slot + 1));
    end
    write_tables(txn);
    if (cancel) return;
    commit(hw_slot, resp);
    txn.tables_applied = (resp === umt_pkg::AXI_RESP_OKAY);
    txn.late_commit = !txn.tables_applied;
    stream(txn);
    wait_slot_end();
  endtask

  task automatic end_slot(umt_slot_txn txn);
    if (cancel) return;
    tick();
    issue(txn);
  endtask

  function void issue(umt_slot_txn txn);
    keep_alive.push_back(txn);
    void'(issued.try_put(txn));
  endfunction

  task automatic run(umt_slot_txn slots[$]);
    if (slots.size() == 0) return;
    start(slots[0]);
    foreach (slots[i]) begin
      if (cancel) break;
      run_slot(slots[i], (i + 1 < slots.size()) ? slots[i+1] : null);
    end
  endtask

  static function bit coresets_differ(umt_slot_txn a, umt_slot_txn b);
    foreach (a.coreset[c]) if (a.coreset[c] != b.coreset[c]) return 1'b1;
    return 1'b0;
  endfunction
endclass

// random slots on the testbench side, for noise-only and mixed slots
class umt_slot_builder;
  rand int unsigned num_cells;
  rand int unsigned num_desc;
  rand int unsigned cands_per_desc;
  rand int unsigned noise_sigma;
  rand int unsigned special_percent;
  rand bit two_sizes_allowed;

  int unsigned max_cells = umt_pkg::NUM_CELLS;
  int unsigned max_cces_per_cell = 64;
  int seed = 1;
  int unsigned slots_built;
  string error;
  // every descriptor searches set 0, which holds all sixteen rntis
  bit full_rnti_set;

  constraint limits_c {
    num_cells inside {[1 : max_cells]};
    num_desc inside {[1 : umt_pkg::NUM_DESC]};
    cands_per_desc inside {[1 : 16]};
    num_desc * cands_per_desc <= umt_pkg::NUM_CAND;
    noise_sigma inside {[2 : 90]};
    special_percent inside {[0 : 30]};
  }

  static function int unsigned clip_llr(int value);
    if (value > 127) return 127;
    if (value < -128) return -128;
    return value;
  endfunction

  function umt_pkg::coreset_t random_coreset(int unsigned base16, int unsigned max_cce);
    umt_pkg::coreset_t cs;
    for (int attempt = 0; attempt < 50; attempt++) begin
      int unsigned duration;
      int unsigned bundle;
      int unsigned il_size;
      int unsigned num_cce;
      bit interleaved;
      duration = $urandom_range(3, 1);
      interleaved = 1'($urandom);
      if (duration == 1) bundle = ($urandom_range(1, 0) != 0) ? 6 : 2;
      else bundle = ($urandom_range(1, 0) != 0) ? 6 : duration;
      if (!interleaved) bundle = 6;
      case ($urandom_range(
          2, 0
      ))
        0: il_size = 2;
        1: il_size = 3;
        default: il_size = 6;
      endcase
      num_cce = duration * $urandom_range(max_cce / duration, 1);
      if (interleaved && ((6 * num_cce / bundle) % il_size) != 0) continue;
      cs.base16 = 4'(base16);
      cs.num_cce = umt_pkg::CCE_CNT_W'(num_cce);
      cs.duration = 2'(duration);
      cs.interleaved = interleaved;
      cs.bundle_size = 3'(bundle);
      cs.il_size = interleaved ? 3'(il_size) : 3'd2;
      cs.shift_index = interleaved ? 9'($urandom_range(274, 0)) : 9'd0;
      return cs;
    end
    cs = '0;
    cs.base16 = 4'(base16);
    cs.num_cce = umt_pkg::CCE_CNT_W'(max_cce);
    cs.duration = 2'd1;
    cs.bundle_size = 3'd6;
    cs.il_size = 3'd2;
    return cs;
  endfunction

  // one cce of noise: gaussian, all zero, saturated with random sign, all +127 or all -127
  function void noise_cce(ref byte values[$], input int unsigned kind);
    for (int i = 0; i < umt_pkg::LLRS_PER_CCE; i++) begin
      case (kind)
        1: values.push_back(0);
        2: values.push_back(($urandom_range(1, 0) != 0) ? byte'(127) : byte'(-128));
        3: values.push_back(127);
        4: values.push_back(-127);
        default: values.push_back(byte'(clip_llr($dist_normal(seed, 0, int'(noise_sigma)))));
      endcase
    end
  endfunction

  function int unsigned noise_kind();
    if ($urandom_range(99, 0) >= special_percent) return 0;
    return $urandom_range(4, 1);
  endfunction

  // coresets unless kept, descriptors, candidates and a full pool with random sets
  function void random_tables(umt_slot_txn txn, bit keep_coresets = 1'b0);
    int unsigned base16;
    int unsigned next_cand;
    int unsigned configured[$];
    base16 = 0;
    for (int c = 0; c < int'(num_cells) && !keep_coresets; c++) begin
      int unsigned room;
      room = umt_pkg::BANK_CCES - 16 * base16;
      if (room > max_cces_per_cell) room = max_cces_per_cell;
      if (room < 16) break;
      txn.coreset[c] = random_coreset(base16, room);
      base16 += (int'(txn.coreset[c].num_cce) + 15) / 16;
    end
    foreach (txn.coreset[c]) if (txn.coreset[c].num_cce != 0) configured.push_back(c);
    if (configured.size() == 0) return;
    foreach (txn.pool[r]) begin
      txn.pool[r].valid = 1'b1;
      txn.pool[r].value = umt_pkg::RNTI_W'($urandom_range(16'hFFEF, 1));
    end
    txn.rnti_set[0] = '1;
    for (int s = 1; s < umt_pkg::NUM_RNTI_SETS; s++) txn.rnti_set[s] = umt_pkg::NUM_RNTI'($urandom);
    next_cand = 0;
    for (int d = 0; d < int'(num_desc); d++) begin
      int unsigned cell_index;
      int unsigned count;
      cell_index = configured[$urandom_range(configured.size()-1, 0)];
      count = 0;
      for (int i = 0; i < int'(cands_per_desc) && next_cand + count < umt_pkg::NUM_CAND; i++) begin
        int unsigned al;
        int unsigned slots;
        do al = $urandom_range(4, 0); while ((1 << al) > txn.coreset[cell_index].num_cce);
        slots = 32'(txn.coreset[cell_index].num_cce) >> al;
        txn.cand[next_cand+count].al = umt_pkg::al_e'(al);
        txn.cand[next_cand+count].first_cce = umt_pkg::CCE_W'($urandom_range(slots - 1, 0) << al);
        count++;
      end
      txn.desc[d].valid = 1'b1;
      txn.desc[d].cell_id = umt_pkg::CELL_W'(cell_index);
      txn.desc[d].rnti_set = full_rnti_set ? '0 :
          umt_pkg::RNTI_SET_W'($urandom_range(umt_pkg::NUM_RNTI_SETS - 1, 0));
      txn.desc[d].two_sizes = two_sizes_allowed && 1'($urandom);
      txn.desc[d].dci_size0 = umt_pkg::A_W'($urandom_range(umt_pkg::MAX_A, umt_pkg::MIN_A));
      txn.desc[d].dci_size1 = umt_pkg::A_W'($urandom_range(umt_pkg::MAX_A, umt_pkg::MIN_A));
      txn.desc[d].cinit = umt_pkg::CINIT_W'({$urandom_range(32'hFFFF, 0), 10'($urandom)});
      txn.desc[d].cand_first = umt_pkg::CAND_W'(next_cand);
      txn.desc[d].cand_count = umt_pkg::CAND_CNT_W'(count);
      next_cand += count;
    end
  endfunction

  // a slot with no transmitted dci
  function umt_slot_txn build_noise();
    umt_slot_txn txn;
    txn = new();
    if (this.randomize() == 0) error = "slot builder constraints failed";
    txn.name = $sformatf("noise_%0d", slots_built++);
    random_tables(txn);
    foreach (txn.coreset[c]) begin
      byte values[$];
      if (txn.coreset[c].num_cce == 0) continue;
      for (int cce = 0; cce < int'(txn.coreset[c].num_cce); cce++) noise_cce(values, noise_kind());
      txn.set_cell_llrs(c, values);
    end
    return txn;
  endfunction

  // a case slot with fresh noise outside its dcis and extra random descriptors after its own
  function umt_slot_txn build_mixed(umt_slot_txn base);
    umt_slot_txn txn;
    umt_slot_txn extra;
    int unsigned first_free_desc;
    int unsigned first_free_cand;
    int unsigned target;
    txn = new();
    if (this.randomize() == 0) error = "slot builder constraints failed";
    txn.name = $sformatf("%s_mixed_%0d", base.name, slots_built++);
    txn.coreset = base.coreset;
    txn.desc = base.desc;
    txn.cand = base.cand;
    txn.pool = base.pool;
    txn.rnti_set = base.rnti_set;
    txn.tx = base.tx;
    foreach (base.coreset[c]) begin
      byte values[$];
      bit  keep  [int unsigned];
      if (!base.cell_streamed[c]) continue;
      foreach (base.tx[i]) begin
        if (base.tx[i].cell_id != c) continue;
        for (int k = 0; k < (1 << base.tx[i].al); k++) keep[base.tx[i].first_cce+k] = 1'b1;
      end
      for (int cce = 0; cce < int'(base.cces_sent[c]); cce++) begin
        if (keep.exists(cce)) begin
          for (int i = 0; i < umt_pkg::LLRS_PER_CCE; i++) begin
            values.push_back(base.stream_llr[c][cce*umt_pkg::LLRS_PER_CCE+i]);
          end
        end else begin
          noise_cce(values, noise_kind());
        end
      end
      txn.set_cell_llrs(c, values);
    end
    first_free_desc = 0;
    first_free_cand = 0;
    foreach (base.desc[d]) begin
      if (!base.desc[d].valid) continue;
      first_free_desc = d + 1;
      if (int'(base.desc[d].cand_first) + int'(base.desc[d].cand_count) > first_free_cand) begin
        first_free_cand = int'(base.desc[d].cand_first) + int'(base.desc[d].cand_count);
      end
    end
    extra = new();
    extra.coreset = base.coreset;
    random_tables(extra, 1'b1);
    target = first_free_desc;
    for (int d = 0; d < int'(num_desc) && target < umt_pkg::NUM_DESC; d++) begin
      if (!extra.desc[d].valid) continue;
      if (first_free_cand + int'(extra.desc[d].cand_count) > umt_pkg::NUM_CAND) break;
      txn.desc[target] = extra.desc[d];
      txn.desc[target].rnti_set = base.desc[0].rnti_set;
      txn.desc[target].cand_first = umt_pkg::CAND_W'(first_free_cand);
      for (int i = 0; i < int'(extra.desc[d].cand_count); i++) begin
        txn.cand[first_free_cand+i] = extra.cand[int'(extra.desc[d].cand_first)+i];
      end
      first_free_cand += int'(extra.desc[d].cand_count);
      target++;
    end
    return txn;
  endfunction
endclass

`endif
