module umt_ratercv_order
  import umt_pkg::*;
(
    input  logic                      clk_i,
    input  logic                      rst_ni,
    input  logic                      start_i,
    input  logic                      abort_i,
    input  coreset_t                  coreset_i,
    input  logic     [     CCE_W-1:0] first_cce_i,
    input  logic     [     CCE_W-1:0] global_cce_i,
    input  al_e                       al_i,
    output logic                      busy_o,
    output logic                      req_o,
    output logic     [REG_ADDR_W-1:0] addr_o,
    input  logic                      gnt_i
);
  `include "umt_assert.svh"

  localparam int unsigned MAX_BUNDLES = 48;
  localparam int unsigned BUNDLE_W = 6;
  localparam int unsigned BIDX_W = 10;
  localparam int unsigned DIV_STEPS = BIDX_W;
  localparam int unsigned NUM_DIV = 3;
  localparam int unsigned STEP_W = 4;
  localparam int unsigned REG_OFS_W = 7;
  localparam int unsigned GROUP = 8;
  localparam int unsigned NUM_GROUPS = MAX_BUNDLES / GROUP;
  localparam int unsigned GROUP_CNT_W = 4;

  // divider lanes
  localparam int unsigned DIV_START = 0;
  localparam int unsigned DIV_COLUMNS = 1;
  localparam int unsigned DIV_SHIFT = 2;

  typedef enum logic [2:0] {
    ST_IDLE,
    ST_DIVIDE,
    ST_INIT,
    ST_POSITION,
    ST_RANK,
    ST_EMIT
  } state_e;

  typedef logic [BIDX_W-1:0] bidx_t;

  state_e state_d, state_q;

  // job geometry
  logic [1:0] duration_q;
  logic [2:0] bundle_q;
  logic [2:0] il_size_q;
  logic [BUNDLE_W-1:0] num_bundles_q;
  bidx_t cell_bundles_q;
  logic [REG_ADDR_W-1:0] reg_base_q;

  logic [1:0] per_cce;
  bidx_t cell_bundles;
  bidx_t first_bundle;
  logic [BUNDLE_W-1:0] num_bundles;

  always_comb begin
    case (coreset_i.interleaved ? coreset_i.bundle_size : 3'd6)
      3'd2: per_cce = 2'd3;
      3'd3: per_cce = 2'd2;
      default: per_cce = 2'd1;
    endcase
    cell_bundles = (per_cce[1] ? bidx_t'(coreset_i.num_cce) << 1 : '0)
        + (per_cce[0] ? bidx_t'(coreset_i.num_cce) : '0);
    first_bundle = (per_cce[1] ? bidx_t'(first_cce_i) << 1 : '0)
        + (per_cce[0] ? bidx_t'(first_cce_i) : '0);
    num_bundles = BUNDLE_W'(per_cce) << al_i;
  end

  // restoring dividers for the interleaver start
  bidx_t div_num_q[NUM_DIV];
  bidx_t div_den_q[NUM_DIV];
  bidx_t div_quo_q[NUM_DIV];
  logic [BIDX_W:0] div_rem_q[NUM_DIV];
  logic [STEP_W-1:0] step_q;
  logic [BIDX_W+1:0] div_trial[NUM_DIV];
  logic [BIDX_W:0] div_shifted[NUM_DIV];

  always_comb begin
    for (int unsigned d = 0; d < NUM_DIV; d++) begin
      div_shifted[d] = {div_rem_q[d][BIDX_W-1:0], div_num_q[d][BIDX_W-1]};
      div_trial[d]   = {1'b0, div_shifted[d]} - {2'b0, div_den_q[d]};
    end
  end

  // bundle positions
  bidx_t il_columns_q;
  logic [2:0] row_q;
  bidx_t row_offset_q;
  bidx_t column_shift_q;
  logic [BUNDLE_W-1:0] bundle_idx_q;
  bidx_t position_q[MAX_BUNDLES];
  logic [BIDX_W:0] position_raw;
  logic [BIDX_W:0] position_wrap;
  bidx_t row_times_columns;

  assign position_raw  = {1'b0, row_offset_q} + {1'b0, column_shift_q};
  assign position_wrap = position_raw - {1'b0, cell_bundles_q};

  always_comb begin
    row_times_columns = '0;
    for (int unsigned b = 0; b < 3; b++) begin
      if (div_rem_q[DIV_START][b]) begin
        row_times_columns = row_times_columns + (div_quo_q[DIV_COLUMNS] << b);
      end
    end
  end

  // counting rank, three stages
  logic rank_issued_q;
  logic rank_valid1_q, rank_valid2_q;
  logic [BUNDLE_W-1:0] rank_bundle1_q, rank_bundle2_q, rank_bundle3_q;
  logic rank_valid3_q;
  bidx_t rank_key_q;
  logic [MAX_BUNDLES-1:0] rank_less_q;
  logic [NUM_GROUPS-1:0][GROUP_CNT_W-1:0] rank_group_q;
  logic [BUNDLE_W-1:0] rank_total;
  logic [NUM_GROUPS-1:0][GROUP_CNT_W-1:0] rank_group;
  logic [REG_OFS_W-1:0] order_q[MAX_BUNDLES];
  logic [REG_OFS_W-1:0] bundle_offset;

  always_comb begin
    for (int unsigned g = 0; g < NUM_GROUPS; g++) begin
      rank_group[g] = '0;
      for (int unsigned i = 0; i < GROUP; i++) begin
        rank_group[g] = rank_group[g] + GROUP_CNT_W'(rank_less_q[g*GROUP+i]);
      end
    end
    rank_total = '0;
    for (int unsigned g = 0; g < NUM_GROUPS; g++) begin
      rank_total = rank_total + BUNDLE_W'(rank_group_q[g]);
    end
  end

  always_comb begin
    case (bundle_q)
      3'd2: bundle_offset = REG_OFS_W'(rank_bundle3_q) << 1;
      3'd3: bundle_offset = (REG_OFS_W'(rank_bundle3_q) << 1) + REG_OFS_W'(rank_bundle3_q);
      default:
      bundle_offset = (REG_OFS_W'(rank_bundle3_q) << 2) + (REG_OFS_W'(rank_bundle3_q) << 1);
    endcase
  end

  // emit counters
  logic [1:0] symbol_q;
  logic [BUNDLE_W-1:0] emit_rank_q;
  logic [3:0] reg_in_bundle_q;
  logic req_q;
  logic [REG_ADDR_W-1:0] addr_q;
  logic emit_take;
  logic emit_last;
  logic [3:0] reg_next;
  logic bundle_last;
  logic rank_last;

  assign emit_take = (state_q == ST_EMIT) && (!req_q || gnt_i);
  assign reg_next = reg_in_bundle_q + 4'(duration_q);
  assign bundle_last = (reg_next >= 4'(bundle_q));
  assign rank_last = (emit_rank_q == num_bundles_q - 1'b1);
  assign emit_last = bundle_last && rank_last && (symbol_q == duration_q - 1'b1);

  // control
  always_comb begin
    state_d = state_q;
    case (state_q)
      ST_IDLE: begin
        if (start_i) begin
          state_d = ST_DIVIDE;
        end
      end
      ST_DIVIDE: begin
        if (step_q == STEP_W'(DIV_STEPS - 1)) begin
          state_d = ST_INIT;
        end
      end
      ST_INIT: begin
        state_d = ST_POSITION;
      end
      ST_POSITION: begin
        if (bundle_idx_q == num_bundles_q - 1'b1) begin
          state_d = ST_RANK;
        end
      end
      ST_RANK: begin
        if (rank_issued_q && !rank_valid1_q && !rank_valid2_q && !rank_valid3_q) begin
          state_d = ST_EMIT;
        end
      end
      ST_EMIT: begin
        if (emit_take && emit_last) begin
          state_d = ST_IDLE;
        end
      end
      default: state_d = ST_IDLE;
    endcase
    if (abort_i) begin
      state_d = ST_IDLE;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= ST_IDLE;
      step_q <= '0;
      bundle_idx_q <= '0;
      rank_issued_q <= 1'b0;
      rank_valid1_q <= 1'b0;
      rank_valid2_q <= 1'b0;
      rank_valid3_q <= 1'b0;
      symbol_q <= '0;
      emit_rank_q <= '0;
      reg_in_bundle_q <= '0;
      req_q <= 1'b0;
    end else begin
      state_q <= state_d;

      if (state_q == ST_DIVIDE) begin
        step_q <= step_q + 1'b1;
      end else begin
        step_q <= '0;
      end

      if ((state_q == ST_POSITION || state_q == ST_RANK) && !rank_issued_q) begin
        bundle_idx_q <= (bundle_idx_q == num_bundles_q - 1'b1) ? '0 : bundle_idx_q + 1'b1;
      end else if (state_q != ST_RANK) begin
        bundle_idx_q <= '0;
      end

      if (state_q == ST_RANK && bundle_idx_q == num_bundles_q - 1'b1) begin
        rank_issued_q <= 1'b1;
      end else if (state_q != ST_RANK) begin
        rank_issued_q <= 1'b0;
      end

      rank_valid1_q <= (state_q == ST_RANK) && !rank_issued_q;
      rank_valid2_q <= rank_valid1_q;
      rank_valid3_q <= rank_valid2_q;

      if (state_q != ST_EMIT) begin
        symbol_q <= '0;
        emit_rank_q <= '0;
        reg_in_bundle_q <= '0;
      end else if (emit_take) begin
        if (!bundle_last) begin
          reg_in_bundle_q <= reg_next;
        end else if (!rank_last) begin
          reg_in_bundle_q <= 4'(symbol_q);
          emit_rank_q <= emit_rank_q + 1'b1;
        end else begin
          reg_in_bundle_q <= 4'(symbol_q) + 1'b1;
          emit_rank_q <= '0;
          symbol_q <= symbol_q + 1'b1;
        end
      end

      if (abort_i) begin
        req_q <= 1'b0;
      end else if (emit_take) begin
        req_q <= 1'b1;
      end else if (gnt_i) begin
        req_q <= 1'b0;
      end

      if (abort_i) begin
        rank_valid1_q <= 1'b0;
        rank_valid2_q <= 1'b0;
        rank_valid3_q <= 1'b0;
      end
    end
  end

  // job geometry and dividers
  always_ff @(posedge clk_i) begin
    if (state_q == ST_IDLE && start_i) begin
      duration_q <= (coreset_i.duration == 2'd0) ? 2'd1 : coreset_i.duration;
      bundle_q <= coreset_i.interleaved ? coreset_i.bundle_size : 3'd6;
      il_size_q <= coreset_i.interleaved ? coreset_i.il_size : 3'd1;
      num_bundles_q <= num_bundles;
      cell_bundles_q <= cell_bundles;
      reg_base_q <= (REG_ADDR_W'(global_cce_i) << 2) + (REG_ADDR_W'(global_cce_i) << 1);

      div_num_q[DIV_START] <= first_bundle;
      div_den_q[DIV_START] <= coreset_i.interleaved ? bidx_t'(coreset_i.il_size) : bidx_t'(1);
      div_num_q[DIV_COLUMNS] <= cell_bundles;
      div_den_q[DIV_COLUMNS] <= coreset_i.interleaved ? bidx_t'(coreset_i.il_size) : bidx_t'(1);
      div_num_q[DIV_SHIFT] <= coreset_i.interleaved ? bidx_t'(coreset_i.shift_index) : '0;
      div_den_q[DIV_SHIFT] <= cell_bundles;
      for (int unsigned d = 0; d < NUM_DIV; d++) begin
        div_rem_q[d] <= '0;
        div_quo_q[d] <= '0;
      end
    end else if (state_q == ST_DIVIDE) begin
      for (int unsigned d = 0; d < NUM_DIV; d++) begin
        div_num_q[d] <= div_num_q[d] << 1;
        if (!div_trial[d][BIDX_W+1]) begin
          div_rem_q[d] <= div_trial[d][BIDX_W:0];
          div_quo_q[d] <= {div_quo_q[d][BIDX_W-2:0], 1'b1};
        end else begin
          div_rem_q[d] <= div_shifted[d];
          div_quo_q[d] <= {div_quo_q[d][BIDX_W-2:0], 1'b0};
        end
      end
    end
  end

  // bundle positions, one per cycle: f = (r C + c + shift) mod bundles
  always_ff @(posedge clk_i) begin
    if (state_q == ST_INIT) begin
      il_columns_q <= div_quo_q[DIV_COLUMNS];
      row_q <= div_rem_q[DIV_START][2:0];
      row_offset_q <= row_times_columns;
      column_shift_q <= div_quo_q[DIV_START] + bidx_t'(div_rem_q[DIV_SHIFT]);
    end else if (state_q == ST_POSITION) begin
      position_q[bundle_idx_q] <= position_wrap[BIDX_W] ? position_raw[BIDX_W-1:0]
          : position_wrap[BIDX_W-1:0];
      if (row_q == il_size_q - 1'b1) begin
        row_q <= '0;
        row_offset_q <= '0;
        column_shift_q <= column_shift_q + 1'b1;
      end else begin
        row_q <= row_q + 1'b1;
        row_offset_q <= row_offset_q + il_columns_q;
      end
    end
  end

  // rank of each bundle among the candidate's bundles
  always_ff @(posedge clk_i) begin
    rank_bundle1_q <= bundle_idx_q;
    rank_key_q <= position_q[bundle_idx_q];
    rank_bundle2_q <= rank_bundle1_q;
    rank_bundle3_q <= rank_bundle2_q;
    rank_group_q <= rank_group;
    if (rank_valid3_q) begin
      order_q[rank_total] <= bundle_offset;
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned j = 0; j < MAX_BUNDLES; j++) begin
      rank_less_q[j] <= (BUNDLE_W'(j) < num_bundles_q) && (position_q[j] < rank_key_q);
    end
  end

  // address register, held until granted
  always_ff @(posedge clk_i) begin
    if (emit_take) begin
      addr_q <= reg_base_q + REG_ADDR_W'(order_q[emit_rank_q]) + REG_ADDR_W'(reg_in_bundle_q);
    end
  end

  // the bank address already holds the cell base, and a dropped cell gets no job
  logic unused_fields;
  assign unused_fields = ^{coreset_i.base16, coreset_i.pbch, coreset_i.overlap};

  assign busy_o = (state_q != ST_IDLE) || req_q;
  assign req_o = req_q;
  assign addr_o = addr_q;

  `UMT_ASSERT_KNOWN(start_known, start_i)
  `UMT_ASSERT_KNOWN(gnt_known, gnt_i)
  `UMT_ASSERT(start_only_idle, start_i |-> state_q == ST_IDLE)
  `UMT_ASSERT(gnt_only_on_req, gnt_i |-> req_q)
  `UMT_ASSERT(req_held_until_gnt, req_q && !gnt_i && !abort_i |=> req_q && $stable(addr_q))
  `UMT_ASSERT(bundles_in_range, state_q != ST_IDLE |-> num_bundles_q <= BUNDLE_W'(MAX_BUNDLES))
  `UMT_ASSERT_KNOWN(addr_known, req_q ? addr_q : '0)

endmodule
