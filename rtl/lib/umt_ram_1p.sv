module umt_ram_1p #(
    parameter  int unsigned WIDTH  = 8,
    parameter  int unsigned DEPTH  = 16,
    localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              clk_i,
    input  logic              req_i,
    input  logic              we_i,
    input  logic [ADDR_W-1:0] addr_i,
    input  logic [ WIDTH-1:0] wdata_i,
    output logic [ WIDTH-1:0] rdata_o
);
  `include "umt_assert.svh"

  localparam bit USE_MACRO = (WIDTH * DEPTH) > umt_ram_pkg::FLOP_MAX_BITS;

  if (!USE_MACRO) begin : g_flop
    logic [WIDTH-1:0] storage_q[DEPTH];
    logic [WIDTH-1:0] rdata_q;

    always_ff @(posedge clk_i) begin
      if (req_i && we_i) begin
        storage_q[addr_i] <= wdata_i;
      end
      if (req_i && !we_i) begin
        rdata_q <= storage_q[addr_i];
      end
    end

    assign rdata_o = rdata_q;

  end else begin : g_macro
    localparam int unsigned MACRO = umt_ram_pkg::pick_macro_1p(WIDTH, DEPTH);
    localparam int unsigned MACRO_W = umt_ram_pkg::MACRO_1P_WIDTH[MACRO];
    localparam int unsigned MACRO_D = umt_ram_pkg::MACRO_1P_DEPTH[MACRO];
    localparam int unsigned MACRO_AW = $clog2(MACRO_D);
    localparam int unsigned COLS = umt_ram_pkg::ceil_div(WIDTH, MACRO_W);
    localparam int unsigned ROWS = umt_ram_pkg::ceil_div(DEPTH, MACRO_D);
    localparam int unsigned ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;
    localparam int unsigned FULL_AW = MACRO_AW + ROW_W;
    localparam int unsigned PAD_W = COLS * MACRO_W;

    logic [FULL_AW-1:0] full_addr;
    logic [  ROW_W-1:0] row;
    logic [  ROW_W-1:0] read_row_q;
    logic [  PAD_W-1:0] wdata_pad;
    logic [  PAD_W-1:0] row_rdata  [ROWS];

    always_comb begin
      full_addr = '0;
      full_addr[ADDR_W-1:0] = addr_i;
      wdata_pad = '0;
      wdata_pad[WIDTH-1:0] = wdata_i;
    end

    assign row = (ROWS > 1) ? full_addr[FULL_AW-1-:ROW_W] : '0;

    // tiles
    for (genvar r = 0; r < ROWS; r++) begin : g_row
      for (genvar c = 0; c < COLS; c++) begin : g_col
        umt_ram_macro_1p #(
            .MACRO(MACRO)
        ) u_tile (
            .clk_i(clk_i),
            .ce_i(req_i && (row == ROW_W'(r))),
            .we_i(we_i),
            .addr_i(full_addr[MACRO_AW-1:0]),
            .wdata_i(wdata_pad[c*MACRO_W+:MACRO_W]),
            .rdata_o(row_rdata[r][c*MACRO_W+:MACRO_W])
        );
      end
    end

    // read row select
    always_ff @(posedge clk_i) begin
      if (req_i && !we_i) begin
        read_row_q <= row;
      end
    end

    assign rdata_o = row_rdata[read_row_q][WIDTH-1:0];

    `UMT_ASSERT_INIT(macro_fits, MACRO < umt_ram_pkg::NUM_MACRO_1P)
  end

  `UMT_ASSERT_INIT(depth_nonzero, DEPTH >= 1)
  `UMT_ASSERT_INIT(width_nonzero, WIDTH >= 1)
  `UMT_ASSERT_NORESET(addr_in_range, req_i |-> (32'(addr_i) < DEPTH))

endmodule
