module umt_ram_1r1w #(
    parameter  int unsigned WIDTH  = 8,
    parameter  int unsigned DEPTH  = 16,
    localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              clk_i,
    input  logic              re_i,
    input  logic [ADDR_W-1:0] raddr_i,
    output logic [ WIDTH-1:0] rdata_o,
    input  logic              we_i,
    input  logic [ADDR_W-1:0] waddr_i,
    input  logic [ WIDTH-1:0] wdata_i
);
  `include "umt_assert.svh"

  localparam bit USE_MACRO = (WIDTH * DEPTH) > umt_ram_pkg::FLOP_MAX_BITS;

  if (!USE_MACRO) begin : g_flop
    logic [WIDTH-1:0] storage_q[DEPTH];
    logic [WIDTH-1:0] rdata_q;

    always_ff @(posedge clk_i) begin
      if (we_i) begin
        storage_q[waddr_i] <= wdata_i;
      end
      if (re_i) begin
        rdata_q <= storage_q[raddr_i];
      end
    end

    assign rdata_o = rdata_q;

  end else begin : g_macro
    localparam int unsigned MACRO = umt_ram_pkg::pick_macro_2p(WIDTH, DEPTH);
    localparam int unsigned MACRO_W = umt_ram_pkg::MACRO_2P_WIDTH[MACRO];
    localparam int unsigned MACRO_D = umt_ram_pkg::MACRO_2P_DEPTH[MACRO];
    localparam int unsigned MACRO_AW = $clog2(MACRO_D);
    localparam int unsigned COLS = umt_ram_pkg::ceil_div(WIDTH, MACRO_W);
    localparam int unsigned ROWS = umt_ram_pkg::ceil_div(DEPTH, MACRO_D);
    localparam int unsigned ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;
    localparam int unsigned FULL_AW = MACRO_AW + ROW_W;
    localparam int unsigned PAD_W = COLS * MACRO_W;

    logic [FULL_AW-1:0] full_raddr;
    logic [FULL_AW-1:0] full_waddr;
    logic [  ROW_W-1:0] read_row;
    logic [  ROW_W-1:0] write_row;
    logic [  ROW_W-1:0] read_row_q;
    logic [  PAD_W-1:0] wdata_pad;
    logic [  PAD_W-1:0] row_rdata  [ROWS];

    always_comb begin
      full_raddr = '0;
      full_raddr[ADDR_W-1:0] = raddr_i;
      full_waddr = '0;
      full_waddr[ADDR_W-1:0] = waddr_i;
      wdata_pad = '0;
      wdata_pad[WIDTH-1:0] = wdata_i;
    end

    assign read_row  = (ROWS > 1) ? full_raddr[FULL_AW-1-:ROW_W] : '0;
    assign write_row = (ROWS > 1) ? full_waddr[FULL_AW-1-:ROW_W] : '0;

    // tiles
    for (genvar r = 0; r < ROWS; r++) begin : g_row
      for (genvar c = 0; c < COLS; c++) begin : g_col
        umt_ram_macro_2p #(
            .MACRO(MACRO)
        ) u_tile (
            .clk_i(clk_i),
            .re_i(re_i && (read_row == ROW_W'(r))),
            .raddr_i(full_raddr[MACRO_AW-1:0]),
            .rdata_o(row_rdata[r][c*MACRO_W+:MACRO_W]),
            .we_i(we_i && (write_row == ROW_W'(r))),
            .waddr_i(full_waddr[MACRO_AW-1:0]),
            .wdata_i(wdata_pad[c*MACRO_W+:MACRO_W])
        );
      end
    end

    // read row select
    always_ff @(posedge clk_i) begin
      if (re_i) begin
        read_row_q <= read_row;
      end
    end

    assign rdata_o = row_rdata[read_row_q][WIDTH-1:0];

    `UMT_ASSERT_INIT(macro_fits, MACRO < umt_ram_pkg::NUM_MACRO_2P)
  end

  `UMT_ASSERT_INIT(depth_nonzero, DEPTH >= 1)
  `UMT_ASSERT_INIT(width_nonzero, WIDTH >= 1)
  `UMT_ASSERT_NORESET(raddr_in_range, re_i |-> (32'(raddr_i) < DEPTH))
  `UMT_ASSERT_NORESET(waddr_in_range, we_i |-> (32'(waddr_i) < DEPTH))

endmodule
