module umt_regs_axil
  import umt_pkg::*;
(
    input  logic                     clk_i,
    input  logic                     rst_ni,
    input  logic                     s_axil_awvalid_i,
    output logic                     s_axil_awready_o,
    input  logic [  AXIL_ADDR_W-1:0] s_axil_awaddr_i,
    input  logic                     s_axil_wvalid_i,
    output logic                     s_axil_wready_o,
    input  logic [  AXIL_DATA_W-1:0] s_axil_wdata_i,
    input  logic [AXIL_DATA_W/8-1:0] s_axil_wstrb_i,
    output logic                     s_axil_bvalid_o,
    input  logic                     s_axil_bready_i,
    output logic [              1:0] s_axil_bresp_o,
    input  logic                     s_axil_arvalid_i,
    output logic                     s_axil_arready_o,
    input  logic [  AXIL_ADDR_W-1:0] s_axil_araddr_i,
    output logic                     s_axil_rvalid_o,
    input  logic                     s_axil_rready_i,
    output logic [  AXIL_DATA_W-1:0] s_axil_rdata_o,
    output logic [              1:0] s_axil_rresp_o,
    output logic                     wr_fire_o,
    output logic [  AXIL_ADDR_W-1:0] wr_addr_o,
    output logic [  AXIL_DATA_W-1:0] wr_data_o,
    output logic                     wr_strb_full_o,
    input  logic                     wr_error_i,
    output logic [  AXIL_ADDR_W-1:0] rd_addr_o,
    input  logic [  AXIL_DATA_W-1:0] rd_data_i,
    input  logic                     rd_error_i
);
  `include "umt_assert.svh"

  localparam int unsigned STRB_W = AXIL_DATA_W / 8;

  // Address and data are copied into flops while the master holds them valid, and the handshake
  // completes one cycle later from the copies, so no input port reaches the table decode or the
  // read mux in the same cycle.
  logic aw_held_q;
  logic w_held_q;
  logic ar_held_q;
  logic [AXIL_ADDR_W-1:0] aw_addr_q;
  logic [AXIL_DATA_W-1:0] w_data_q;
  logic [STRB_W-1:0] w_strb_q;
  logic [AXIL_ADDR_W-1:0] ar_addr_q;
  logic bvalid_q;
  logic [1:0] bresp_q;
  logic rd_wait_q;
  logic rvalid_q;
  logic [1:0] rresp_q;
  logic [AXIL_DATA_W-1:0] rdata_q;
  logic wr_fire;
  logic rd_fire;

  assign wr_fire = aw_held_q && w_held_q && !bvalid_q;
  assign rd_fire = ar_held_q && !rd_wait_q && !rvalid_q;

  // write channel
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aw_held_q <= 1'b0;
      w_held_q  <= 1'b0;
      bvalid_q  <= 1'b0;
      bresp_q   <= AXI_RESP_OKAY;
    end else begin
      if (wr_fire) begin
        aw_held_q <= 1'b0;
      end else if (s_axil_awvalid_i) begin
        aw_held_q <= 1'b1;
      end

      if (wr_fire) begin
        w_held_q <= 1'b0;
      end else if (s_axil_wvalid_i) begin
        w_held_q <= 1'b1;
      end

      if (wr_fire) begin
        bvalid_q <= 1'b1;
        bresp_q  <= wr_error_i ? AXI_RESP_SLVERR : AXI_RESP_OKAY;
      end else if (s_axil_bready_i) begin
        bvalid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (!aw_held_q) begin
      aw_addr_q <= s_axil_awaddr_i;
    end
    if (!w_held_q) begin
      w_data_q <= s_axil_wdata_i;
      w_strb_q <= s_axil_wstrb_i;
    end
  end

  // read channel
  // The read word and its error come from the state of the AR handshake cycle and arrive one
  // cycle later, because the tables register their read entries.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ar_held_q <= 1'b0;
      rd_wait_q <= 1'b0;
      rvalid_q  <= 1'b0;
      rresp_q   <= AXI_RESP_OKAY;
      rdata_q   <= '0;
    end else begin
      if (rd_fire) begin
        ar_held_q <= 1'b0;
      end else if (s_axil_arvalid_i) begin
        ar_held_q <= 1'b1;
      end

      rd_wait_q <= rd_fire;

      if (rd_wait_q) begin
        rvalid_q <= 1'b1;
        rresp_q  <= rd_error_i ? AXI_RESP_SLVERR : AXI_RESP_OKAY;
        rdata_q  <= rd_error_i ? '0 : rd_data_i;
      end else if (s_axil_rready_i) begin
        rvalid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (!ar_held_q) begin
      ar_addr_q <= s_axil_araddr_i;
    end
  end

  assign s_axil_awready_o = wr_fire;
  assign s_axil_wready_o = wr_fire;
  assign s_axil_bvalid_o = bvalid_q;
  assign s_axil_bresp_o = bresp_q;
  assign s_axil_arready_o = rd_fire;
  assign s_axil_rvalid_o = rvalid_q;
  assign s_axil_rresp_o = rresp_q;
  assign s_axil_rdata_o = rdata_q;

  assign wr_fire_o = wr_fire;
  assign wr_addr_o = aw_addr_q;
  assign wr_data_o = w_data_q;
  assign wr_strb_full_o = &w_strb_q;
  assign rd_addr_o = ar_addr_q;

  // master side of the handshakes
  `UMT_ASSERT(aw_held_valid, aw_held_q |-> s_axil_awvalid_i)
  `UMT_ASSERT(aw_held_stable, aw_held_q |-> (s_axil_awaddr_i == aw_addr_q))
  `UMT_ASSERT(w_held_valid, w_held_q |-> s_axil_wvalid_i)
  `UMT_ASSERT(w_held_stable, w_held_q |-> (s_axil_wdata_i == w_data_q))
  `UMT_ASSERT(ar_held_valid, ar_held_q |-> s_axil_arvalid_i)
  `UMT_ASSERT(ar_held_stable, ar_held_q |-> (s_axil_araddr_i == ar_addr_q))

  // slave side of the handshakes
  `UMT_ASSERT(b_hold, bvalid_q && !s_axil_bready_i |=> bvalid_q && $stable(bresp_q))
  `UMT_ASSERT(r_hold, rvalid_q && !s_axil_rready_i |=> rvalid_q && $stable(rdata_q) && $stable
                      (rresp_q))
  `UMT_ASSERT(aw_w_together, s_axil_awready_o == s_axil_wready_o)
  `UMT_ASSERT(one_write_outstanding, wr_fire |-> !bvalid_q)
  `UMT_ASSERT(one_read_outstanding, rd_fire |-> !rd_wait_q && !rvalid_q)
  `UMT_ASSERT(read_word_follows, rd_wait_q |=> rvalid_q)
  `UMT_ASSERT_KNOWN(bvalid_known, s_axil_bvalid_o)
  `UMT_ASSERT_KNOWN(rvalid_known, s_axil_rvalid_o)

  `UMT_COVER(write_aw_first, s_axil_awvalid_i && !s_axil_wvalid_i && !aw_held_q)
  `UMT_COVER(write_w_first, s_axil_wvalid_i && !s_axil_awvalid_i && !w_held_q)
  `UMT_COVER(read_write_same_cycle, wr_fire && rd_fire)

endmodule
