// Yankton-NoC top level
`include "ynk_defs.vh"

module ynk_noc_top #(
    parameter MESH_X       = `YNK_MESH_X,
    parameter MESH_Y       = `YNK_MESH_Y,
    parameter FLIT_WIDTH   = `YNK_FLIT_WIDTH,
    parameter DATA_WIDTH   = `YNK_DATA_WIDTH,
    parameter ADDR_WIDTH   = `YNK_ADDR_WIDTH,
    parameter AXI_ID_WIDTH = `YNK_AXI_ID_WIDTH,
    parameter VC_DEPTH     = `YNK_VC_DEPTH,
    parameter RETRY_DEPTH  = `YNK_RETRY_DEPTH,
    parameter TNI_ENTRIES  = `YNK_TNI_ENTRIES,
    parameter XNI_ENTRIES  = `YNK_XNI_ENTRIES,
    parameter XID_WIDTH    = $clog2(XNI_ENTRIES)
) (
    input wire clk,
    input wire rst_n,
    input wire [MESH_X*MESH_Y-1:0] tile_rst_n,
    input wire [MESH_Y-1:0] ctrl_rst_n,
    input wire [MESH_X*MESH_Y-1:0] fuse_disable,

    // Tile AXI4 slaves
    input wire [MESH_X*MESH_Y-1:0] s_axi_awvalid,
    output wire [MESH_X*MESH_Y-1:0] s_axi_awready,
    input wire [MESH_X*MESH_Y*AXI_ID_WIDTH-1:0] s_axi_awid,
    input wire [MESH_X*MESH_Y*ADDR_WIDTH-1:0] s_axi_awaddr,
    input wire [MESH_X*MESH_Y*8-1:0] s_axi_awlen,
    input wire [MESH_X*MESH_Y*3-1:0] s_axi_awsize,
    input wire [MESH_X*MESH_Y*2-1:0] s_axi_awburst,
    input wire [MESH_X*MESH_Y-1:0] s_axi_awlock,
    input wire [MESH_X*MESH_Y*4-1:0] s_axi_awcache,
    input wire [MESH_X*MESH_Y*3-1:0] s_axi_awprot,
    input wire [MESH_X*MESH_Y*4-1:0] s_axi_awqos,
    input wire [MESH_X*MESH_Y*4-1:0] s_axi_awregion,
    input wire [MESH_X*MESH_Y-1:0] s_axi_wvalid,
    output wire [MESH_X*MESH_Y-1:0] s_axi_wready,
    input wire [MESH_X*MESH_Y*DATA_WIDTH-1:0] s_axi_wdata,
    input wire [MESH_X*MESH_Y*DATA_WIDTH/8-1:0] s_axi_wstrb,
    input wire [MESH_X*MESH_Y-1:0] s_axi_wlast,
    output wire [MESH_X*MESH_Y-1:0] s_axi_bvalid,
    input wire [MESH_X*MESH_Y-1:0] s_axi_bready,
    output wire [MESH_X*MESH_Y*AXI_ID_WIDTH-1:0] s_axi_bid,
    output wire [MESH_X*MESH_Y*2-1:0] s_axi_bresp,
    input wire [MESH_X*MESH_Y-1:0] s_axi_arvalid,
    output wire [MESH_X*MESH_Y-1:0] s_axi_arready,
    input wire [MESH_X*MESH_Y*AXI_ID_WIDTH-1:0] s_axi_arid,
    input wire [MESH_X*MESH_Y*ADDR_WIDTH-1:0] s_axi_araddr,
    input wire [MESH_X*MESH_Y*8-1:0] s_axi_arlen,
    input wire [MESH_X*MESH_Y*3-1:0] s_axi_arsize,
    input wire [MESH_X*MESH_Y*2-1:0] s_axi_arburst,
    input wire [MESH_X*MESH_Y-1:0] s_axi_arlock,
    input wire [MESH_X*MESH_Y*4-1:0] s_axi_arcache,
    input wire [MESH_X*MESH_Y*3-1:0] s_axi_arprot,
    input wire [MESH_X*MESH_Y*4-1:0] s_axi_arqos,
    input wire [MESH_X*MESH_Y*4-1:0] s_axi_arregion,
    output wire [MESH_X*MESH_Y-1:0] s_axi_rvalid,
    input wire [MESH_X*MESH_Y-1:0] s_axi_rready,
    output wire [MESH_X*MESH_Y*AXI_ID_WIDTH-1:0] s_axi_rid,
    output wire [MESH_X*MESH_Y*DATA_WIDTH-1:0] s_axi_rdata,
    output wire [MESH_X*MESH_Y*2-1:0] s_axi_rresp,
    output wire [MESH_X*MESH_Y-1:0] s_axi_rlast,

    // C_REQ streams from the tiles
    input wire [MESH_X*MESH_Y-1:0] s_creq_tvalid,
    output wire [MESH_X*MESH_Y-1:0] s_creq_tready,
    input wire [MESH_X*MESH_Y*DATA_WIDTH-1:0] s_creq_tdata,
    input wire [MESH_X*MESH_Y*DATA_WIDTH/8-1:0] s_creq_tkeep,
    input wire [MESH_X*MESH_Y-1:0] s_creq_tlast,
    input wire [MESH_X*MESH_Y*`YNK_TID_W-1:0] s_creq_tid,
    input wire [MESH_X*MESH_Y*`YNK_TILE_W-1:0] s_creq_tdest,
    input wire [MESH_X*MESH_Y*`YNK_TUSER_W-1:0] s_creq_tuser,

    // C_REQ streams to the tiles
    output wire [MESH_X*MESH_Y-1:0] m_creq_tvalid,
    input wire [MESH_X*MESH_Y-1:0] m_creq_tready,
    output wire [MESH_X*MESH_Y*DATA_WIDTH-1:0] m_creq_tdata,
    output wire [MESH_X*MESH_Y*DATA_WIDTH/8-1:0] m_creq_tkeep,
    output wire [MESH_X*MESH_Y-1:0] m_creq_tlast,
    output wire [MESH_X*MESH_Y*`YNK_TID_W-1:0] m_creq_tid,
    output wire [MESH_X*MESH_Y*`YNK_TILE_W-1:0] m_creq_tdest,
    output wire [MESH_X*MESH_Y*`YNK_TUSER_W-1:0] m_creq_tuser,

    // C_SNP streams from the tiles
    input wire [MESH_X*MESH_Y-1:0] s_csnp_tvalid,
    output wire [MESH_X*MESH_Y-1:0] s_csnp_tready,
    input wire [MESH_X*MESH_Y*DATA_WIDTH-1:0] s_csnp_tdata,
    input wire [MESH_X*MESH_Y*DATA_WIDTH/8-1:0] s_csnp_tkeep,
    input wire [MESH_X*MESH_Y-1:0] s_csnp_tlast,
    input wire [MESH_X*MESH_Y*`YNK_TID_W-1:0] s_csnp_tid,
    input wire [MESH_X*MESH_Y*`YNK_TILE_W-1:0] s_csnp_tdest,
    input wire [MESH_X*MESH_Y*`YNK_TUSER_W-1:0] s_csnp_tuser,

    // C_SNP streams to the tiles
    output wire [MESH_X*MESH_Y-1:0] m_csnp_tvalid,
    input wire [MESH_X*MESH_Y-1:0] m_csnp_tready,
    output wire [MESH_X*MESH_Y*DATA_WIDTH-1:0] m_csnp_tdata,
    output wire [MESH_X*MESH_Y*DATA_WIDTH/8-1:0] m_csnp_tkeep,
    output wire [MESH_X*MESH_Y-1:0] m_csnp_tlast,
    output wire [MESH_X*MESH_Y*`YNK_TID_W-1:0] m_csnp_tid,
    output wire [MESH_X*MESH_Y*`YNK_TILE_W-1:0] m_csnp_tdest,
    output wire [MESH_X*MESH_Y*`YNK_TUSER_W-1:0] m_csnp_tuser,

    // C_RSP streams from the tiles
    input wire [MESH_X*MESH_Y-1:0] s_crsp_tvalid,
    output wire [MESH_X*MESH_Y-1:0] s_crsp_tready,
    input wire [MESH_X*MESH_Y*DATA_WIDTH-1:0] s_crsp_tdata,
    input wire [MESH_X*MESH_Y*DATA_WIDTH/8-1:0] s_crsp_tkeep,
    input wire [MESH_X*MESH_Y-1:0] s_crsp_tlast,
    input wire [MESH_X*MESH_Y*`YNK_TID_W-1:0] s_crsp_tid,
    input wire [MESH_X*MESH_Y*`YNK_TILE_W-1:0] s_crsp_tdest,
    input wire [MESH_X*MESH_Y*`YNK_TUSER_W-1:0] s_crsp_tuser,

    // C_RSP streams to the tiles
    output wire [MESH_X*MESH_Y-1:0] m_crsp_tvalid,
    input wire [MESH_X*MESH_Y-1:0] m_crsp_tready,
    output wire [MESH_X*MESH_Y*DATA_WIDTH-1:0] m_crsp_tdata,
    output wire [MESH_X*MESH_Y*DATA_WIDTH/8-1:0] m_crsp_tkeep,
    output wire [MESH_X*MESH_Y-1:0] m_crsp_tlast,
    output wire [MESH_X*MESH_Y*`YNK_TID_W-1:0] m_crsp_tid,
    output wire [MESH_X*MESH_Y*`YNK_TILE_W-1:0] m_crsp_tdest,
    output wire [MESH_X*MESH_Y*`YNK_TUSER_W-1:0] m_crsp_tuser,

    // Controller AXI4 masters
    output wire [MESH_Y-1:0] m_axi_awvalid,
    input wire [MESH_Y-1:0] m_axi_awready,
    output wire [MESH_Y*XID_WIDTH-1:0] m_axi_awid,
    output wire [MESH_Y*ADDR_WIDTH-1:0] m_axi_awaddr,
    output wire [MESH_Y*8-1:0] m_axi_awlen,
    output wire [MESH_Y*3-1:0] m_axi_awsize,
    output wire [MESH_Y*2-1:0] m_axi_awburst,
    output wire [MESH_Y-1:0] m_axi_awlock,
    output wire [MESH_Y*4-1:0] m_axi_awcache,
    output wire [MESH_Y*3-1:0] m_axi_awprot,
    output wire [MESH_Y*4-1:0] m_axi_awqos,
    output wire [MESH_Y*4-1:0] m_axi_awregion,
    output wire [MESH_Y-1:0] m_axi_wvalid,
    input wire [MESH_Y-1:0] m_axi_wready,
    output wire [MESH_Y*DATA_WIDTH-1:0] m_axi_wdata,
    output wire [MESH_Y*DATA_WIDTH/8-1:0] m_axi_wstrb,
    output wire [MESH_Y-1:0] m_axi_wlast,
    input wire [MESH_Y-1:0] m_axi_bvalid,
    output wire [MESH_Y-1:0] m_axi_bready,
    input wire [MESH_Y*XID_WIDTH-1:0] m_axi_bid,
    input wire [MESH_Y*2-1:0] m_axi_bresp,
    output wire [MESH_Y-1:0] m_axi_arvalid,
    input wire [MESH_Y-1:0] m_axi_arready,
    output wire [MESH_Y*XID_WIDTH-1:0] m_axi_arid,
    output wire [MESH_Y*ADDR_WIDTH-1:0] m_axi_araddr,
    output wire [MESH_Y*8-1:0] m_axi_arlen,
    output wire [MESH_Y*3-1:0] m_axi_arsize,
    output wire [MESH_Y*2-1:0] m_axi_arburst,
    output wire [MESH_Y-1:0] m_axi_arlock,
    output wire [MESH_Y*4-1:0] m_axi_arcache,
    output wire [MESH_Y*3-1:0] m_axi_arprot,
    output wire [MESH_Y*4-1:0] m_axi_arqos,
    output wire [MESH_Y*4-1:0] m_axi_arregion,
    input wire [MESH_Y-1:0] m_axi_rvalid,
    output wire [MESH_Y-1:0] m_axi_rready,
    input wire [MESH_Y*XID_WIDTH-1:0] m_axi_rid,
    input wire [MESH_Y*DATA_WIDTH-1:0] m_axi_rdata,
    input wire [MESH_Y*2-1:0] m_axi_rresp,
    input wire [MESH_Y-1:0] m_axi_rlast,

    // APB4 slave
    input wire s_apb_psel,
    input wire s_apb_penable,
    input wire s_apb_pwrite,
    input wire [`YNK_APB_ADDR_W-1:0] s_apb_paddr,
    input wire [31:0] s_apb_pwdata,
    input wire [3:0] s_apb_pstrb,
    input wire [2:0] s_apb_pprot,
    output wire s_apb_pready,
    output wire [31:0] s_apb_prdata,
    output wire s_apb_pslverr,
    output wire irq
);

  localparam TILES = MESH_X * MESH_Y;
  localparam CTRLS = MESH_Y;
  localparam RF_W = `YNK_RF_W(FLIT_WIDTH);
  localparam NUM_VC = `YNK_NUM_VC;
  localparam EVT_CODE_W = `YNK_EVT_CODE_W;
  localparam EVT_DATA_W = `YNK_EVT_DATA_W;
  localparam TILE_W = `YNK_TILE_W;
  localparam TNUM_W = `YNK_TNUM_W;

  // Configuration fabric outputs
  wire                        init_done;
  wire [ TILES*`YNK_RX_W-1:0] rt_cfg_route;
  wire [ TILES*`YNK_LC_W-1:0] rt_cfg_link;
  wire [           TILES-1:0] rt_drain_exclude;
  wire [          NUM_VC-1:0] drain_prio;
  wire [         TILES*4-1:0] tni_part;
  wire [TILES*ADDR_WIDTH-1:0] tni_win_base;
  wire [TILES*ADDR_WIDTH-1:0] tni_win_limit;
  wire [     TILES*CTRLS-1:0] tni_ctrl_en;
  wire [     TILES*TILES-1:0] tni_member;
  wire [        TILES*32-1:0] tni_token;
  wire [        TILES*32-1:0] tni_timeouts;
  wire [         TILES*4-1:0] tni_epoch;
  wire [    TILES*TILE_W-1:0] tni_req_tile;
  wire [    TILES*TNUM_W-1:0] tni_req_num;
  wire [    TILES*TILE_W-1:0] tni_rsp_tile;
  wire [    TILES*TNUM_W-1:0] tni_rsp_num;
  wire [          NUM_VC-1:0] tni_stop;
  wire [     CTRLS*16*16-1:0] xni_quota;
  wire [        CTRLS*16-1:0] xni_grant_timeout;
  wire [           CTRLS-1:0] xni_drain_exclude;
  wire [          NUM_VC-1:0] xni_stop;

  // Mesh status
  wire [ TILES*`YNK_RX_W-1:0] rt_export;
  wire [    TILES*NUM_VC-1:0] rt_idle;
  wire [           TILES-1:0] rt_evt_valid;
  wire [TILES*EVT_CODE_W-1:0] rt_evt_code;
  wire [TILES*EVT_DATA_W-1:0] rt_evt_data;
  wire [           TILES-1:0] rt_evt_lost;
  wire [         TILES*4-1:0] rt_link_failed;

  // Tile NI to router
  wire [           TILES-1:0] l_in_valid;
  wire [      TILES*RF_W-1:0] l_in_flit;
  wire [    TILES*NUM_VC-1:0] l_in_credit;
  wire [           TILES-1:0] l_out_valid;
  wire [      TILES*RF_W-1:0] l_out_flit;
  wire [    TILES*NUM_VC-1:0] l_out_credit;
  wire [           TILES-1:0] l_ni_reset;
  wire [           TILES-1:0] l_ni_rx_empty;
  wire [    TILES*NUM_VC-1:0] tni_idle;
  wire [           TILES-1:0] tni_evt_valid;
  wire [TILES*EVT_CODE_W-1:0] tni_evt_code;
  wire [TILES*EVT_DATA_W-1:0] tni_evt_data;
  wire [           TILES-1:0] tni_evt_lost;

  // Target NI to router
  wire [           CTRLS-1:0] mp_in_valid;
  wire [      CTRLS*RF_W-1:0] mp_in_flit;
  wire [    CTRLS*NUM_VC-1:0] mp_in_credit;
  wire [           CTRLS-1:0] mp_out_valid;
  wire [      CTRLS*RF_W-1:0] mp_out_flit;
  wire [    CTRLS*NUM_VC-1:0] mp_out_credit;
  wire [           CTRLS-1:0] mp_ni_reset;
  wire [           CTRLS-1:0] xni_reset;
  wire [           CTRLS-1:0] mp_ni_rx_empty;
  wire [    CTRLS*NUM_VC-1:0] xni_idle;
  wire [           CTRLS-1:0] xni_evt_valid;
  wire [CTRLS*EVT_CODE_W-1:0] xni_evt_code;
  wire [CTRLS*EVT_DATA_W-1:0] xni_evt_data;
  wire [           CTRLS-1:0] xni_evt_lost;

  // Configuration, controller and fault log
  ynk_cfg_fabric #(
      .MESH_X     (MESH_X),
      .MESH_Y     (MESH_Y),
      .ADDR_WIDTH (ADDR_WIDTH),
      .XNI_ENTRIES(XNI_ENTRIES)
  ) u_cfg (
      .clk              (clk),
      .rst_n            (rst_n),
      .fuse             (fuse_disable),
      .tile_rst_n       (tile_rst_n),
      .s_apb_psel       (s_apb_psel),
      .s_apb_penable    (s_apb_penable),
      .s_apb_pwrite     (s_apb_pwrite),
      .s_apb_paddr      (s_apb_paddr),
      .s_apb_pwdata     (s_apb_pwdata),
      .s_apb_pstrb      (s_apb_pstrb),
      .s_apb_pprot      (s_apb_pprot),
      .s_apb_pready     (s_apb_pready),
      .s_apb_prdata     (s_apb_prdata),
      .s_apb_pslverr    (s_apb_pslverr),
      .irq              (irq),
      .init_done        (init_done),
      .rt_cfg_route     (rt_cfg_route),
      .rt_cfg_link      (rt_cfg_link),
      .rt_drain_exclude (rt_drain_exclude),
      .rt_drain_prio    (drain_prio),
      .rt_idle          (rt_idle),
      .rt_link_failed   (rt_link_failed),
      .rt_evt_valid     (rt_evt_valid),
      .rt_evt_code      (rt_evt_code),
      .rt_evt_data      (rt_evt_data),
      .rt_evt_lost      (rt_evt_lost),
      .tni_part         (tni_part),
      .tni_win_base     (tni_win_base),
      .tni_win_limit    (tni_win_limit),
      .tni_ctrl_en      (tni_ctrl_en),
      .tni_member       (tni_member),
      .tni_token        (tni_token),
      .tni_timeouts     (tni_timeouts),
      .tni_epoch        (tni_epoch),
      .tni_req_tile     (tni_req_tile),
      .tni_req_num      (tni_req_num),
      .tni_rsp_tile     (tni_rsp_tile),
      .tni_rsp_num      (tni_rsp_num),
      .tni_stop         (tni_stop),
      .tni_idle         (tni_idle),
      .tni_evt_valid    (tni_evt_valid),
      .tni_evt_code     (tni_evt_code),
      .tni_evt_data     (tni_evt_data),
      .tni_evt_lost     (tni_evt_lost),
      .xni_quota        (xni_quota),
      .xni_grant_timeout(xni_grant_timeout),
      .xni_drain_exclude(xni_drain_exclude),
      .xni_stop         (xni_stop),
      .xni_idle         (xni_idle),
      .xni_evt_valid    (xni_evt_valid),
      .xni_evt_code     (xni_evt_code),
      .xni_evt_data     (xni_evt_data),
      .xni_evt_lost     (xni_evt_lost)
  );

  // Router mesh
  ynk_mesh #(
      .MESH_X     (MESH_X),
      .MESH_Y     (MESH_Y),
      .FLIT_WIDTH (FLIT_WIDTH),
      .VC_DEPTH   (VC_DEPTH),
      .RETRY_DEPTH(RETRY_DEPTH)
  ) u_mesh (
      .clk              (clk),
      .rst_n            (rst_n),
      .cfg_route        (rt_cfg_route),
      .cfg_link         (rt_cfg_link),
      .cfg_drain_exclude(rt_drain_exclude),
      .cfg_drain_prio   ({TILES{drain_prio}}),
      .rt_export        (rt_export),
      .s_l_valid        (l_in_valid),
      .s_l_flit         (l_in_flit),
      .m_l_credit       (l_in_credit),
      .m_l_valid        (l_out_valid),
      .m_l_flit         (l_out_flit),
      .s_l_credit       (l_out_credit),
      .l_ni_reset       (l_ni_reset),
      .l_ni_rx_empty    (l_ni_rx_empty),
      .s_mp_valid       (mp_in_valid),
      .s_mp_flit        (mp_in_flit),
      .m_mp_credit      (mp_in_credit),
      .m_mp_valid       (mp_out_valid),
      .m_mp_flit        (mp_out_flit),
      .s_mp_credit      (mp_out_credit),
      .mp_ni_reset      (mp_ni_reset),
      .mp_ni_rx_empty   (mp_ni_rx_empty),
      .idle             (rt_idle),
      .evt_valid        (rt_evt_valid),
      .evt_code         (rt_evt_code),
      .evt_data         (rt_evt_data),
      .evt_lost         (rt_evt_lost),
      .link_failed      (rt_link_failed)
  );

  // Tile network interfaces
  genvar tile;
  generate
    for (tile = 0; tile < TILES; tile = tile + 1) begin : g_tile
      localparam integer TILE_X = tile % MESH_X;
      localparam integer TILE_Y = tile / MESH_X;

      ynk_tile_ni #(
          .FLIT_WIDTH  (FLIT_WIDTH),
          .DATA_WIDTH  (DATA_WIDTH),
          .ADDR_WIDTH  (ADDR_WIDTH),
          .AXI_ID_WIDTH(AXI_ID_WIDTH),
          .TNI_ENTRIES (TNI_ENTRIES),
          .VC_DEPTH    (VC_DEPTH),
          .MESH_X      (MESH_X),
          .MESH_Y      (MESH_Y)
      ) u_tile_ni (
          .clk           (clk),
          .rst_n         (rst_n),
          .tile_rst_n    (tile_rst_n[tile]),
          .fuse          (fuse_disable[tile]),
          .coord_x       (TILE_X[`YNK_COORD_W-1:0]),
          .coord_y       (TILE_Y[`YNK_COORD_W-1:0]),
          .init_done     (init_done),
          .drain_exclude (rt_drain_exclude[tile]),
          .cfg_route     (rt_export[tile*`YNK_RX_W+:`YNK_RX_W]),
          .cfg_part      (tni_part[tile*4+:4]),
          .cfg_win_base  (tni_win_base[tile*ADDR_WIDTH+:ADDR_WIDTH]),
          .cfg_win_limit (tni_win_limit[tile*ADDR_WIDTH+:ADDR_WIDTH]),
          .cfg_ctrl_en   (tni_ctrl_en[tile*CTRLS+:CTRLS]),
          .cfg_member    (tni_member[tile*TILES+:TILES]),
          .cfg_token     (tni_token[tile*32+:32]),
          .cfg_timeouts  (tni_timeouts[tile*32+:32]),
          .cfg_epoch     (tni_epoch[tile*4+:4]),
          .cfg_stop      (tni_stop),
          .tree_req_tile (tni_req_tile[tile*TILE_W+:TILE_W]),
          .tree_req_num  (tni_req_num[tile*TNUM_W+:TNUM_W]),
          .tree_rsp_tile (tni_rsp_tile[tile*TILE_W+:TILE_W]),
          .tree_rsp_num  (tni_rsp_num[tile*TNUM_W+:TNUM_W]),
          .s_axi_awvalid (s_axi_awvalid[tile]),
          .s_axi_awready (s_axi_awready[tile]),
          .s_axi_awid    (s_axi_awid[tile*AXI_ID_WIDTH+:AXI_ID_WIDTH]),
          .s_axi_awaddr  (s_axi_awaddr[tile*ADDR_WIDTH+:ADDR_WIDTH]),
          .s_axi_awlen   (s_axi_awlen[tile*8+:8]),
          .s_axi_awsize  (s_axi_awsize[tile*3+:3]),
          .s_axi_awburst (s_axi_awburst[tile*2+:2]),
          .s_axi_awlock  (s_axi_awlock[tile]),
          .s_axi_awcache (s_axi_awcache[tile*4+:4]),
          .s_axi_awprot  (s_axi_awprot[tile*3+:3]),
          .s_axi_awqos   (s_axi_awqos[tile*4+:4]),
          .s_axi_awregion(s_axi_awregion[tile*4+:4]),
          .s_axi_wvalid  (s_axi_wvalid[tile]),
          .s_axi_wready  (s_axi_wready[tile]),
          .s_axi_wdata   (s_axi_wdata[tile*DATA_WIDTH+:DATA_WIDTH]),
          .s_axi_wstrb   (s_axi_wstrb[tile*DATA_WIDTH/8+:DATA_WIDTH/8]),
          .s_axi_wlast   (s_axi_wlast[tile]),
          .s_axi_bvalid  (s_axi_bvalid[tile]),
          .s_axi_bready  (s_axi_bready[tile]),
          .s_axi_bid     (s_axi_bid[tile*AXI_ID_WIDTH+:AXI_ID_WIDTH]),
          .s_axi_bresp   (s_axi_bresp[tile*2+:2]),
          .s_axi_arvalid (s_axi_arvalid[tile]),
          .s_axi_arready (s_axi_arready[tile]),
          .s_axi_arid    (s_axi_arid[tile*AXI_ID_WIDTH+:AXI_ID_WIDTH]),
          .s_axi_araddr  (s_axi_araddr[tile*ADDR_WIDTH+:ADDR_WIDTH]),
          .s_axi_arlen   (s_axi_arlen[tile*8+:8]),
          .s_axi_arsize  (s_axi_arsize[tile*3+:3]),
          .s_axi_arburst (s_axi_arburst[tile*2+:2]),
          .s_axi_arlock  (s_axi_arlock[tile]),
          .s_axi_arcache (s_axi_arcache[tile*4+:4]),
          .s_axi_arprot  (s_axi_arprot[tile*3+:3]),
          .s_axi_arqos   (s_axi_arqos[tile*4+:4]),
          .s_axi_arregion(s_axi_arregion[tile*4+:4]),
          .s_axi_rvalid  (s_axi_rvalid[tile]),
          .s_axi_rready  (s_axi_rready[tile]),
          .s_axi_rid     (s_axi_rid[tile*AXI_ID_WIDTH+:AXI_ID_WIDTH]),
          .s_axi_rdata   (s_axi_rdata[tile*DATA_WIDTH+:DATA_WIDTH]),
          .s_axi_rresp   (s_axi_rresp[tile*2+:2]),
          .s_axi_rlast   (s_axi_rlast[tile]),
          .s_creq_tvalid (s_creq_tvalid[tile]),
          .s_creq_tready (s_creq_tready[tile]),
          .s_creq_tdata  (s_creq_tdata[tile*DATA_WIDTH+:DATA_WIDTH]),
          .s_creq_tkeep  (s_creq_tkeep[tile*DATA_WIDTH/8+:DATA_WIDTH/8]),
          .s_creq_tlast  (s_creq_tlast[tile]),
          .s_creq_tid    (s_creq_tid[tile*`YNK_TID_W+:`YNK_TID_W]),
          .s_creq_tdest  (s_creq_tdest[tile*`YNK_TILE_W+:`YNK_TILE_W]),
          .s_creq_tuser  (s_creq_tuser[tile*`YNK_TUSER_W+:`YNK_TUSER_W]),
          .m_creq_tvalid (m_creq_tvalid[tile]),
          .m_creq_tready (m_creq_tready[tile]),
          .m_creq_tdata  (m_creq_tdata[tile*DATA_WIDTH+:DATA_WIDTH]),
          .m_creq_tkeep  (m_creq_tkeep[tile*DATA_WIDTH/8+:DATA_WIDTH/8]),
          .m_creq_tlast  (m_creq_tlast[tile]),
          .m_creq_tid    (m_creq_tid[tile*`YNK_TID_W+:`YNK_TID_W]),
          .m_creq_tdest  (m_creq_tdest[tile*`YNK_TILE_W+:`YNK_TILE_W]),
          .m_creq_tuser  (m_creq_tuser[tile*`YNK_TUSER_W+:`YNK_TUSER_W]),
          .s_csnp_tvalid (s_csnp_tvalid[tile]),
          .s_csnp_tready (s_csnp_tready[tile]),
          .s_csnp_tdata  (s_csnp_tdata[tile*DATA_WIDTH+:DATA_WIDTH]),
          .s_csnp_tkeep  (s_csnp_tkeep[tile*DATA_WIDTH/8+:DATA_WIDTH/8]),
          .s_csnp_tlast  (s_csnp_tlast[tile]),
          .s_csnp_tid    (s_csnp_tid[tile*`YNK_TID_W+:`YNK_TID_W]),
          .s_csnp_tdest  (s_csnp_tdest[tile*`YNK_TILE_W+:`YNK_TILE_W]),
          .s_csnp_tuser  (s_csnp_tuser[tile*`YNK_TUSER_W+:`YNK_TUSER_W]),
          .m_csnp_tvalid (m_csnp_tvalid[tile]),
          .m_csnp_tready (m_csnp_tready[tile]),
          .m_csnp_tdata  (m_csnp_tdata[tile*DATA_WIDTH+:DATA_WIDTH]),
          .m_csnp_tkeep  (m_csnp_tkeep[tile*DATA_WIDTH/8+:DATA_WIDTH/8]),
          .m_csnp_tlast  (m_csnp_tlast[tile]),
          .m_csnp_tid    (m_csnp_tid[tile*`YNK_TID_W+:`YNK_TID_W]),
          .m_csnp_tdest  (m_csnp_tdest[tile*`YNK_TILE_W+:`YNK_TILE_W]),
          .m_csnp_tuser  (m_csnp_tuser[tile*`YNK_TUSER_W+:`YNK_TUSER_W]),
          .s_crsp_tvalid (s_crsp_tvalid[tile]),
          .s_crsp_tready (s_crsp_tready[tile]),
          .s_crsp_tdata  (s_crsp_tdata[tile*DATA_WIDTH+:DATA_WIDTH]),
          .s_crsp_tkeep  (s_crsp_tkeep[tile*DATA_WIDTH/8+:DATA_WIDTH/8]),
          .s_crsp_tlast  (s_crsp_tlast[tile]),
          .s_crsp_tid    (s_crsp_tid[tile*`YNK_TID_W+:`YNK_TID_W]),
          .s_crsp_tdest  (s_crsp_tdest[tile*`YNK_TILE_W+:`YNK_TILE_W]),
          .s_crsp_tuser  (s_crsp_tuser[tile*`YNK_TUSER_W+:`YNK_TUSER_W]),
          .m_crsp_tvalid (m_crsp_tvalid[tile]),
          .m_crsp_tready (m_crsp_tready[tile]),
          .m_crsp_tdata  (m_crsp_tdata[tile*DATA_WIDTH+:DATA_WIDTH]),
          .m_crsp_tkeep  (m_crsp_tkeep[tile*DATA_WIDTH/8+:DATA_WIDTH/8]),
          .m_crsp_tlast  (m_crsp_tlast[tile]),
          .m_crsp_tid    (m_crsp_tid[tile*`YNK_TID_W+:`YNK_TID_W]),
          .m_crsp_tdest  (m_crsp_tdest[tile*`YNK_TILE_W+:`YNK_TILE_W]),
          .m_crsp_tuser  (m_crsp_tuser[tile*`YNK_TUSER_W+:`YNK_TUSER_W]),
          .m_rtr_valid   (l_in_valid[tile]),
          .m_rtr_flit    (l_in_flit[tile*RF_W+:RF_W]),
          .s_rtr_credit  (l_in_credit[tile*NUM_VC+:NUM_VC]),
          .s_rtr_valid   (l_out_valid[tile]),
          .s_rtr_flit    (l_out_flit[tile*RF_W+:RF_W]),
          .m_rtr_credit  (l_out_credit[tile*NUM_VC+:NUM_VC]),
          .ni_reset      (l_ni_reset[tile]),
          .rtr_rx_empty  (l_ni_rx_empty[tile]),
          .idle          (tni_idle[tile*NUM_VC+:NUM_VC]),
          .evt_valid     (tni_evt_valid[tile]),
          .evt_code      (tni_evt_code[tile*EVT_CODE_W+:EVT_CODE_W]),
          .evt_data      (tni_evt_data[tile*EVT_DATA_W+:EVT_DATA_W]),
          .evt_lost      (tni_evt_lost[tile])
      );
    end
  endgenerate

  // Target network interfaces, west column then east column
  genvar ctrl;
  generate
    for (ctrl = 0; ctrl < CTRLS; ctrl = ctrl + 1) begin : g_ctrl
      localparam integer CTRL_X = (ctrl < CTRLS / 2) ? 0 : MESH_X - 1;
      localparam integer CTRL_Y = 2 * (ctrl % (CTRLS / 2)) + 1;
      localparam CTRL_TILE = CTRL_Y * MESH_X + CTRL_X;

      ynk_target_ni #(
          .FLIT_WIDTH (FLIT_WIDTH),
          .DATA_WIDTH (DATA_WIDTH),
          .ADDR_WIDTH (ADDR_WIDTH),
          .XNI_ENTRIES(XNI_ENTRIES),
          .VC_DEPTH   (VC_DEPTH),
          .MESH_X     (MESH_X),
          .MESH_Y     (MESH_Y),
          .CTRL_INDEX (ctrl)
      ) u_target_ni (
          .clk              (clk),
          .rst_n            (rst_n),
          .ctrl_rst_n       (ctrl_rst_n[ctrl]),
          .coord_x          (CTRL_X[`YNK_COORD_W-1:0]),
          .coord_y          (CTRL_Y[`YNK_COORD_W-1:0]),
          .init_done        (init_done),
          .cfg_route        (rt_export[CTRL_TILE*`YNK_RX_W+:`YNK_RX_W]),
          .cfg_quota        (xni_quota[ctrl*256+:256]),
          .cfg_grant_timeout(xni_grant_timeout[ctrl*16+:16]),
          .cfg_stop         (xni_stop),
          .m_axi_awvalid    (m_axi_awvalid[ctrl]),
          .m_axi_awready    (m_axi_awready[ctrl]),
          .m_axi_awid       (m_axi_awid[ctrl*XID_WIDTH+:XID_WIDTH]),
          .m_axi_awaddr     (m_axi_awaddr[ctrl*ADDR_WIDTH+:ADDR_WIDTH]),
          .m_axi_awlen      (m_axi_awlen[ctrl*8+:8]),
          .m_axi_awsize     (m_axi_awsize[ctrl*3+:3]),
          .m_axi_awburst    (m_axi_awburst[ctrl*2+:2]),
          .m_axi_awlock     (m_axi_awlock[ctrl]),
          .m_axi_awcache    (m_axi_awcache[ctrl*4+:4]),
          .m_axi_awprot     (m_axi_awprot[ctrl*3+:3]),
          .m_axi_awqos      (m_axi_awqos[ctrl*4+:4]),
          .m_axi_awregion   (m_axi_awregion[ctrl*4+:4]),
          .m_axi_wvalid     (m_axi_wvalid[ctrl]),
          .m_axi_wready     (m_axi_wready[ctrl]),
          .m_axi_wdata      (m_axi_wdata[ctrl*DATA_WIDTH+:DATA_WIDTH]),
          .m_axi_wstrb      (m_axi_wstrb[ctrl*DATA_WIDTH/8+:DATA_WIDTH/8]),
          .m_axi_wlast      (m_axi_wlast[ctrl]),
          .m_axi_bvalid     (m_axi_bvalid[ctrl]),
          .m_axi_bready     (m_axi_bready[ctrl]),
          .m_axi_bid        (m_axi_bid[ctrl*XID_WIDTH+:XID_WIDTH]),
          .m_axi_bresp      (m_axi_bresp[ctrl*2+:2]),
          .m_axi_arvalid    (m_axi_arvalid[ctrl]),
          .m_axi_arready    (m_axi_arready[ctrl]),
          .m_axi_arid       (m_axi_arid[ctrl*XID_WIDTH+:XID_WIDTH]),
          .m_axi_araddr     (m_axi_araddr[ctrl*ADDR_WIDTH+:ADDR_WIDTH]),
          .m_axi_arlen      (m_axi_arlen[ctrl*8+:8]),
          .m_axi_arsize     (m_axi_arsize[ctrl*3+:3]),
          .m_axi_arburst    (m_axi_arburst[ctrl*2+:2]),
          .m_axi_arlock     (m_axi_arlock[ctrl]),
          .m_axi_arcache    (m_axi_arcache[ctrl*4+:4]),
          .m_axi_arprot     (m_axi_arprot[ctrl*3+:3]),
          .m_axi_arqos      (m_axi_arqos[ctrl*4+:4]),
          .m_axi_arregion   (m_axi_arregion[ctrl*4+:4]),
          .m_axi_rvalid     (m_axi_rvalid[ctrl]),
          .m_axi_rready     (m_axi_rready[ctrl]),
          .m_axi_rid        (m_axi_rid[ctrl*XID_WIDTH+:XID_WIDTH]),
          .m_axi_rdata      (m_axi_rdata[ctrl*DATA_WIDTH+:DATA_WIDTH]),
          .m_axi_rresp      (m_axi_rresp[ctrl*2+:2]),
          .m_axi_rlast      (m_axi_rlast[ctrl]),
          .m_rtr_valid      (mp_in_valid[ctrl]),
          .m_rtr_flit       (mp_in_flit[ctrl*RF_W+:RF_W]),
          .s_rtr_credit     (mp_in_credit[ctrl*NUM_VC+:NUM_VC]),
          .s_rtr_valid      (mp_out_valid[ctrl]),
          .s_rtr_flit       (mp_out_flit[ctrl*RF_W+:RF_W]),
          .m_rtr_credit     (mp_out_credit[ctrl*NUM_VC+:NUM_VC]),
          .ni_reset         (xni_reset[ctrl]),
          .rtr_rx_empty     (mp_ni_rx_empty[ctrl]),
          .idle             (xni_idle[ctrl*NUM_VC+:NUM_VC]),
          .evt_valid        (xni_evt_valid[ctrl]),
          .evt_code         (xni_evt_code[ctrl*EVT_CODE_W+:EVT_CODE_W]),
          .evt_data         (xni_evt_data[ctrl*EVT_DATA_W+:EVT_DATA_W]),
          .evt_lost         (xni_evt_lost[ctrl])
      );

      // Sink at the M port while the node is drain-excluded
      assign mp_ni_reset[ctrl] = xni_reset[ctrl] | xni_drain_exclude[ctrl];
    end
  endgenerate

endmodule
