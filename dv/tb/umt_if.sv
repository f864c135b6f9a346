interface umt_axil_if (
    input logic clk,
    input logic rst_n
);
  logic                            awvalid;
  logic                            awready;
  logic [umt_pkg::AXIL_ADDR_W-1:0] awaddr;
  logic [                     2:0] awprot;
  logic                            wvalid;
  logic                            wready;
  logic [umt_pkg::AXIL_DATA_W-1:0] wdata;
  logic [                     3:0] wstrb;
  logic                            bvalid;
  logic                            bready;
  logic [                     1:0] bresp;
  logic                            arvalid;
  logic                            arready;
  logic [umt_pkg::AXIL_ADDR_W-1:0] araddr;
  logic [                     2:0] arprot;
  logic                            rvalid;
  logic                            rready;
  logic [umt_pkg::AXIL_DATA_W-1:0] rdata;
  logic [                     1:0] rresp;
endinterface

interface umt_axis_if (
    input logic clk,
    input logic rst_n
);
  logic                       tvalid;
  logic                       tready;
  logic [umt_pkg::BEAT_W-1:0] tdata;
  logic [                3:0] tuser;
  logic                       tlast;
endinterface

interface umt_axi_if (
    input logic clk,
    input logic rst_n
);
  logic                           awvalid;
  logic                           awready;
  logic [  umt_pkg::AXI_ID_W-1:0] awid;
  logic [umt_pkg::AXI_ADDR_W-1:0] awaddr;
  logic [                    7:0] awlen;
  logic [                    2:0] awsize;
  logic [                    1:0] awburst;
  logic [                    3:0] awcache;
  logic [                    2:0] awprot;
  logic                           wvalid;
  logic                           wready;
  logic [umt_pkg::AXI_DATA_W-1:0] wdata;
  logic [umt_pkg::AXI_STRB_W-1:0] wstrb;
  logic                           wlast;
  logic                           bvalid;
  logic                           bready;
  logic [  umt_pkg::AXI_ID_W-1:0] bid;
  logic [                    1:0] bresp;
endinterface

interface umt_slot_if (
    input logic clk,
    input logic rst_n
);
  logic slot_tick;
  logic irq;
endinterface
