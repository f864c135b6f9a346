module umt_ram_macro_2p #(
    parameter int unsigned MACRO = 0,
    localparam int unsigned WIDTH = umt_ram_pkg::MACRO_2P_WIDTH[MACRO],
    localparam int unsigned ADDR_W = $clog2(umt_ram_pkg::MACRO_2P_DEPTH[MACRO])
) (
    input  logic              clk_i,
    input  logic              re_i,
    input  logic [ADDR_W-1:0] raddr_i,
    output logic [ WIDTH-1:0] rdata_o,
    input  logic              we_i,
    input  logic [ADDR_W-1:0] waddr_i,
    input  logic [ WIDTH-1:0] wdata_i
);

  // the wrapper never masks, so every bit of a written word is enabled
  case (MACRO)
    0: begin : g_fakeregfile_32x46
      fakeregfile_32x46 u_macro (
          .rclk(clk_i),
          .wclk(clk_i),
          .ren_in(re_i),
          .raddr_in(raddr_i),
          .rdata_out(rdata_o),
          .wen_in(we_i),
          .waddr_in(waddr_i),
          .wdata_in(wdata_i),
          .wmask_in({WIDTH{1'b1}})
      );
    end
    1: begin : g_fakeregfile_64x64
      fakeregfile_64x64 u_macro (
          .rclk(clk_i),
          .wclk(clk_i),
          .ren_in(re_i),
          .raddr_in(raddr_i),
          .rdata_out(rdata_o),
          .wen_in(we_i),
          .waddr_in(waddr_i),
          .wdata_in(wdata_i),
          .wmask_in({WIDTH{1'b1}})
      );
    end
    default:
    begin : g_fakeregfile_128x64
      fakeregfile_128x64 u_macro (
          .rclk(clk_i),
          .wclk(clk_i),
          .ren_in(re_i),
          .raddr_in(raddr_i),
          .rdata_out(rdata_o),
          .wen_in(we_i),
          .waddr_in(waddr_i),
          .wdata_in(wdata_i),
          .wmask_in({WIDTH{1'b1}})
      );
    end
  endcase

endmodule
