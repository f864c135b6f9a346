`include "umt_scl_model.svh"

module umt_ratercv_tb;
  import umt_pkg::*;

  localparam int unsigned RANDOM_JOBS = 400;
  localparam int unsigned JOB_TIMEOUT = 4000;
  localparam int unsigned GOLD_NC = 1600;
  localparam int unsigned PBCH_BITS = 864;
  localparam int unsigned PBCH_JOBS = 200;
  localparam int unsigned MAX_REGS = 96;
  localparam int SUBBLOCK_PATTERN[32] = '{
      0,
      1,
      2,
      4,
      3,
      5,
      6,
      7,
      8,
      16,
      9,
      17,
      10,
      18,
      11,
      19,
      12,
      20,
      13,
      21,
      14,
      22,
      15,
      23,
      24,
      25,
      26,
      28,
      27,
      29,
      30,
      31
  };

  typedef struct {
    int duration;
    bit interleaved;
    int bundle;
    int il_size;
    int shift;
    int num_cce;
    int base16;
    int first_cce;
    int al_log2;
    int a_bits;
    int cinit;
    int grant_percent;
    bit pbch;
    int v;
  } job_cfg_t;

  typedef struct {
    int n_log2;
    rm_mode_e mode;
    int e_bits;
    int reg_addr[MAX_REGS];
    int ch[MAX_N];
    int abs_sum;
    int zero_count;
    int neg_count;
    int sat_count;
  } expect_t;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  logic start;
  logic ready;
  logic abort;
  coreset_t coreset;
  logic [CCE_W-1:0] first_cce;
  logic [CCE_W-1:0] global_cce;
  al_e al;
  logic [CINIT_W-1:0] cinit;
  logic pbch;
  logic [V_W-1:0] v;
  logic [3:0] n_log2;
  rm_mode_e mode;
  logic rd_req;
  logic [REG_ADDR_W-1:0] rd_addr;
  logic rd_gnt;
  logic rd_valid;
  reg_word_t rd_data;
  logic setup_done;
  logic [ABS_SUM_W-1:0] abs_sum;
  logic [LLR_CNT_W-1:0] zero_count;
  logic [LLR_CNT_W-1:0] neg_count;
  logic [LLR_CNT_W-1:0] sat_count;
  logic xfer_start;
  logic ch_we;
  logic [N_IDX_W-1:0] ch_idx;
  llr_t [BEAT_LLRS-1:0] ch_llr;
  logic ch_last;

  umt_ratercv dut (
      .clk_i(clk),
      .rst_ni(rst_n),
      .start_i(start),
      .ready_o(ready),
      .abort_i(abort),
      .coreset_i(coreset),
      .first_cce_i(first_cce),
      .global_cce_i(global_cce),
      .al_i(al),
      .cinit_i(cinit),
      .pbch_i(pbch),
      .v_i(v),
      .n_log2_i(n_log2),
      .mode_i(mode),
      .rd_req_o(rd_req),
      .rd_addr_o(rd_addr),
      .rd_gnt_i(rd_gnt),
      .rd_valid_i(rd_valid),
      .rd_data_i(rd_data),
      .setup_done_o(setup_done),
      .abs_sum_o(abs_sum),
      .zero_count_o(zero_count),
      .neg_count_o(neg_count),
      .sat_count_o(sat_count),
      .xfer_start_i(xfer_start),
      .ch_we_o(ch_we),
      .ch_idx_o(ch_idx),
      .ch_llr_o(ch_llr),
      .ch_last_o(ch_last)
  );

  always #1 clk = ~clk;

  // bank model with random grant delay and fixed read latency
  reg_word_t bank[BANK_REGS];
  int grant_percent = 100;
  logic [REG_RD_LAT-1:0] pipe_valid;
  logic [REG_ADDR_W-1:0] pipe_addr[REG_RD_LAT];
  int granted_addr[$];

  always_comb begin
    rd_valid = pipe_valid[REG_RD_LAT-1];
    rd_data  = rd_valid ? bank[pipe_addr[REG_RD_LAT-1]] : 'x;
  end

  always @(posedge clk) begin
    if (rst_n) begin
      pipe_valid   <= {pipe_valid[REG_RD_LAT-2:0], rd_req && rd_gnt};
      pipe_addr[0] <= rd_addr;
      for (int i = 1; i < REG_RD_LAT; i++) pipe_addr[i] <= pipe_addr[i-1];
      if (rd_req && rd_gnt) granted_addr.push_back(int'(rd_addr));
    end else begin
      pipe_valid <= '0;
    end
  end

  // the grant is combinational on the request, as the bank arbiter gives it
  int unsigned grant_roll;
  always @(negedge clk) grant_roll = $urandom_range(99);
  assign rd_gnt = rd_req && (grant_roll < grant_percent);

  // channel write capture
  int ch_seen[MAX_N];
  int ch_count[MAX_N];
  int ch_writes;
  int ch_lane_count;

  always @(posedge clk) begin
    if (rst_n && ch_we) begin
      ch_writes <= ch_writes + 1;
      for (int l = 0; l < ch_lane_count; l++) begin
        ch_seen[int'(ch_idx)+l] = int'(ch_llr[l]);
        ch_count[int'(ch_idx)+l]++;
      end
    end
  end

  // reference, written from the specification
  function automatic int ceil_log2(int value);
    int r = 0;
    while ((1 << r) < value) r++;
    return r;
  endfunction

  function automatic void code_params(int a_bits, int al_log2, output int n_log2,
                                      output rm_mode_e rm, output int e_bits, output int k_bits);
    int n1, n2, n, lg;
    e_bits = 108 << al_log2;
    k_bits = ((a_bits > 12) ? a_bits : 12) + 24;
    lg = ceil_log2(e_bits);
    if ((8 * e_bits <= 9 * (1 << (lg - 1))) && (16 * k_bits < 9 * e_bits)) n1 = lg - 1;
    else n1 = lg;
    n2 = ceil_log2(8 * k_bits);
    n  = n1;
    if (n2 < n) n = n2;
    if (n > 9) n = 9;
    if (n < 5) n = 5;
    n_log2 = n;
    if (e_bits >= (1 << n)) rm = RM_REPETITION;
    else if (16 * k_bits <= 7 * e_bits) rm = RM_PUNCTURING;
    else rm = RM_SHORTENING;
  endfunction

  function automatic int bundle_of(job_cfg_t cfg, int x);
    int bundles, columns, r, c;
    if (!cfg.interleaved) return x;
    bundles = 6 * cfg.num_cce / cfg.bundle;
    columns = bundles / cfg.il_size;
    r = x % cfg.il_size;
    c = x / cfg.il_size;
    return (r * columns + c + cfg.shift) % bundles;
  endfunction

  function automatic void reference(job_cfg_t cfg, ref expect_t exp);
    int bsize, regs, k_bits, n, offset;
    int reg_sym [MAX_REGS];
    int reg_rb  [MAX_REGS];
    int reg_addr[MAX_REGS];
    bit x1[], x2[];
    bit gold[];
    int r_llr[];
    int y[MAX_N];

    bsize = cfg.interleaved ? cfg.bundle : 6;
    code_params(cfg.a_bits, cfg.al_log2, exp.n_log2, exp.mode, exp.e_bits, k_bits);
    n = 1 << exp.n_log2;

    // a pbch candidate's regs in stream order, whatever the mapping fields say
    regs = 0;
    if (cfg.pbch) begin
      for (int i = 0; i < 48; i++) begin
        reg_sym[i]  = 0;
        reg_rb[i]   = i;
        reg_addr[i] = (16 * cfg.base16 + cfg.first_cce) * 6 + i;
      end
      regs = 48;
    end

    // the candidate's regs with their stream address
    for (int j = cfg.first_cce; !cfg.pbch && j < cfg.first_cce + (1 << cfg.al_log2); j++) begin
      for (int i = 0; i < 6 / bsize; i++) begin
        int f = bundle_of(cfg, 6 * j / bsize + i);
        for (int t = 0; t < bsize; t++) begin
          int g = f * bsize + t;
          reg_sym[regs]  = g % cfg.duration;
          reg_rb[regs]   = g / cfg.duration;
          reg_addr[regs] = (16 * cfg.base16 + j) * 6 + i * bsize + t;
          regs++;
        end
      end
    end

    // mapping order, by symbol then rb
    for (int i = 0; i < regs; i++) begin
      for (int j = 0; j < regs - 1 - i; j++) begin
        if ((reg_sym[j] > reg_sym[j+1]) ||
            ((reg_sym[j] == reg_sym[j+1]) && (reg_rb[j] > reg_rb[j+1]))) begin
          int tmp;
          tmp = reg_sym[j];
          reg_sym[j] = reg_sym[j+1];
          reg_sym[j+1] = tmp;
          tmp = reg_rb[j];
          reg_rb[j] = reg_rb[j+1];
          reg_rb[j+1] = tmp;
          tmp = reg_addr[j];
          reg_addr[j] = reg_addr[j+1];
          reg_addr[j+1] = tmp;
        end
      end
    end
    for (int i = 0; i < regs; i++) exp.reg_addr[i] = reg_addr[i];

    // gold sequence, run through the pbch offset of 864 v
    offset = cfg.pbch ? PBCH_BITS * cfg.v : 0;
    x1   = new[GOLD_NC + offset + exp.e_bits + 31];
    x2   = new[GOLD_NC + offset + exp.e_bits + 31];
    gold = new[exp.e_bits];
    for (int i = 0; i < 31; i++) begin
      x1[i] = (i == 0);
      x2[i] = cfg.cinit[i];
    end
    for (int i = 0; i < GOLD_NC + offset + exp.e_bits; i++) begin
      x1[i+31] = x1[i+3] ^ x1[i];
      x2[i+31] = x2[i+3] ^ x2[i+2] ^ x2[i+1] ^ x2[i];
    end
    for (int i = 0; i < exp.e_bits; i++) gold[i] = x1[i+GOLD_NC+offset] ^ x2[i+GOLD_NC+offset];

    // received llrs and quality sums
    r_llr = new[exp.e_bits];
    exp.abs_sum = 0;
    exp.zero_count = 0;
    exp.neg_count = 0;
    exp.sat_count = 0;
    for (int i = 0; i < exp.e_bits; i++) begin
      logic signed [7:0] v;
      v = bank[reg_addr[i/18]][8*(i%18)+:8];
      r_llr[i] = int'(v);
      exp.abs_sum += (r_llr[i] < 0) ? -r_llr[i] : r_llr[i];
      if (r_llr[i] == 0) exp.zero_count++;
      if (r_llr[i] < 0) exp.neg_count++;
      if (r_llr[i] == 127 || r_llr[i] == -127) exp.sat_count++;
    end

    // rate recovery into y
    for (int m = 0; m < n; m++) y[m] = 0;
    if (exp.mode == RM_SHORTENING) begin
      for (int m = exp.e_bits; m < n; m++) y[m] = 127;
    end
    for (int k = 0; k < exp.e_bits; k++) begin
      int e = gold[k] ? -r_llr[k] : r_llr[k];
      case (exp.mode)
        RM_REPETITION: y[k%n] += e;
        RM_PUNCTURING: y[k+n-exp.e_bits] = e;
        default: y[k] = e;
      endcase
    end

    // sub-block deinterleaving into code order
    for (int m = 0; m < n; m++) begin
      int jm = SUBBLOCK_PATTERN[32*m/n] * (n / 32) + (m % (n / 32));
      int v = y[m];
      if (v > 127) v = 127;
      if (v < -127) v = -127;
      exp.ch[jm] = v;
    end
  endfunction

  // expected values from the reference model, cross-checked against the reference above
  byte bank_bytes[];

  function automatic string model_reference(job_cfg_t c, coreset_t cs, ref expect_t exp);
    umt_scl_model::code_t code;
    umt_scl_model::quality_t quality;
    int unsigned addr[$];
    byte rx[$];
    byte ch[MAX_N];
    expect_t own;

    reference(c, own);
    if (c.pbch) begin
      exp = own;
      return "";
    end
    code = umt_scl_model::code_params(c.a_bits, al_e'(c.al_log2));
    umt_scl_model::candidate_regs(cs, c.first_cce, al_e'(c.al_log2), addr);
    umt_scl_model::gather_llrs(cs, c.first_cce, al_e'(c.al_log2), bank_bytes, rx);
    umt_scl_model::rate_recover(code, c.cinit[30:0], rx, quality, ch);

    exp.n_log2 = code.n_log2;
    exp.mode   = code.mode;
    exp.e_bits = code.e;
    if (addr.size() != (6 << c.al_log2)) return "model gives a wrong REG count";
    foreach (addr[i]) exp.reg_addr[i] = int'(addr[i]);
    exp.abs_sum = quality.abs_sum;
    exp.zero_count = quality.zero_count;
    exp.neg_count = quality.neg_count;
    exp.sat_count = quality.sat_count;
    for (int i = 0; i < MAX_N; i++) exp.ch[i] = int'(ch[i]);

    if (own.n_log2 != exp.n_log2 || own.mode != exp.mode || own.e_bits != exp.e_bits)
      return "model and testbench reference disagree on the code parameters";
    foreach (addr[i])
    if (own.reg_addr[i] != exp.reg_addr[i])
      return $sformatf("model and testbench reference disagree on REG %0d", i);
    if (own.abs_sum != exp.abs_sum || own.zero_count != exp.zero_count ||
        own.neg_count != exp.neg_count || own.sat_count != exp.sat_count)
      return "model and testbench reference disagree on the quality sums";
    for (int i = 0; i < (1 << exp.n_log2); i++)
    if (own.ch[i] != exp.ch[i])
      return $sformatf("model and testbench reference disagree on code position %0d", i);
    return "";
  endfunction

  // stimulus
  job_cfg_t cfg;
  expect_t exp;
  string failure = "";
  int jobs_run = 0;
  int mode_seen[3] = '{0, 0, 0};

  function automatic job_cfg_t random_cfg();
    job_cfg_t c;
    int lr, al_cces, choice;
    c.duration = $urandom_range(1, 3);
    c.interleaved = $urandom_range(0, 2) != 0;
    if (c.interleaved) begin
      if ($urandom_range(0, 1) == 1) c.bundle = 6;
      else c.bundle = (c.duration == 3) ? 3 : 2;
      choice = $urandom_range(0, 2);
      c.il_size = (choice == 0) ? 2 : (choice == 1) ? 3 : 6;
      c.shift = $urandom_range(0, 274);
    end else begin
      c.bundle  = 6;
      c.il_size = 1;
      c.shift   = 0;
    end
    c.al_log2 = $urandom_range(0, 4);
    al_cces = 1 << c.al_log2;
    lr = c.bundle * c.il_size;
    // smallest cce step that keeps L R dividing 6 NUM_CCE
    do begin
      c.num_cce = $urandom_range(al_cces, 96);
    end while (((6 * c.num_cce) % lr) != 0);
    c.base16 = $urandom_range(0, (256 - c.num_cce) / 16);
    c.first_cce = al_cces * $urandom_range(0, c.num_cce / al_cces - 1);
    c.cinit = int'($urandom() & 32'h7fff_ffff);
    c.grant_percent = $urandom_range(20, 100);
    c.a_bits = $urandom_range(1, 140);
    c.pbch = 1'b0;
    c.v = 0;
    return c;
  endfunction

  // pbch job on a cell with random mapping fields, which the gather ignores
  function automatic job_cfg_t random_pbch_cfg(int v, int cinit);
    job_cfg_t c;
    c = random_cfg();
    c.pbch = 1'b1;
    c.v = v;
    c.cinit = cinit;
    c.al_log2 = 3;
    c.a_bits = 32;
    c.num_cce = 8 * $urandom_range(1, 6) + $urandom_range(0, 7);
    c.base16 = $urandom_range(0, (256 - c.num_cce) / 16);
    c.first_cce = 8 * $urandom_range(0, c.num_cce / 8 - 1);
    return c;
  endfunction

  function automatic void fill_bank(int style);
    for (int a = 0; a < BANK_REGS; a++) begin
      for (int t = 0; t < LLRS_PER_REG; t++) begin
        int v;
        case (style)
          0: v = $urandom_range(0, 254) - 127;
          1: v = ($urandom_range(0, 3) == 0) ? 0 : $urandom_range(0, 30) - 15;
          2: v = ($urandom_range(0, 1) == 0) ? 127 : -127;
          default:
          v = ($urandom_range(0, 1) == 0) ? $urandom_range(120, 127) : -$urandom_range(120, 127);
        endcase
        bank[a][8*t+:8] = 8'(v);
        bank_bytes[a*LLRS_PER_REG+t] = byte'(v);
      end
    end
  endfunction

  task automatic idle_inputs();
    start = 1'b0;
    abort = 1'b0;
    xfer_start = 1'b0;
  endtask

  task automatic drive_job(job_cfg_t c, expect_t e);
    coreset = '0;
    coreset.base16 = 4'(c.base16);
    coreset.num_cce = CCE_CNT_W'(c.num_cce);
    coreset.duration = 2'(c.duration);
    coreset.interleaved = c.interleaved;
    coreset.bundle_size = c.interleaved ? 3'(c.bundle) : 3'd0;
    coreset.il_size = c.interleaved ? 3'(c.il_size) : 3'd0;
    coreset.shift_index = c.interleaved ? 9'(c.shift) : 9'd0;
    first_cce = CCE_W'(c.first_cce);
    global_cce = CCE_W'(16 * c.base16 + c.first_cce);
    al = al_e'(c.al_log2);
    cinit = CINIT_W'(c.cinit);
    pbch = c.pbch;
    v = V_W'(c.v);
    n_log2 = 4'(e.n_log2);
    mode = e.mode;
  endtask

  function automatic string describe(job_cfg_t c);
    if (c.pbch) begin
      return $sformatf("PBCH v=%0d N_ID=%0d cces=%0d base16=%0d first=%0d D=%0d il=%0d", c.v,
                       c.cinit, c.num_cce, c.base16, c.first_cce, c.duration, c.interleaved);
    end
    return $sformatf(
        "D=%0d il=%0d L=%0d R=%0d shift=%0d cces=%0d base16=%0d first=%0d AL=%0d A=%0d",
        c.duration,
        c.interleaved,
        c.bundle,
        c.il_size,
        c.shift,
        c.num_cce,
        c.base16,
        c.first_cce,
        1 << c.al_log2,
        c.a_bits
    );
  endfunction

  // one job from start to the last channel write; abort_at > 0 aborts after that many cycles
  task automatic run_job(job_cfg_t c, int abort_at);
    int cycles, regs, n;
    if (failure != "") return;
    drive_job(c, exp);
    failure = model_reference(c, coreset, exp);
    if (failure != "") begin
      failure = {failure, ": ", describe(c)};
      return;
    end
    grant_percent = c.grant_percent;
    granted_addr.delete();
    n = 1 << exp.n_log2;
    regs = 6 << c.al_log2;
    ch_lane_count = n / 32;
    for (int i = 0; i < MAX_N; i++) begin
      ch_count[i] = 0;
      ch_seen[i]  = 0;
    end
    ch_writes = 0;

    cycles = 0;
    while (!ready) begin
      @(negedge clk);
      if (++cycles > JOB_TIMEOUT) begin
        failure = {"ready never rose before ", describe(c)};
        return;
      end
    end
    drive_job(c, exp);
    start = 1'b1;
    @(negedge clk);
    start  = 1'b0;
    cycles = 0;
    while (!setup_done) begin
      @(negedge clk);
      cycles++;
      if (abort_at > 0 && cycles == abort_at) begin
        abort = 1'b1;
        @(negedge clk);
        abort = 1'b0;
        return;
      end
      if (cycles > JOB_TIMEOUT) begin
        failure = {"setup timed out: ", describe(c)};
        return;
      end
    end

    // address order and quality sums
    if (granted_addr.size() != regs) begin
      failure =
          $sformatf("%0d reg reads, expected %0d: %s", granted_addr.size(), regs, describe(c));
      return;
    end
    for (int i = 0; i < regs; i++) begin
      if (granted_addr[i] != exp.reg_addr[i]) begin
        failure = $sformatf(
            "reg read %0d at %0d, expected %0d: %s",
            i,
            granted_addr[i],
            exp.reg_addr[i],
            describe(
                c
            )
        );
        return;
      end
    end
    if (int'(abs_sum) != exp.abs_sum || int'(zero_count) != exp.zero_count ||
        int'(neg_count) != exp.neg_count || int'(sat_count) != exp.sat_count) begin
      failure = $sformatf(
          "sums %0d %0d %0d %0d, expected %0d %0d %0d %0d: %s",
          abs_sum,
          zero_count,
          neg_count,
          sat_count,
          exp.abs_sum,
          exp.zero_count,
          exp.neg_count,
          exp.sat_count,
          describe(
              c
          )
      );
      return;
    end

    // hold the finished setup a while, as a busy decode stage would
    repeat ($urandom_range(0, 20)) @(negedge clk);
    xfer_start = 1'b1;
    @(negedge clk);
    xfer_start = 1'b0;
    cycles = 0;
    while (!(ch_we && ch_last)) begin
      @(negedge clk);
      cycles++;
      if (abort_at < 0 && cycles == -abort_at) begin
        abort = 1'b1;
        @(negedge clk);
        abort = 1'b0;
        return;
      end
      if (cycles > JOB_TIMEOUT) begin
        failure = {"transfer timed out: ", describe(c)};
        return;
      end
    end
    @(negedge clk);

    if (ch_writes != NUM_SUBBLOCKS) begin
      failure = $sformatf("%0d channel writes, expected 32: %s", ch_writes, describe(c));
      return;
    end
    for (int i = 0; i < n; i++) begin
      if (ch_count[i] != 1) begin
        failure = $sformatf("code position %0d written %0d times: %s", i, ch_count[i], describe(c));
        return;
      end
      if (ch_seen[i] != exp.ch[i]) begin
        failure = $sformatf(
            "code position %0d is %0d, expected %0d (mode %s): %s",
            i,
            ch_seen[i],
            exp.ch[i],
            exp.mode.name(),
            describe(
                c
            )
        );
        return;
      end
    end
    jobs_run++;
    mode_seen[int'(exp.mode)]++;
  endtask

  // directed shapes, every al and mode boundary
  task automatic directed_jobs();
    int shapes[][5] = '{
        '{1, 0, 6, 1, 0},
        '{2, 0, 6, 1, 0},
        '{3, 0, 6, 1, 0},
        '{1, 1, 2, 2, 0},
        '{1, 1, 2, 3, 7},
        '{1, 1, 2, 6, 274},
        '{1, 1, 6, 2, 5},
        '{1, 1, 6, 3, 11},
        '{1, 1, 6, 6, 100},
        '{2, 1, 2, 2, 3},
        '{2, 1, 2, 3, 9},
        '{2, 1, 2, 6, 1},
        '{2, 1, 6, 2, 0},
        '{2, 1, 6, 6, 13},
        '{3, 1, 3, 2, 2},
        '{3, 1, 3, 3, 4},
        '{3, 1, 3, 6, 200},
        '{3, 1, 6, 3, 17},
        '{3, 1, 6, 6, 31}
    };
    // payload sizes on each side of K/E = 7/16 at AL1 and AL2, then one per al
    int sizes[5][] = '{'{1, 23, 24, 84}, '{20, 70, 71, 140}, '{140, 1}, '{57}, '{12}};
    for (int s = 0; s < shapes.size(); s++) begin
      for (int al_log2 = 0; al_log2 <= 4; al_log2++) begin
        foreach (sizes[al_log2][i]) begin
          job_cfg_t c;
          c.duration = shapes[s][0];
          c.interleaved = shapes[s][1] != 0;
          c.bundle = shapes[s][2];
          c.il_size = shapes[s][3];
          c.shift = shapes[s][4];
          c.num_cce = 48;
          c.base16 = 2;
          c.al_log2 = al_log2;
          c.first_cce = (48 - (1 << al_log2)) & ~((1 << al_log2) - 1);
          c.a_bits = sizes[al_log2][i];
          c.cinit = int'($urandom() & 32'h7fff_ffff);
          c.grant_percent = 60;
          c.pbch = 1'b0;
          c.v = 0;
          run_job(c, 0);
        end
      end
    end
  endtask

  // every hypothesis with N_ID 0, 1007 and a random one, on one and two-SSB cells
  task automatic directed_pbch_jobs();
    int ids[3] = '{0, 1007, 0};
    ids[2] = $urandom_range(1, 1006);
    foreach (ids[i]) begin
      for (int v = 0; v < 8; v++) begin
        job_cfg_t c = random_pbch_cfg(v, ids[i]);
        c.num_cce = (v % 2 == 0) ? 8 : 16;
        c.base16 = (v % 3 == 0) ? 15 : $urandom_range(0, 14);
        c.first_cce = (v % 4 == 3) ? 8 * (c.num_cce / 8 - 1) : 0;
        c.grant_percent = (v % 2 == 0) ? 100 : 50;
        run_job(c, 0);
        pbch_run++;
      end
    end
  endtask

  int unsigned seed;
  int pbch_run = 0;

  initial begin
    if (!$value$plusargs("UMT_SEED=%d", seed)) seed = 1;
    void'($urandom(seed));
    bank_bytes = new[BANK_REGS * LLRS_PER_REG];
    idle_inputs();
    drive_job(random_cfg(), exp);
    fill_bank(0);
    repeat (5) @(posedge clk);
    rst_n = 1'b1;
    @(posedge clk);

    directed_jobs();
    directed_pbch_jobs();

    for (int j = 0; j < RANDOM_JOBS && failure == ""; j++) begin
      job_cfg_t c;
      int abort_at;
      if (j % 50 == 0) fill_bank(j / 50 % 4);
      c = random_cfg();
      if (j % 2 == 1) begin
        c = random_pbch_cfg($urandom_range(0, 7), ($urandom_range(0, 3) == 0) ?
                            int'($urandom() & 32'h7fff_ffff) : $urandom_range(0, 1007));
        pbch_run++;
      end
      // skip pairs the scheduler would reject, K > E
      while (((c.a_bits > 12 ? c.a_bits : 12) + 24) > (108 << c.al_log2))
      c.a_bits = $urandom_range(1, 140);
      abort_at = 0;
      case ($urandom_range(
          0, 15
      ))
        0: abort_at = $urandom_range(1, 120);
        1: abort_at = -$urandom_range(1, 36);
        default: abort_at = 0;
      endcase
      run_job(c, abort_at);
    end

    if (failure == "" && (mode_seen[0] == 0 || mode_seen[1] == 0 || mode_seen[2] == 0))
      failure = "a rate-matching mode was never run";
    if (failure == "" && pbch_run < PBCH_JOBS) failure = "too few PBCH jobs ran";
    if (failure == "") begin
      $display("ratercv: %0d jobs checked (repetition %0d, puncturing %0d, shortening %0d)",
               jobs_run, mode_seen[0], mode_seen[1], mode_seen[2]);
      $display("ratercv: %0d of them PBCH jobs", pbch_run);
      $display("TEST ratercv PASSED");
    end else begin
      $display("TEST ratercv FAILED: %s", failure);
    end
    $finish;
  end

  initial begin
    #(2 * 4000000);
    $display("TEST ratercv FAILED: watchdog after %0d jobs", jobs_run);
    $finish;
  end

  umt_unit_guard #(
      .NAME("ratercv")
  ) u_guard ();
endmodule
