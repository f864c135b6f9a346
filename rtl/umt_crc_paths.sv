module umt_crc_paths
  import umt_pkg::*;
  import umt_tables_pkg::*;
#(
    localparam int unsigned LANES = IL_ROW,
    localparam int unsigned LANE_W = $clog2(LANES),
    localparam int unsigned ROW_W = $clog2(IL_ROWS),
    localparam int unsigned TAKE_W = LANE_W + 1,
    localparam int unsigned PATTERN_W = 8
) (
    input  logic                               clk_i,
    input  logic                               rst_ni,
    input  logic                               start_i,
    input  logic [  LIST_SIZE-1:0][ MAX_K-1:0] surv_bits_i,
    input  logic                               prep_i,
    input  logic [      CRC_W-1:0]             leading_ones_i,
    input  logic                               k_valid_i,
    input  logic [      ROW_W-1:0]             k_row_i,
    input  logic [      LANES-1:0]             k_kept_i,
    input  logic [      LANES-1:0][LANE_W-1:0] k_prefix_i,
    input  logic [     TAKE_W-1:0]             k_take_i,
    input  logic [LANES*CRC_W-1:0]             k_column_i,
    input  logic [  PATTERN_W-1:0]             drop_i,
    input  logic [      MAX_A-1:0]             payload_mask_i,
    input  logic [     PATH_W-1:0]             payload_path_i,
    output logic [  LIST_SIZE-1:0][ CRC_W-1:0] syndrome_o,
    output logic [      MAX_A-1:0]             payload_o
);
  `include "umt_assert.svh"

  localparam int unsigned WINDOW = 2 * LANES;
  localparam int unsigned OFFSET_W = $clog2(WINDOW);

  // survivor bits taken in c' order, syndromes and c-order frames
  logic [LIST_SIZE-1:0][MAX_K-1:0] bits_q;
  logic [OFFSET_W-1:0] offset_q;
  logic [OFFSET_W-1:0] offset_sum;
  logic [LIST_SIZE-1:0][WINDOW-1:0] window;
  logic [LIST_SIZE-1:0][LANES-1:0] lane_bit;
  logic [LIST_SIZE-1:0][CRC_W-1:0] syndrome_q, syndrome_d;
  logic [LIST_SIZE-1:0][MAX_K-1:0] frame_q;

  assign offset_sum = offset_q + k_take_i;

  for (genvar path = 0; path < LIST_SIZE; path++) begin : g_window
    assign window[path] = bits_q[path][WINDOW-1:0];
  end

  always_comb begin
    for (int unsigned path = 0; path < LIST_SIZE; path++) begin
      syndrome_d[path] = syndrome_q[path];
      for (int unsigned lane = 0; lane < LANES; lane++) begin
        lane_bit[path][lane] = window[path][offset_q+OFFSET_W'(k_prefix_i[lane])];
        if (k_kept_i[lane] && lane_bit[path][lane]) begin
          syndrome_d[path] ^= k_column_i[lane*CRC_W+:CRC_W];
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (start_i) begin
      bits_q <= surv_bits_i;
    end else if (k_valid_i && offset_sum[OFFSET_W-1]) begin
      for (int unsigned path = 0; path < LIST_SIZE; path++) begin
        bits_q[path] <= bits_q[path] >> LANES;
      end
    end

    if (prep_i) begin
      for (int unsigned path = 0; path < LIST_SIZE; path++) begin
        syndrome_q[path] <= leading_ones_i;
      end
    end else if (k_valid_i) begin
      syndrome_q <= syndrome_d;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      offset_q <= '0;
    end else if (prep_i) begin
      offset_q <= '0;
    end else if (k_valid_i) begin
      offset_q <= {1'b0, offset_sum[OFFSET_W-2:0]};
    end
  end

  assign syndrome_o = syndrome_q;

  function automatic int unsigned pattern_entry(int unsigned entry);
    logic [LANES*PATTERN_W-1:0] row;
    row = il_pattern_row(ROW_W'(entry / LANES));
    return 32'(row[(entry%LANES)*PATTERN_W+:PATTERN_W]);
  endfunction

  // each pattern entry lands on a fixed frame bit, c_j at frame bit j + 164 - K
  for (genvar entry = 0; entry < MAX_K; entry++) begin : g_frame
    localparam int unsigned Row = entry / LANES;
    localparam int unsigned Lane = entry % LANES;
    localparam int unsigned Target = pattern_entry(entry);

    always_ff @(posedge clk_i) begin
      if (k_valid_i && (k_row_i == ROW_W'(Row))) begin
        for (int unsigned path = 0; path < LIST_SIZE; path++) begin
          frame_q[path][Target] <= lane_bit[path][Lane];
        end
      end
    end
  end

  // payload of one path in natural order, one cycle after its path
  always_ff @(posedge clk_i) begin
    payload_o <= MAX_A'(frame_q[payload_path_i] >> drop_i) & payload_mask_i;
  end

  `UMT_ASSERT(a_offset_in_window, k_valid_i |-> !offset_q[OFFSET_W-1])
  `UMT_ASSERT(a_no_prep_on_start, start_i |-> !prep_i)
  `UMT_ASSERT_KNOWN(a_k_valid_known, k_valid_i)

endmodule
