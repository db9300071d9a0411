// Testbench bus interfaces
`include "ynk_defs.vh"

interface ynk_axi_if (
    input logic clk
);
  logic                         awvalid;
  logic                         awready;
  logic [`YNK_AXI_ID_WIDTH-1:0] awid;
  logic [  `YNK_ADDR_WIDTH-1:0] awaddr;
  logic [                  7:0] awlen;
  logic [                  2:0] awsize;
  logic [                  1:0] awburst;
  logic                         awlock;
  logic [                  3:0] awcache;
  logic [                  2:0] awprot;
  logic [                  3:0] awqos;
  logic [                  3:0] awregion;
  logic                         wvalid;
  logic                         wready;
  logic [  `YNK_DATA_WIDTH-1:0] wdata;
  logic [`YNK_DATA_WIDTH/8-1:0] wstrb;
  logic                         wlast;
  logic                         bvalid;
  logic                         bready;
  logic [`YNK_AXI_ID_WIDTH-1:0] bid;
  logic [                  1:0] bresp;
  logic                         arvalid;
  logic                         arready;
  logic [`YNK_AXI_ID_WIDTH-1:0] arid;
  logic [  `YNK_ADDR_WIDTH-1:0] araddr;
  logic [                  7:0] arlen;
  logic [                  2:0] arsize;
  logic [                  1:0] arburst;
  logic                         arlock;
  logic [                  3:0] arcache;
  logic [                  2:0] arprot;
  logic [                  3:0] arqos;
  logic [                  3:0] arregion;
  logic                         rvalid;
  logic                         rready;
  logic [`YNK_AXI_ID_WIDTH-1:0] rid;
  logic [  `YNK_DATA_WIDTH-1:0] rdata;
  logic [                  1:0] rresp;
  logic                         rlast;
endinterface

interface ynk_axis_if (
    input logic clk
);
  logic                         tvalid;
  logic                         tready;
  logic [  `YNK_DATA_WIDTH-1:0] tdata;
  logic [`YNK_DATA_WIDTH/8-1:0] tkeep;
  logic                         tlast;
  logic [       `YNK_TID_W-1:0] tid;
  logic [                  5:0] tdest;
  logic [     `YNK_TUSER_W-1:0] tuser;
endinterface

interface ynk_apb_if (
    input logic clk
);
  logic                       psel;
  logic                       penable;
  logic                       pwrite;
  logic [`YNK_APB_ADDR_W-1:0] paddr;
  logic [               31:0] pwdata;
  logic [                3:0] pstrb;
  logic [                2:0] pprot;
  logic                       pready;
  logic [               31:0] prdata;
  logic                       pslverr;
endinterface

interface ynk_ctl_if (
    input logic clk
);
  logic        rst_n;
  logic [63:0] tile_rst_n;
  logic [ 7:0] ctrl_rst_n;
  logic [63:0] fuse_disable;
endinterface
