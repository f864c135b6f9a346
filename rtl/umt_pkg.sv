package umt_pkg;

  // build configuration
`ifdef UMT_BUILD_SMALL
  localparam int unsigned NUM_ENGINES = 1;
  localparam int unsigned NUM_CELLS = 2;
  localparam int unsigned NUM_PE = 32;
  localparam int unsigned NUM_DESC = 8;
  localparam int unsigned NUM_CAND = 64;
  localparam int unsigned NUM_DECODES = 64;
`else
  localparam int unsigned NUM_ENGINES = 4;
  localparam int unsigned NUM_CELLS = 8;
  localparam int unsigned NUM_PE = 64;
  localparam int unsigned NUM_DESC = 32;
  localparam int unsigned NUM_CAND = 256;
  localparam int unsigned NUM_DECODES = 256;
`endif

  localparam int unsigned LIST_SIZE = 8;
  localparam int unsigned NUM_RNTI = 16;
  localparam int unsigned NUM_RNTI_SETS = 16;
  localparam int unsigned MAX_SIZES = 2;

  // field widths fixed across builds so the register map and records match
  localparam int unsigned CELL_W = 3;
  localparam int unsigned DESC_W = 5;
  localparam int unsigned DESC_MASK_W = 1 << DESC_W;
  localparam int unsigned CAND_W = 8;
  localparam int unsigned CAND_CNT_W = 9;
  localparam int unsigned DEC_W = 8;
  localparam int unsigned ENG_W = 2;
  localparam int unsigned PATH_W = 3;
  localparam int unsigned RANK_W = 3;
  localparam int unsigned RNTI_W = 16;
  localparam int unsigned RNTI_IDX_W = 4;
  localparam int unsigned RNTI_SET_W = 4;
  localparam int unsigned CINIT_W = 31;
  localparam int unsigned SLOT_W = 16;
  localparam int unsigned SEQ_W = 16;

  // llr banks
  localparam int unsigned BANK_CCES = 256;
  localparam int unsigned CCE_W = 8;
  localparam int unsigned CCE_CNT_W = 9;
  localparam int unsigned REGS_PER_CCE = 6;
  localparam int unsigned RES_PER_REG = 9;
  localparam int unsigned LLRS_PER_REG = 18;
  localparam int unsigned LLRS_PER_CCE = 108;
  localparam int unsigned BANK_REGS = BANK_CCES * REGS_PER_CCE;
  localparam int unsigned REG_ADDR_W = 11;
  localparam int unsigned BEAT_LLRS = 16;
  localparam int unsigned LLR_W = 8;
  localparam int unsigned REG_WORD_W = LLRS_PER_REG * LLR_W;
  localparam int unsigned BEAT_W = BEAT_LLRS * LLR_W;
  localparam int unsigned REG_RD_LAT = 2;
  localparam int signed LLR_MAX = 127;

  // code parameters
  localparam int unsigned MIN_A = 1;
  localparam int unsigned MAX_A = 140;
  localparam int unsigned A_W = 8;
  localparam int unsigned CRC_W = 24;
  localparam int unsigned MIN_K = 36;
  localparam int unsigned MAX_K = 164;
  localparam int unsigned K_W = 8;
  localparam int unsigned MAX_N = 512;
  localparam int unsigned LOG_MAX_N = 9;
  localparam int unsigned N_IDX_W = 9;
  localparam int unsigned MAX_E = 2048;
  localparam int unsigned E_W = 12;
  localparam int unsigned NUM_SUBBLOCKS = 32;
  localparam int unsigned MAX_AL = 16;
  localparam int unsigned AL_W = 3;

  // pbch code and hypotheses
  localparam int unsigned PBCH_A = 32;
  localparam int unsigned PBCH_K = PBCH_A + CRC_W;
  localparam int unsigned PBCH_CCES = 8;
  localparam int unsigned PBCH_E = PBCH_CCES * LLRS_PER_CCE;
  localparam int unsigned NUM_V = 8;
  localparam int unsigned V_W = 3;
  localparam int unsigned V_MASK_W = NUM_V;
  localparam int unsigned PBCH_RESULT_W = 2;

  // scl arithmetic
  localparam int unsigned INT_LLR_W = 10;
  localparam int signed INT_LLR_MAX = 511;
  localparam int unsigned YSUM_W = 10;
  localparam int unsigned PM_W = 16;
  localparam int unsigned METRIC_W = 20;
  localparam int unsigned NODE_MAX_R1 = 32;
  localparam int unsigned NODE_MIN_SPC = 4;
  localparam int unsigned NODE_MAX_SPC = 32;
  localparam int unsigned NUM_FLIP_PATTERNS = 13;
  localparam int unsigned NODE_IDS = 2 * MAX_N;

  // llr quality sums over E received llrs
  localparam int unsigned ABS_SUM_W = 18;
  localparam int unsigned LLR_CNT_W = 11;

  // screen
  localparam int unsigned THRESH_W = 12;
  localparam int unsigned RELIAB_W = 8;
  localparam int unsigned SATFRAC_W = 6;

  // record ring
  localparam int unsigned REC_W = 256;
  localparam int unsigned REC_BYTES = REC_W / 8;
  localparam int unsigned AXI_ADDR_W = 40;
  localparam int unsigned AXI_DATA_W = 128;
  localparam int unsigned AXI_STRB_W = AXI_DATA_W / 8;
  localparam int unsigned AXI_ID_W = 1;
  localparam int unsigned RING_LOG2_MAX = 16;
  localparam int unsigned RING_IDX_W = RING_LOG2_MAX + 1;
  localparam int unsigned MAX_BURST_RECS = 4;

  // axi4-lite
  localparam int unsigned AXIL_ADDR_W = 16;
  localparam int unsigned AXIL_DATA_W = 32;

  localparam int unsigned COUNT_W = 16;

  // aggregation level as log2
  typedef enum logic [AL_W-1:0] {
    AL1 = 3'd0,
    AL2 = 3'd1,
    AL4 = 3'd2,
    AL8 = 3'd3,
    AL16 = 3'd4
  } al_e;

  localparam al_e PBCH_AL = AL8;

  // rate matching mode
  typedef enum logic [1:0] {
    RM_REPETITION = 2'd0,
    RM_PUNCTURING = 2'd1,
    RM_SHORTENING = 2'd2
  } rm_mode_e;

  // pruned tree node class
  typedef enum logic [2:0] {
    NC_SPLIT = 3'd0,
    NC_RATE0 = 3'd1,
    NC_REP = 3'd2,
    NC_RATE1 = 3'd3,
    NC_SPC = 3'd4,
    NC_INFO_LEAF = 3'd5
  } node_class_e;

  typedef enum logic [2:0] {
    REC_NONE = 3'd0,
    REC_DCI = 3'd1,
    REC_DTX = 3'd2,
    REC_SKIP = 3'd3,
    REC_ABORT = 3'd4,
    REC_SLOT_END = 3'd5,
    REC_PBCH = 3'd6
  } rec_type_e;

  typedef enum logic [3:0] {
    SKIP_NONE = 4'd0,
    SKIP_CCE_RANGE = 4'd1,
    SKIP_ALIGN = 4'd2,
    SKIP_CCE_MISSING = 4'd3,
    SKIP_A_RANGE = 4'd4,
    SKIP_K_GT_E = 4'd5,
    SKIP_EMPTY_SET = 4'd6,
    SKIP_LIST_FULL = 4'd7,
    SKIP_CLASS_BUDGET = 4'd8,
    SKIP_AL_INVALID = 4'd9,
    SKIP_CELL_OVERLAP = 4'd10,
    SKIP_CELL_MODE = 4'd11
  } skip_e;

  typedef enum logic [PBCH_RESULT_W-1:0] {
    PBCH_DECODED = 2'd0,
    PBCH_CRC_FAILED = 2'd1,
    PBCH_SCREENED_OUT = 2'd2
  } pbch_result_e;

  // where an aborted decode stood
  typedef enum logic [1:0] {
    ABORT_QUEUED = 2'd0,
    ABORT_SETUP = 2'd1,
    ABORT_DECODE = 2'd2
  } abort_stage_e;

  // sticky error status bits
  typedef enum logic [3:0] {
    ERR_TABLE_WR_ARMED = 4'd0,
    ERR_LATE_COMMIT = 4'd1,
    ERR_CORESET_COMMIT = 4'd2,
    ERR_CORESET_WR_ARMED = 4'd3,
    ERR_STREAM_RANGE = 4'd4,
    ERR_STREAM_OPEN_AT_TICK = 4'd5,
    ERR_STREAM_FRAMING = 4'd6,
    ERR_DESC_INVALID = 4'd7,
    ERR_LIST_FULL = 4'd8,
    ERR_ENUM_BUDGET = 4'd9,
    ERR_AXI_WRITE = 4'd10,
    ERR_OVERRUN = 4'd11,
    ERR_ENUM_DEADLINE = 4'd12,
    ERR_CELL_OVERLAP = 4'd13
  } err_e;
  localparam int unsigned NUM_ERR = 14;

  // register and table map (byte addresses)
  localparam logic [AXIL_ADDR_W-1:0] REG_ID = 16'h0000;
  localparam logic [AXIL_ADDR_W-1:0] REG_BUILD = 16'h0004;
  localparam logic [AXIL_ADDR_W-1:0] REG_CTRL = 16'h0008;
  localparam logic [AXIL_ADDR_W-1:0] REG_SLOT = 16'h000C;
  localparam logic [AXIL_ADDR_W-1:0] REG_COMMIT = 16'h0010;
  localparam logic [AXIL_ADDR_W-1:0] REG_CORESET_COMMIT = 16'h0014;
  localparam logic [AXIL_ADDR_W-1:0] REG_TABLE_STATUS = 16'h0018;
  localparam logic [AXIL_ADDR_W-1:0] REG_ERR_STATUS = 16'h0020;
  localparam logic [AXIL_ADDR_W-1:0] REG_ERR_FIRST = 16'h0024;
  localparam logic [AXIL_ADDR_W-1:0] REG_ABORT_COUNT = 16'h0028;
  localparam logic [AXIL_ADDR_W-1:0] REG_OVERRUN_COUNT = 16'h002C;
  localparam logic [AXIL_ADDR_W-1:0] REG_IRQ_STATUS = 16'h0030;
  localparam logic [AXIL_ADDR_W-1:0] REG_IRQ_ENABLE = 16'h0034;
  localparam logic [AXIL_ADDR_W-1:0] REG_SCREEN_THRESH = 16'h0040;
  localparam logic [AXIL_ADDR_W-1:0] REG_SCREEN_QUALITY = 16'h0044;
  localparam logic [AXIL_ADDR_W-1:0] REG_RING_BASE_LO = 16'h0050;
  localparam logic [AXIL_ADDR_W-1:0] REG_RING_BASE_HI = 16'h0054;
  localparam logic [AXIL_ADDR_W-1:0] REG_RING_SIZE = 16'h0058;
  localparam logic [AXIL_ADDR_W-1:0] REG_RING_WR_IDX = 16'h005C;
  localparam logic [AXIL_ADDR_W-1:0] REG_RING_RD_IDX = 16'h0060;
  localparam logic [AXIL_ADDR_W-1:0] REG_RING_IRQ_FILL = 16'h0064;
  localparam logic [AXIL_ADDR_W-1:0] REG_RING_ERR_IDX = 16'h0068;
  localparam logic [AXIL_ADDR_W-1:0] REG_RING_ISSUE_IDX = 16'h006C;
  localparam logic [AXIL_ADDR_W-1:0] CORESET_BASE = 16'h0800;
  localparam logic [AXIL_ADDR_W-1:0] DESC_BASE = 16'h1000;
  localparam logic [AXIL_ADDR_W-1:0] CAND_BASE = 16'h2000;
  localparam logic [AXIL_ADDR_W-1:0] RNTI_POOL_BASE = 16'h3000;
  localparam logic [AXIL_ADDR_W-1:0] RNTI_SET_BASE = 16'h3040;

  localparam logic [31:0] ID_VALUE = 32'h554D_5401;

  localparam logic [1:0] AXI_RESP_OKAY = 2'b00;
  localparam logic [1:0] AXI_RESP_SLVERR = 2'b10;

  typedef logic signed [LLR_W-1:0] llr_t;
  typedef logic signed [INT_LLR_W-1:0] int_llr_t;
  typedef logic signed [YSUM_W-1:0] ysum_t;
  typedef logic [PM_W-1:0] pm_t;
  typedef logic [METRIC_W-1:0] metric_t;
  typedef logic [SLOT_W-1:0] slot_t;
  typedef logic [RNTI_W-1:0] rnti_t;
  typedef logic [RING_IDX_W-1:0] ring_idx_t;
  typedef logic [REG_WORD_W-1:0] reg_word_t;

  // per-cell coreset registers and overlap drop flag, copied with the bank
  typedef struct packed {
    logic [3:0] base16;
    logic [CCE_CNT_W-1:0] num_cce;
    logic [1:0] duration;
    logic interleaved;
    logic [2:0] bundle_size;
    logic [2:0] il_size;
    logic [8:0] shift_index;
    logic pbch;
    logic overlap;
  } coreset_t;

  // the higher cell of every overlapping pair of configured cells
  function automatic logic [NUM_CELLS-1:0] overlapped_cells(coreset_t [NUM_CELLS-1:0] cells);
    logic [NUM_CELLS-1:0] dropped;
    logic [CCE_CNT_W:0] low_start;
    logic [CCE_CNT_W:0] low_end;
    logic [CCE_CNT_W:0] high_start;
    logic [CCE_CNT_W:0] high_end;
    dropped = '0;
    for (int unsigned high = 1; high < NUM_CELLS; high++) begin
      for (int unsigned low = 0; low < high; low++) begin
        low_start = (CCE_CNT_W + 1)'({cells[low].base16, 4'b0000});
        low_end = low_start + (CCE_CNT_W + 1)'(cells[low].num_cce);
        high_start = (CCE_CNT_W + 1)'({cells[high].base16, 4'b0000});
        high_end = high_start + (CCE_CNT_W + 1)'(cells[high].num_cce);
        if ((cells[low].num_cce != '0) && (cells[high].num_cce != '0) &&
            (low_start < high_end) && (high_start < low_end)) begin
          dropped[high] = 1'b1;
        end
      end
    end
    return dropped;
  endfunction

  // search-space descriptor
  typedef struct packed {
    logic valid;
    logic two_sizes;
    logic pbch;
    logic [CELL_W-1:0] cell_id;
    logic [RNTI_SET_W-1:0] rnti_set;
    logic [A_W-1:0] dci_size0;
    logic [A_W-1:0] dci_size1;
    logic [V_MASK_W-1:0] v_mask;
    logic [CINIT_W-1:0] cinit;
    logic [CAND_W-1:0] cand_first;
    logic [CAND_CNT_W-1:0] cand_count;
  } desc_t;

  // candidate table entry
  typedef struct packed {
    logic [CCE_W-1:0] first_cce;
    al_e al;
  } cand_t;

  typedef struct packed {
    logic valid;
    rnti_t value;
  } rnti_entry_t;

  // screen settings sampled per job at dispatch
  typedef struct packed {
    logic [THRESH_W-1:0] thresh;
    logic [7:0] min_mean;
    logic [7:0] zero_max;
    logic [7:0] bal_band;
    logic dtx_enable;
  } screen_cfg_t;

  // decode job, scheduler to engine
  typedef struct packed {
    slot_t slot;
    logic slot_parity;
    logic [DEC_W-1:0] dec_idx;
    logic [CELL_W-1:0] cell_id;
    logic [CCE_W-1:0] first_cce;
    logic [CCE_W-1:0] global_cce;
    al_e al;
    logic [A_W-1:0] dci_size;
    logic [CINIT_W-1:0] cinit;
    logic pbch;
    logic [V_W-1:0] v;
    logic [DESC_W-1:0] desc;
    logic [DESC_MASK_W-1:0] desc_mask;
    logic [NUM_RNTI-1:0] rnti_mask;
    logic [NUM_RNTI-1:0][DESC_W-1:0] rnti_owner;
    logic [NUM_RNTI-1:0] rnti_multi;
    logic [NUM_RNTI-1:0][RNTI_W-1:0] rnti_value;
    coreset_t coreset;
    screen_cfg_t screen;
    logic cce_zero_any;
    logic cce_sat_any;
  } job_t;

  // engine report to the scheduler
  typedef struct packed {
    logic aborted;
    abort_stage_e stage;
    logic slot_parity;
    logic [DEC_W-1:0] dec_idx;
  } report_t;

  // records, 256 bits, beat 0 is bits 127:0
  typedef struct packed {
    logic [SLOT_W-1:0] slot;
    logic [SEQ_W-1:0] seq;
    logic flag;
    rec_type_e rec_type;
  } rec_hdr_t;

  typedef struct packed {
    logic [CELL_W-1:0] cell_id;
    al_e al;
    logic [CCE_W-1:0] first_cce;
    logic [A_W-1:0] dci_size;
    logic [DESC_W-1:0] desc;
  } rec_cand_t;

  typedef struct packed {
    logic [MAX_A-1:0] payload;
    logic reserved;
    logic cce_sat_any;
    logic cce_zero_any;
    logic [SATFRAC_W-1:0] sat_frac;
    logic [RELIAB_W-1:0] reliability;
    logic [PM_W-1:0] metric;
    rnti_t rnti;
    logic [RNTI_IDX_W-1:0] rnti_idx;
    rec_cand_t cand;
    rec_hdr_t hdr;
  } rec_dci_t;

  typedef struct packed {
    logic [95:0] reserved;
    logic [DESC_MASK_W-1:0] desc_mask;
    logic [3:0] fail;
    logic crc_match;
    logic [LLR_CNT_W-1:0] neg_count;
    logic [LLR_CNT_W-1:0] zero_count;
    logic [ABS_SUM_W-1:0] abs_sum;
    metric_t metric;
    rec_cand_t cand;
    rec_hdr_t hdr;
  } rec_dtx_t;

  typedef struct packed {
    logic [175:0] reserved;
    logic [V_W-1:0] v;
    logic pbch;
    skip_e reason;
    logic [CAND_W-1:0] cand_idx;
    logic size_sel;
    rec_cand_t cand;
    rec_hdr_t hdr;
  } rec_skip_t;

  typedef struct packed {
    logic [138:0] reserved;
    logic [V_W-1:0] v;
    logic pbch;
    logic [DESC_MASK_W-1:0] desc_mask;
    logic [NUM_RNTI-1:0] rnti_mask;
    abort_stage_e stage;
    rec_cand_t cand;
    rec_hdr_t hdr;
  } rec_abort_t;

  typedef struct packed {
    logic [119:0] reserved;
    logic [9:0] pbchs;
    logic [9:0] merged;
    logic [7:0] flags;
    logic [7:0] overrun;
    logic [9:0] pairs;
    logic [9:0] aborts;
    logic [9:0] skips;
    logic [9:0] dtxs;
    logic [9:0] dcis;
    logic [9:0] decodes;
    logic [3:0] reserved_lo;
    rec_hdr_t hdr;
  } rec_slot_end_t;

  // pbch verdict, bits 159:63 laid out as in dtx
  typedef struct packed {
    logic [PBCH_A-1:0] payload;
    logic reserved_nid;
    logic [CINIT_W-1:0] n_id;
    logic [10:0] reserved_hi;
    logic [RELIAB_W-1:0] reliability;
    logic cce_sat_any;
    logic cce_zero_any;
    logic [SATFRAC_W-1:0] sat_frac;
    logic [V_W-1:0] v;
    pbch_result_e result;
    logic [DESC_MASK_W-1:0] desc_mask;
    logic [3:0] fail;
    logic reserved_lo;
    logic [LLR_CNT_W-1:0] neg_count;
    logic [LLR_CNT_W-1:0] zero_count;
    logic [ABS_SUM_W-1:0] abs_sum;
    metric_t metric;
    rec_cand_t cand;
    rec_hdr_t hdr;
  } rec_pbch_t;

  // slot-end flag bits
  localparam int unsigned SE_NO_TABLES = 0;
  localparam int unsigned SE_LATE_COMMIT = 1;
  localparam int unsigned SE_ENUM_DEADLINE = 2;
  localparam int unsigned SE_ENUM_BUDGET = 3;
  localparam int unsigned SE_DEADLINE = 4;

  typedef logic [REC_W-1:0] rec_t;

  // scheduler decode list entry and enumerated pair
  typedef struct packed {
    logic [CELL_W-1:0] cell_id;
    logic [CCE_W-1:0] first_cce;
    logic [CCE_W-1:0] global_cce;
    al_e al;
    logic [A_W-1:0] dci_size;
    logic [CINIT_W-1:0] cinit;
    logic pbch;
    logic [V_W-1:0] v;
    logic [DESC_W-1:0] desc;
    logic [NUM_RNTI-1:0] rnti_mask;
    logic cce_zero_any;
    logic cce_sat_any;
  } dec_entry_t;

  typedef struct packed {
    dec_entry_t entry;
    skip_e reason;
    logic [CAND_W-1:0] cand_idx;
    logic size_sel;
  } sched_pair_t;


  function automatic logic [LOG_MAX_N:0] al_cces(al_e al);
    return (LOG_MAX_N + 1)'(1'b1) << al;
  endfunction

  function automatic logic [E_W-1:0] al_e_bits(al_e al);
    return E_W'(LLRS_PER_CCE) << al;
  endfunction

endpackage
