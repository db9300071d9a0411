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
  localparam HALF_CTRL = CTRLS / 2;
  localparam RF_W = `YNK_RF_W(FLIT_WIDTH);
  localparam LF_W = `YNK_LF_W(FLIT_WIDTH);
  localparam SB_W = `YNK_SB_W;
  localparam RX_W = `YNK_RX_W;
  localparam CT_W = `YNK_CT_W;
  localparam NUM_DIRS = `YNK_NUM_MESH_PORTS;
  localparam NUM_VC = `YNK_NUM_VC;
  localparam EVT_CODE_W = `YNK_EVT_CODE_W;
  localparam EVT_DATA_W = `YNK_EVT_DATA_W;

  // Configuration trees
  wire                           init_done;
  wire [        MESH_Y*CT_W-1:0] row_word;
  wire [              TILES-1:0] node_rd_valid;
  wire [           TILES*32-1:0] node_rd_data;
  wire [       TILES*NUM_VC-1:0] node_idle;
  wire [              TILES-1:0] node_pending;
  wire [             NUM_VC-1:0] drain_prio;
  wire [             NUM_VC-1:0] tni_stop;
  wire [        CTRLS*16*16-1:0] xni_quota;
  wire [           CTRLS*16-1:0] xni_grant_timeout;
  wire [              CTRLS-1:0] xni_drain_exclude;
  wire [             NUM_VC-1:0] xni_stop;

  // Router links, tile i direction d at [(i*NUM_DIRS+d)*W +: W]
  wire [TILES*NUM_DIRS*LF_W-1:0] flit_out;
  wire [TILES*NUM_DIRS*LF_W-1:0] flit_in;
  wire [TILES*NUM_DIRS*SB_W-1:0] sb_out;
  wire [TILES*NUM_DIRS*SB_W-1:0] sb_in;
  wire [TILES*NUM_DIRS*RX_W-1:0] nbr_export;
  wire [         TILES*RX_W-1:0] rt_export;

  // Target NI to router
  wire [              CTRLS-1:0] mp_in_valid;
  wire [         CTRLS*RF_W-1:0] mp_in_flit;
  wire [    CTRLS*`YNK_NQ_W-1:0] mp_in_req;
  wire [       CTRLS*NUM_VC-1:0] mp_in_credit;
  wire [              CTRLS-1:0] mp_out_valid;
  wire [         CTRLS*RF_W-1:0] mp_out_flit;
  wire [       CTRLS*NUM_VC-1:0] mp_out_credit;
  wire [              CTRLS-1:0] mp_ni_reset;
  wire [              CTRLS-1:0] mp_ni_rx_empty;
  wire [              CTRLS-1:0] xni_reset;
  wire [       CTRLS*NUM_VC-1:0] xni_idle;
  wire [              CTRLS-1:0] xni_evt_valid;
  wire [   CTRLS*EVT_CODE_W-1:0] xni_evt_code;
  wire [   CTRLS*EVT_DATA_W-1:0] xni_evt_data;
  wire [              CTRLS-1:0] xni_evt_lost;

  // Controller, trees and target NI nodes
  ynk_cfg_tree #(
      .MESH_X     (MESH_X),
      .MESH_Y     (MESH_Y),
      .XNI_ENTRIES(XNI_ENTRIES)
  ) u_cfg (
      .clk              (clk),
      .rst_n            (rst_n),
      .fuse             (fuse_disable),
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
      .m_row_word       (row_word),
      .s_node_rd_valid  (node_rd_valid),
      .s_node_rd_data   (node_rd_data),
      .s_node_idle      (node_idle),
      .s_node_pending   (node_pending),
      .rt_drain_prio    (drain_prio),
      .tni_stop         (tni_stop),
      .xni_reset        (xni_reset),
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

  // Links between neighbours
  ynk_mesh_links #(
      .MESH_X    (MESH_X),
      .MESH_Y    (MESH_Y),
      .FLIT_WIDTH(FLIT_WIDTH)
  ) u_links (
      .clk        (clk),
      .s_link_flit(flit_out),
      .s_link_sb  (sb_out),
      .m_link_flit(flit_in),
      .m_link_sb  (sb_in),
      .rt_export  (rt_export),
      .nbr_export (nbr_export)
  );

  // Tiles
  genvar x;
  genvar y;
  generate
    for (y = 0; y < MESH_Y; y = y + 1) begin : g_row
      for (x = 0; x < MESH_X; x = x + 1) begin : g_col
        localparam TILE = y * MESH_X + x;
        localparam [`YNK_COORD_W-1:0] COORD_X = x;
        localparam [`YNK_COORD_W-1:0] COORD_Y = y;
        localparam integer NODE_ID = TILE;
        localparam IS_CTRL = (y % 2 == 1) && ((x == 0) || (x == MESH_X - 1));
        localparam CTRL = (x == 0) ? (y - 1) / 2 : HALF_CTRL + (y - 1) / 2;

        // Mesh ports that face a neighbour
        localparam [NUM_DIRS-1:0] PRESENT = {x > 0, y > 0, x < MESH_X - 1, y < MESH_Y - 1};

        // Target NI port, only where a controller sits
        wire mp_valid_in;
        wire [RF_W-1:0] mp_flit_in;
        wire [`YNK_NQ_W-1:0] mp_req_in;
        wire [NUM_VC-1:0] mp_credit_in;
        wire mp_reset_in;
        /* verilator lint_off UNUSEDSIGNAL */  // open on a tile without a controller
        wire [NUM_VC-1:0] mp_credit_out;
        wire mp_valid_out;
        wire [RF_W-1:0] mp_flit_out;
        wire mp_rx_empty_out;
        /* verilator lint_on UNUSEDSIGNAL */

        if (IS_CTRL) begin : g_ctrl
          assign mp_valid_in = mp_in_valid[CTRL];
          assign mp_flit_in = mp_in_flit[CTRL*RF_W+:RF_W];
          assign mp_req_in = mp_in_req[CTRL*`YNK_NQ_W+:`YNK_NQ_W];
          assign mp_credit_in = mp_out_credit[CTRL*NUM_VC+:NUM_VC];
          assign mp_reset_in = mp_ni_reset[CTRL];
          assign mp_in_credit[CTRL*NUM_VC+:NUM_VC] = mp_credit_out;
          assign mp_out_valid[CTRL] = mp_valid_out;
          assign mp_out_flit[CTRL*RF_W+:RF_W] = mp_flit_out;
          assign mp_ni_rx_empty[CTRL] = mp_rx_empty_out;
        end else begin : g_no_ctrl
          assign mp_valid_in  = 1'b0;
          assign mp_flit_in   = {RF_W{1'b0}};
          assign mp_req_in    = {`YNK_NQ_W{1'b0}};
          assign mp_credit_in = {NUM_VC{1'b0}};
          assign mp_reset_in  = 1'b1;
        end

        ynk_tile #(
            .MESH_X      (MESH_X),
            .MESH_Y      (MESH_Y),
            .FLIT_WIDTH  (FLIT_WIDTH),
            .DATA_WIDTH  (DATA_WIDTH),
            .ADDR_WIDTH  (ADDR_WIDTH),
            .AXI_ID_WIDTH(AXI_ID_WIDTH),
            .VC_DEPTH    (VC_DEPTH),
            .RETRY_DEPTH (RETRY_DEPTH),
            .TNI_ENTRIES (TNI_ENTRIES),
            .HAS_M       (IS_CTRL ? 1 : 0)
        ) u_tile (
            .clk           (clk),
            .rst_n         (rst_n),
            .tile_rst_n    (tile_rst_n[TILE]),
            .fuse          (fuse_disable[TILE]),
            .coord_x       (COORD_X),
            .coord_y       (COORD_Y),
            .node_id       (NODE_ID[`YNK_NODE_W-1:0]),
            .link_present  (PRESENT),
            .init_done     (init_done),
            .s_ct_word     (row_word[y*CT_W+:CT_W]),
            .m_rd_valid    (node_rd_valid[TILE]),
            .m_rd_data     (node_rd_data[TILE*32+:32]),
            .node_idle     (node_idle[TILE*NUM_VC+:NUM_VC]),
            .node_pending  (node_pending[TILE]),
            .cfg_drain_prio(drain_prio),
            .cfg_stop      (tni_stop),
            .rt_export     (rt_export[TILE*RX_W+:RX_W]),
            .nbr_export    (nbr_export[TILE*NUM_DIRS*RX_W+:NUM_DIRS*RX_W]),
            .m_link_flit   (flit_out[TILE*NUM_DIRS*LF_W+:NUM_DIRS*LF_W]),
            .s_link_sb     (sb_in[TILE*NUM_DIRS*SB_W+:NUM_DIRS*SB_W]),
            .s_link_flit   (flit_in[TILE*NUM_DIRS*LF_W+:NUM_DIRS*LF_W]),
            .m_link_sb     (sb_out[TILE*NUM_DIRS*SB_W+:NUM_DIRS*SB_W]),
            .s_mp_valid    (mp_valid_in),
            .s_mp_flit     (mp_flit_in),
            .s_mp_req      (mp_req_in),
            .m_mp_credit   (mp_credit_out),
            .m_mp_valid    (mp_valid_out),
            .m_mp_flit     (mp_flit_out),
            .s_mp_credit   (mp_credit_in),
            .mp_ni_reset   (mp_reset_in),
            .mp_ni_rx_empty(mp_rx_empty_out),
            .s_axi_awvalid (s_axi_awvalid[TILE]),
            .s_axi_awready (s_axi_awready[TILE]),
            .s_axi_awid    (s_axi_awid[TILE*AXI_ID_WIDTH+:AXI_ID_WIDTH]),
            .s_axi_awaddr  (s_axi_awaddr[TILE*ADDR_WIDTH+:ADDR_WIDTH]),
            .s_axi_awlen   (s_axi_awlen[TILE*8+:8]),
            .s_axi_awsize  (s_axi_awsize[TILE*3+:3]),
            .s_axi_awburst (s_axi_awburst[TILE*2+:2]),
            .s_axi_awlock  (s_axi_awlock[TILE]),
            .s_axi_awcache (s_axi_awcache[TILE*4+:4]),
            .s_axi_awprot  (s_axi_awprot[TILE*3+:3]),
            .s_axi_awqos   (s_axi_awqos[TILE*4+:4]),
            .s_axi_awregion(s_axi_awregion[TILE*4+:4]),
            .s_axi_wvalid  (s_axi_wvalid[TILE]),
            .s_axi_wready  (s_axi_wready[TILE]),
            .s_axi_wdata   (s_axi_wdata[TILE*DATA_WIDTH+:DATA_WIDTH]),
            .s_axi_wstrb   (s_axi_wstrb[TILE*DATA_WIDTH/8+:DATA_WIDTH/8]),
            .s_axi_wlast   (s_axi_wlast[TILE]),
            .s_axi_bvalid  (s_axi_bvalid[TILE]),
            .s_axi_bready  (s_axi_bready[TILE]),
            .s_axi_bid     (s_axi_bid[TILE*AXI_ID_WIDTH+:AXI_ID_WIDTH]),
            .s_axi_bresp   (s_axi_bresp[TILE*2+:2]),
            .s_axi_arvalid (s_axi_arvalid[TILE]),
            .s_axi_arready (s_axi_arready[TILE]),
            .s_axi_arid    (s_axi_arid[TILE*AXI_ID_WIDTH+:AXI_ID_WIDTH]),
            .s_axi_araddr  (s_axi_araddr[TILE*ADDR_WIDTH+:ADDR_WIDTH]),
            .s_axi_arlen   (s_axi_arlen[TILE*8+:8]),
            .s_axi_arsize  (s_axi_arsize[TILE*3+:3]),
            .s_axi_arburst (s_axi_arburst[TILE*2+:2]),
            .s_axi_arlock  (s_axi_arlock[TILE]),
            .s_axi_arcache (s_axi_arcache[TILE*4+:4]),
            .s_axi_arprot  (s_axi_arprot[TILE*3+:3]),
            .s_axi_arqos   (s_axi_arqos[TILE*4+:4]),
            .s_axi_arregion(s_axi_arregion[TILE*4+:4]),
            .s_axi_rvalid  (s_axi_rvalid[TILE]),
            .s_axi_rready  (s_axi_rready[TILE]),
            .s_axi_rid     (s_axi_rid[TILE*AXI_ID_WIDTH+:AXI_ID_WIDTH]),
            .s_axi_rdata   (s_axi_rdata[TILE*DATA_WIDTH+:DATA_WIDTH]),
            .s_axi_rresp   (s_axi_rresp[TILE*2+:2]),
            .s_axi_rlast   (s_axi_rlast[TILE]),
            .s_creq_tvalid (s_creq_tvalid[TILE]),
            .s_creq_tready (s_creq_tready[TILE]),
            .s_creq_tdata  (s_creq_tdata[TILE*DATA_WIDTH+:DATA_WIDTH]),
            .s_creq_tkeep  (s_creq_tkeep[TILE*DATA_WIDTH/8+:DATA_WIDTH/8]),
            .s_creq_tlast  (s_creq_tlast[TILE]),
            .s_creq_tid    (s_creq_tid[TILE*`YNK_TID_W+:`YNK_TID_W]),
            .s_creq_tdest  (s_creq_tdest[TILE*`YNK_TILE_W+:`YNK_TILE_W]),
            .s_creq_tuser  (s_creq_tuser[TILE*`YNK_TUSER_W+:`YNK_TUSER_W]),
            .m_creq_tvalid (m_creq_tvalid[TILE]),
            .m_creq_tready (m_creq_tready[TILE]),
            .m_creq_tdata  (m_creq_tdata[TILE*DATA_WIDTH+:DATA_WIDTH]),
            .m_creq_tkeep  (m_creq_tkeep[TILE*DATA_WIDTH/8+:DATA_WIDTH/8]),
            .m_creq_tlast  (m_creq_tlast[TILE]),
            .m_creq_tid    (m_creq_tid[TILE*`YNK_TID_W+:`YNK_TID_W]),
            .m_creq_tdest  (m_creq_tdest[TILE*`YNK_TILE_W+:`YNK_TILE_W]),
            .m_creq_tuser  (m_creq_tuser[TILE*`YNK_TUSER_W+:`YNK_TUSER_W]),
            .s_csnp_tvalid (s_csnp_tvalid[TILE]),
            .s_csnp_tready (s_csnp_tready[TILE]),
            .s_csnp_tdata  (s_csnp_tdata[TILE*DATA_WIDTH+:DATA_WIDTH]),
            .s_csnp_tkeep  (s_csnp_tkeep[TILE*DATA_WIDTH/8+:DATA_WIDTH/8]),
            .s_csnp_tlast  (s_csnp_tlast[TILE]),
            .s_csnp_tid    (s_csnp_tid[TILE*`YNK_TID_W+:`YNK_TID_W]),
            .s_csnp_tdest  (s_csnp_tdest[TILE*`YNK_TILE_W+:`YNK_TILE_W]),
            .s_csnp_tuser  (s_csnp_tuser[TILE*`YNK_TUSER_W+:`YNK_TUSER_W]),
            .m_csnp_tvalid (m_csnp_tvalid[TILE]),
            .m_csnp_tready (m_csnp_tready[TILE]),
            .m_csnp_tdata  (m_csnp_tdata[TILE*DATA_WIDTH+:DATA_WIDTH]),
            .m_csnp_tkeep  (m_csnp_tkeep[TILE*DATA_WIDTH/8+:DATA_WIDTH/8]),
            .m_csnp_tlast  (m_csnp_tlast[TILE]),
            .m_csnp_tid    (m_csnp_tid[TILE*`YNK_TID_W+:`YNK_TID_W]),
            .m_csnp_tdest  (m_csnp_tdest[TILE*`YNK_TILE_W+:`YNK_TILE_W]),
            .m_csnp_tuser  (m_csnp_tuser[TILE*`YNK_TUSER_W+:`YNK_TUSER_W]),
            .s_crsp_tvalid (s_crsp_tvalid[TILE]),
            .s_crsp_tready (s_crsp_tready[TILE]),
            .s_crsp_tdata  (s_crsp_tdata[TILE*DATA_WIDTH+:DATA_WIDTH]),
            .s_crsp_tkeep  (s_crsp_tkeep[TILE*DATA_WIDTH/8+:DATA_WIDTH/8]),
            .s_crsp_tlast  (s_crsp_tlast[TILE]),
            .s_crsp_tid    (s_crsp_tid[TILE*`YNK_TID_W+:`YNK_TID_W]),
            .s_crsp_tdest  (s_crsp_tdest[TILE*`YNK_TILE_W+:`YNK_TILE_W]),
            .s_crsp_tuser  (s_crsp_tuser[TILE*`YNK_TUSER_W+:`YNK_TUSER_W]),
            .m_crsp_tvalid (m_crsp_tvalid[TILE]),
            .m_crsp_tready (m_crsp_tready[TILE]),
            .m_crsp_tdata  (m_crsp_tdata[TILE*DATA_WIDTH+:DATA_WIDTH]),
            .m_crsp_tkeep  (m_crsp_tkeep[TILE*DATA_WIDTH/8+:DATA_WIDTH/8]),
            .m_crsp_tlast  (m_crsp_tlast[TILE]),
            .m_crsp_tid    (m_crsp_tid[TILE*`YNK_TID_W+:`YNK_TID_W]),
            .m_crsp_tdest  (m_crsp_tdest[TILE*`YNK_TILE_W+:`YNK_TILE_W]),
            .m_crsp_tuser  (m_crsp_tuser[TILE*`YNK_TUSER_W+:`YNK_TUSER_W])
        );
      end
    end
  endgenerate

  // Target network interfaces, west column then east column
  genvar ctrl;
  generate
    for (ctrl = 0; ctrl < CTRLS; ctrl = ctrl + 1) begin : g_ctrl
      localparam integer CTRL_X = (ctrl < CTRLS / 2) ? 0 : MESH_X - 1;
      localparam integer CTRL_Y = 2 * (ctrl % (CTRLS / 2)) + 1;
      localparam CTRL_TILE = CTRL_Y * MESH_X + CTRL_X;

      // Register the controller reset for the target NI and its node
      reg ctrl_reset_reg;
      always @(posedge clk) begin
        if (!rst_n) ctrl_reset_reg <= 1'b1;
        else ctrl_reset_reg <= !ctrl_rst_n[ctrl];
      end

      assign xni_reset[ctrl] = ctrl_reset_reg;

      // Load a copy of the controller reset, ORed with drain exclude, beside the
      // router, because the node register is far away at 8x8. The NI takes drain
      // exclude through a flop of its own, so it sees an exclusion in the same
      // cycle as the M port, one cycle after the node.
      reg mp_ni_reset_reg;
      reg ni_exclude_reg;
      always @(posedge clk) begin
        if (!rst_n) begin
          mp_ni_reset_reg <= 1'b1;
          ni_exclude_reg  <= 1'b0;
        end else begin
          mp_ni_reset_reg <= !ctrl_rst_n[ctrl] || xni_drain_exclude[ctrl];
          ni_exclude_reg  <= xni_drain_exclude[ctrl];
        end
      end

      assign mp_ni_reset[ctrl] = mp_ni_reset_reg;

      // The NI reset output repeats the registered reset, so it is left open
      /* verilator lint_off UNUSEDSIGNAL */
      wire target_ni_reset;
      /* verilator lint_on UNUSEDSIGNAL */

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
          .ctrl_rst_n       (!ctrl_reset_reg),
          .coord_x          (CTRL_X[`YNK_COORD_W-1:0]),
          .coord_y          (CTRL_Y[`YNK_COORD_W-1:0]),
          .init_done        (init_done),
          .cfg_route        (rt_export[CTRL_TILE*RX_W+:RX_W]),
          .cfg_quota        (xni_quota[ctrl*256+:256]),
          .cfg_grant_timeout(xni_grant_timeout[ctrl*16+:16]),
          .cfg_stop         (xni_stop),
          .drain_exclude    (ni_exclude_reg),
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
          .m_rtr_req        (mp_in_req[ctrl*`YNK_NQ_W+:`YNK_NQ_W]),
          .s_rtr_credit     (mp_in_credit[ctrl*NUM_VC+:NUM_VC]),
          .s_rtr_valid      (mp_out_valid[ctrl]),
          .s_rtr_flit       (mp_out_flit[ctrl*RF_W+:RF_W]),
          .m_rtr_credit     (mp_out_credit[ctrl*NUM_VC+:NUM_VC]),
          .ni_reset         (target_ni_reset),
          .rtr_rx_empty     (mp_ni_rx_empty[ctrl]),
          .idle             (xni_idle[ctrl*NUM_VC+:NUM_VC]),
          .evt_valid        (xni_evt_valid[ctrl]),
          .evt_code         (xni_evt_code[ctrl*EVT_CODE_W+:EVT_CODE_W]),
          .evt_data         (xni_evt_data[ctrl*EVT_DATA_W+:EVT_DATA_W]),
          .evt_lost         (xni_evt_lost[ctrl])
      );
    end
  endgenerate

endmodule
