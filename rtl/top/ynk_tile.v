// Mesh tile
`include "ynk_defs.vh"

module ynk_tile #(
    parameter MESH_X       = `YNK_MESH_X,
    parameter MESH_Y       = `YNK_MESH_Y,
    parameter FLIT_WIDTH   = `YNK_FLIT_WIDTH,
    parameter DATA_WIDTH   = `YNK_DATA_WIDTH,
    parameter ADDR_WIDTH   = `YNK_ADDR_WIDTH,
    parameter AXI_ID_WIDTH = `YNK_AXI_ID_WIDTH,
    parameter VC_DEPTH     = `YNK_VC_DEPTH,
    parameter RETRY_DEPTH  = `YNK_RETRY_DEPTH,
    parameter TNI_ENTRIES  = `YNK_TNI_ENTRIES,
    parameter HAS_M        = 0
) (
    input wire clk,
    input wire rst_n,
    input wire tile_rst_n,
    input wire fuse,

    // Position, tied at the top level
    input wire [`YNK_COORD_W-1:0] coord_x,
    input wire [`YNK_COORD_W-1:0] coord_y,
    input wire [`YNK_NODE_W-1:0] node_id,
    input wire [`YNK_NUM_MESH_PORTS-1:0] link_present,

    // Configuration tree
    input  wire                   init_done,
    input  wire [  `YNK_CT_W-1:0] s_ct_word,
    output wire                   m_rd_valid,
    output wire [           31:0] m_rd_data,
    output wire [`YNK_NUM_VC-1:0] node_idle,
    output wire                   node_pending,
    input  wire [`YNK_NUM_VC-1:0] cfg_drain_prio,
    input  wire [`YNK_NUM_VC-1:0] cfg_stop,

    // Neighbours
    output wire [                                `YNK_RX_W-1:0] rt_export,
    input  wire [            `YNK_NUM_MESH_PORTS*`YNK_RX_W-1:0] nbr_export,
    output wire [`YNK_NUM_MESH_PORTS*`YNK_LF_W(FLIT_WIDTH)-1:0] m_link_flit,
    input  wire [            `YNK_NUM_MESH_PORTS*`YNK_SB_W-1:0] s_link_sb,
    input  wire [`YNK_NUM_MESH_PORTS*`YNK_LF_W(FLIT_WIDTH)-1:0] s_link_flit,
    output wire [            `YNK_NUM_MESH_PORTS*`YNK_SB_W-1:0] m_link_sb,

    // Target NI port, open when HAS_M is 0
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire                             s_mp_valid,
    input  wire [`YNK_RF_W(FLIT_WIDTH)-1:0] s_mp_flit,
    input  wire [            `YNK_NQ_W-1:0] s_mp_req,
    output wire [          `YNK_NUM_VC-1:0] m_mp_credit,
    output wire                             m_mp_valid,
    output wire [`YNK_RF_W(FLIT_WIDTH)-1:0] m_mp_flit,
    input  wire [          `YNK_NUM_VC-1:0] s_mp_credit,
    input  wire                             mp_ni_reset,
    output wire                             mp_ni_rx_empty,
    /* verilator lint_on UNUSEDSIGNAL */

    // AXI4 write address
    input  wire                    s_axi_awvalid,
    output wire                    s_axi_awready,
    input  wire [AXI_ID_WIDTH-1:0] s_axi_awid,
    input  wire [  ADDR_WIDTH-1:0] s_axi_awaddr,
    input  wire [             7:0] s_axi_awlen,
    input  wire [             2:0] s_axi_awsize,
    input  wire [             1:0] s_axi_awburst,
    input  wire                    s_axi_awlock,
    input  wire [             3:0] s_axi_awcache,
    input  wire [             2:0] s_axi_awprot,
    input  wire [             3:0] s_axi_awqos,
    input  wire [             3:0] s_axi_awregion,

    // AXI4 write data
    input wire s_axi_wvalid,
    output wire s_axi_wready,
    input wire [DATA_WIDTH-1:0] s_axi_wdata,
    input wire [DATA_WIDTH/8-1:0] s_axi_wstrb,
    input wire s_axi_wlast,

    // AXI4 write response
    output wire                    s_axi_bvalid,
    input  wire                    s_axi_bready,
    output wire [AXI_ID_WIDTH-1:0] s_axi_bid,
    output wire [             1:0] s_axi_bresp,

    // AXI4 read address
    input  wire                    s_axi_arvalid,
    output wire                    s_axi_arready,
    input  wire [AXI_ID_WIDTH-1:0] s_axi_arid,
    input  wire [  ADDR_WIDTH-1:0] s_axi_araddr,
    input  wire [             7:0] s_axi_arlen,
    input  wire [             2:0] s_axi_arsize,
    input  wire [             1:0] s_axi_arburst,
    input  wire                    s_axi_arlock,
    input  wire [             3:0] s_axi_arcache,
    input  wire [             2:0] s_axi_arprot,
    input  wire [             3:0] s_axi_arqos,
    input  wire [             3:0] s_axi_arregion,

    // AXI4 read data
    output wire                    s_axi_rvalid,
    input  wire                    s_axi_rready,
    output wire [AXI_ID_WIDTH-1:0] s_axi_rid,
    output wire [  DATA_WIDTH-1:0] s_axi_rdata,
    output wire [             1:0] s_axi_rresp,
    output wire                    s_axi_rlast,

    // C_REQ from the tile
    input wire s_creq_tvalid,
    output wire s_creq_tready,
    input wire [DATA_WIDTH-1:0] s_creq_tdata,
    input wire [DATA_WIDTH/8-1:0] s_creq_tkeep,
    input wire s_creq_tlast,
    input wire [`YNK_TID_W-1:0] s_creq_tid,
    input wire [`YNK_TILE_W-1:0] s_creq_tdest,
    input wire [`YNK_TUSER_W-1:0] s_creq_tuser,

    // C_SNP from the tile
    input wire s_csnp_tvalid,
    output wire s_csnp_tready,
    input wire [DATA_WIDTH-1:0] s_csnp_tdata,
    input wire [DATA_WIDTH/8-1:0] s_csnp_tkeep,
    input wire s_csnp_tlast,
    input wire [`YNK_TID_W-1:0] s_csnp_tid,
    input wire [`YNK_TILE_W-1:0] s_csnp_tdest,
    input wire [`YNK_TUSER_W-1:0] s_csnp_tuser,

    // C_RSP from the tile
    input wire s_crsp_tvalid,
    output wire s_crsp_tready,
    input wire [DATA_WIDTH-1:0] s_crsp_tdata,
    input wire [DATA_WIDTH/8-1:0] s_crsp_tkeep,
    input wire s_crsp_tlast,
    input wire [`YNK_TID_W-1:0] s_crsp_tid,
    input wire [`YNK_TILE_W-1:0] s_crsp_tdest,
    input wire [`YNK_TUSER_W-1:0] s_crsp_tuser,

    // C_REQ to the tile
    output wire m_creq_tvalid,
    input wire m_creq_tready,
    output wire [DATA_WIDTH-1:0] m_creq_tdata,
    output wire [DATA_WIDTH/8-1:0] m_creq_tkeep,
    output wire m_creq_tlast,
    output wire [`YNK_TID_W-1:0] m_creq_tid,
    output wire [`YNK_TILE_W-1:0] m_creq_tdest,
    output wire [`YNK_TUSER_W-1:0] m_creq_tuser,

    // C_SNP to the tile
    output wire m_csnp_tvalid,
    input wire m_csnp_tready,
    output wire [DATA_WIDTH-1:0] m_csnp_tdata,
    output wire [DATA_WIDTH/8-1:0] m_csnp_tkeep,
    output wire m_csnp_tlast,
    output wire [`YNK_TID_W-1:0] m_csnp_tid,
    output wire [`YNK_TILE_W-1:0] m_csnp_tdest,
    output wire [`YNK_TUSER_W-1:0] m_csnp_tuser,

    // C_RSP to the tile
    output wire m_crsp_tvalid,
    input wire m_crsp_tready,
    output wire [DATA_WIDTH-1:0] m_crsp_tdata,
    output wire [DATA_WIDTH/8-1:0] m_crsp_tkeep,
    output wire m_crsp_tlast,
    output wire [`YNK_TID_W-1:0] m_crsp_tid,
    output wire [`YNK_TILE_W-1:0] m_crsp_tdest,
    output wire [`YNK_TUSER_W-1:0] m_crsp_tuser
);

  localparam RF_W = `YNK_RF_W(FLIT_WIDTH);
  localparam NUM_VC = `YNK_NUM_VC;

  // Register the NI reset once for the NI, its router port and its node. The pins are
  // synchronous, so no synchronizer is needed, and rst_n or an active transit-only bit
  // holds the NI in reset as well.
  wire tni_transit;
  reg  ni_reset_reg;
  always @(posedge clk) begin
    if (!rst_n) ni_reset_reg <= 1'b1;
    else ni_reset_reg <= !tile_rst_n || fuse || tni_transit;
  end

  // Router configuration and status
  wire [          `YNK_RX_W-1:0] cfg_route;
  wire [          `YNK_LC_W-1:0] cfg_link;
  wire                           cfg_drain_exclude;
  wire [             NUM_VC-1:0] rt_idle;
  wire                           rt_evt_valid;
  wire                           rt_evt_ready;
  wire [    `YNK_EVT_CODE_W-1:0] rt_evt_code;
  wire [    `YNK_EVT_DATA_W-1:0] rt_evt_data;
  wire                           rt_evt_lost;
  wire [`YNK_NUM_MESH_PORTS-1:0] rt_link_failed;
  wire [       `YNK_STAMP_W-1:0] rt_net_tick;

  // Tile NI configuration and status
  wire [                    3:0] tni_part;
  wire [         ADDR_WIDTH-1:0] tni_win_base;
  wire [         ADDR_WIDTH-1:0] tni_win_limit;
  wire [             MESH_Y-1:0] tni_ctrl_en;
  wire [      MESH_X*MESH_Y-1:0] tni_member;
  wire [                   31:0] tni_token;
  wire [                   31:0] tni_timeouts;
  wire [                    3:0] tni_epoch;
  wire [        `YNK_TILE_W-1:0] tni_req_tile;
  wire [        `YNK_TNUM_W-1:0] tni_req_num;
  wire [        `YNK_TILE_W-1:0] tni_rsp_tile;
  wire [        `YNK_TNUM_W-1:0] tni_rsp_num;
  wire [             NUM_VC-1:0] tni_idle;
  wire                           tni_evt_valid;
  wire [    `YNK_EVT_CODE_W-1:0] tni_evt_code;
  wire [    `YNK_EVT_DATA_W-1:0] tni_evt_data;
  wire                           tni_evt_lost;

  // L port
  wire                           l_in_valid;
  wire [               RF_W-1:0] l_in_flit;
  wire [          `YNK_NQ_W-1:0] l_in_req;
  wire [             NUM_VC-1:0] l_in_credit;
  wire                           l_out_valid;
  wire [               RF_W-1:0] l_out_flit;
  wire [             NUM_VC-1:0] l_out_credit;
  wire                           l_ni_rx_empty;

  // The NI reset output repeats the registered reset, so it is left open
  /* verilator lint_off UNUSEDSIGNAL */
  wire                           tni_reset;
  /* verilator lint_on UNUSEDSIGNAL */

  // Configuration node
  ynk_cfg_node #(
      .MESH_X    (MESH_X),
      .MESH_Y    (MESH_Y),
      .ADDR_WIDTH(ADDR_WIDTH)
  ) u_node (
      .clk             (clk),
      .rst_n           (rst_n),
      .coord_x         (coord_x),
      .coord_y         (coord_y),
      .node_id         (node_id),
      .fuse            (fuse),
      .tile_rst_n      (!ni_reset_reg),
      .s_ct_word       (s_ct_word),
      .m_rd_valid      (m_rd_valid),
      .m_rd_data       (m_rd_data),
      .idle_out        (node_idle),
      .evt_pending     (node_pending),
      .rt_cfg_route    (cfg_route),
      .rt_cfg_link     (cfg_link),
      .rt_drain_exclude(cfg_drain_exclude),
      .rt_idle         (rt_idle),
      .rt_link_failed  (rt_link_failed),
      .rt_evt_valid    (rt_evt_valid),
      .rt_evt_ready    (rt_evt_ready),
      .rt_evt_code     (rt_evt_code),
      .rt_evt_data     (rt_evt_data),
      .rt_evt_lost     (rt_evt_lost),
      .tni_part        (tni_part),
      .tni_win_base    (tni_win_base),
      .tni_win_limit   (tni_win_limit),
      .tni_ctrl_en     (tni_ctrl_en),
      .tni_member      (tni_member),
      .tni_token       (tni_token),
      .tni_timeouts    (tni_timeouts),
      .tni_epoch       (tni_epoch),
      .tni_transit     (tni_transit),
      .tni_req_tile    (tni_req_tile),
      .tni_req_num     (tni_req_num),
      .tni_rsp_tile    (tni_rsp_tile),
      .tni_rsp_num     (tni_rsp_num),
      .tni_idle        (tni_idle),
      .tni_evt_valid   (tni_evt_valid),
      .tni_evt_code    (tni_evt_code),
      .tni_evt_data    (tni_evt_data),
      .tni_evt_lost    (tni_evt_lost)
  );

  // Router
  ynk_router #(
      .FLIT_WIDTH (FLIT_WIDTH),
      .VC_DEPTH   (VC_DEPTH),
      .RETRY_DEPTH(RETRY_DEPTH),
      .HAS_M      (HAS_M)
  ) u_router (
      .clk              (clk),
      .rst_n            (rst_n),
      .coord_x          (coord_x),
      .coord_y          (coord_y),
      .cfg_route        (cfg_route),
      .cfg_link         (cfg_link),
      .cfg_drain_exclude(cfg_drain_exclude),
      .cfg_drain_prio   (cfg_drain_prio),
      .rt_export        (rt_export),
      .nbr_export       (nbr_export),
      .link_present     (link_present),
      .m_link_flit      (m_link_flit),
      .s_link_sb        (s_link_sb),
      .s_link_flit      (s_link_flit),
      .m_link_sb        (m_link_sb),
      .s_l_valid        (l_in_valid),
      .s_l_flit         (l_in_flit),
      .s_l_req          (l_in_req),
      .m_l_credit       (l_in_credit),
      .m_l_valid        (l_out_valid),
      .m_l_flit         (l_out_flit),
      .s_l_credit       (l_out_credit),
      .l_ni_reset       (ni_reset_reg),
      .l_ni_rx_empty    (l_ni_rx_empty),
      .net_tick         (rt_net_tick),
      .s_mp_valid       (s_mp_valid),
      .s_mp_flit        (s_mp_flit),
      .s_mp_req         (s_mp_req),
      .m_mp_credit      (m_mp_credit),
      .m_mp_valid       (m_mp_valid),
      .m_mp_flit        (m_mp_flit),
      .s_mp_credit      (s_mp_credit),
      .mp_ni_reset      (mp_ni_reset),
      .mp_ni_rx_empty   (mp_ni_rx_empty),
      .idle             (rt_idle),
      .evt_valid        (rt_evt_valid),
      .evt_ready        (rt_evt_ready),
      .evt_code         (rt_evt_code),
      .evt_data         (rt_evt_data),
      .evt_lost         (rt_evt_lost),
      .link_failed      (rt_link_failed)
  );

  // Tile network interface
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
      .tile_rst_n    (!ni_reset_reg),
      // The strap reaches the NI through ni_reset_reg, as it reaches the router port
      .fuse          (1'b0),
      .coord_x       (coord_x),
      .coord_y       (coord_y),
      .init_done     (init_done),
      .drain_exclude (cfg_drain_exclude),
      .net_tick      (rt_net_tick),
      .cfg_route     (rt_export),
      .cfg_part      (tni_part),
      .cfg_win_base  (tni_win_base),
      .cfg_win_limit (tni_win_limit),
      .cfg_ctrl_en   (tni_ctrl_en),
      .cfg_member    (tni_member),
      .cfg_token     (tni_token),
      .cfg_timeouts  (tni_timeouts),
      .cfg_epoch     (tni_epoch),
      .cfg_stop      (cfg_stop),
      .tree_req_tile (tni_req_tile),
      .tree_req_num  (tni_req_num),
      .tree_rsp_tile (tni_rsp_tile),
      .tree_rsp_num  (tni_rsp_num),
      .s_axi_awvalid (s_axi_awvalid),
      .s_axi_awready (s_axi_awready),
      .s_axi_awid    (s_axi_awid),
      .s_axi_awaddr  (s_axi_awaddr),
      .s_axi_awlen   (s_axi_awlen),
      .s_axi_awsize  (s_axi_awsize),
      .s_axi_awburst (s_axi_awburst),
      .s_axi_awlock  (s_axi_awlock),
      .s_axi_awcache (s_axi_awcache),
      .s_axi_awprot  (s_axi_awprot),
      .s_axi_awqos   (s_axi_awqos),
      .s_axi_awregion(s_axi_awregion),
      .s_axi_wvalid  (s_axi_wvalid),
      .s_axi_wready  (s_axi_wready),
      .s_axi_wdata   (s_axi_wdata),
      .s_axi_wstrb   (s_axi_wstrb),
      .s_axi_wlast   (s_axi_wlast),
      .s_axi_bvalid  (s_axi_bvalid),
      .s_axi_bready  (s_axi_bready),
      .s_axi_bid     (s_axi_bid),
      .s_axi_bresp   (s_axi_bresp),
      .s_axi_arvalid (s_axi_arvalid),
      .s_axi_arready (s_axi_arready),
      .s_axi_arid    (s_axi_arid),
      .s_axi_araddr  (s_axi_araddr),
      .s_axi_arlen   (s_axi_arlen),
      .s_axi_arsize  (s_axi_arsize),
      .s_axi_arburst (s_axi_arburst),
      .s_axi_arlock  (s_axi_arlock),
      .s_axi_arcache (s_axi_arcache),
      .s_axi_arprot  (s_axi_arprot),
      .s_axi_arqos   (s_axi_arqos),
      .s_axi_arregion(s_axi_arregion),
      .s_axi_rvalid  (s_axi_rvalid),
      .s_axi_rready  (s_axi_rready),
      .s_axi_rid     (s_axi_rid),
      .s_axi_rdata   (s_axi_rdata),
      .s_axi_rresp   (s_axi_rresp),
      .s_axi_rlast   (s_axi_rlast),
      .s_creq_tvalid (s_creq_tvalid),
      .s_creq_tready (s_creq_tready),
      .s_creq_tdata  (s_creq_tdata),
      .s_creq_tkeep  (s_creq_tkeep),
      .s_creq_tlast  (s_creq_tlast),
      .s_creq_tid    (s_creq_tid),
      .s_creq_tdest  (s_creq_tdest),
      .s_creq_tuser  (s_creq_tuser),
      .s_csnp_tvalid (s_csnp_tvalid),
      .s_csnp_tready (s_csnp_tready),
      .s_csnp_tdata  (s_csnp_tdata),
      .s_csnp_tkeep  (s_csnp_tkeep),
      .s_csnp_tlast  (s_csnp_tlast),
      .s_csnp_tid    (s_csnp_tid),
      .s_csnp_tdest  (s_csnp_tdest),
      .s_csnp_tuser  (s_csnp_tuser),
      .s_crsp_tvalid (s_crsp_tvalid),
      .s_crsp_tready (s_crsp_tready),
      .s_crsp_tdata  (s_crsp_tdata),
      .s_crsp_tkeep  (s_crsp_tkeep),
      .s_crsp_tlast  (s_crsp_tlast),
      .s_crsp_tid    (s_crsp_tid),
      .s_crsp_tdest  (s_crsp_tdest),
      .s_crsp_tuser  (s_crsp_tuser),
      .m_creq_tvalid (m_creq_tvalid),
      .m_creq_tready (m_creq_tready),
      .m_creq_tdata  (m_creq_tdata),
      .m_creq_tkeep  (m_creq_tkeep),
      .m_creq_tlast  (m_creq_tlast),
      .m_creq_tid    (m_creq_tid),
      .m_creq_tdest  (m_creq_tdest),
      .m_creq_tuser  (m_creq_tuser),
      .m_csnp_tvalid (m_csnp_tvalid),
      .m_csnp_tready (m_csnp_tready),
      .m_csnp_tdata  (m_csnp_tdata),
      .m_csnp_tkeep  (m_csnp_tkeep),
      .m_csnp_tlast  (m_csnp_tlast),
      .m_csnp_tid    (m_csnp_tid),
      .m_csnp_tdest  (m_csnp_tdest),
      .m_csnp_tuser  (m_csnp_tuser),
      .m_crsp_tvalid (m_crsp_tvalid),
      .m_crsp_tready (m_crsp_tready),
      .m_crsp_tdata  (m_crsp_tdata),
      .m_crsp_tkeep  (m_crsp_tkeep),
      .m_crsp_tlast  (m_crsp_tlast),
      .m_crsp_tid    (m_crsp_tid),
      .m_crsp_tdest  (m_crsp_tdest),
      .m_crsp_tuser  (m_crsp_tuser),
      .m_rtr_valid   (l_in_valid),
      .m_rtr_flit    (l_in_flit),
      .m_rtr_req     (l_in_req),
      .s_rtr_credit  (l_in_credit),
      .s_rtr_valid   (l_out_valid),
      .s_rtr_flit    (l_out_flit),
      .m_rtr_credit  (l_out_credit),
      .ni_reset      (tni_reset),
      .rtr_rx_empty  (l_ni_rx_empty),
      .idle          (tni_idle),
      .evt_valid     (tni_evt_valid),
      .evt_code      (tni_evt_code),
      .evt_data      (tni_evt_data),
      .evt_lost      (tni_evt_lost)
  );

endmodule
