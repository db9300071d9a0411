// Tile network interface
`include "ynk_defs.vh"

module ynk_tile_ni #(
    parameter FLIT_WIDTH   = `YNK_FLIT_WIDTH,
    parameter DATA_WIDTH   = `YNK_DATA_WIDTH,
    parameter ADDR_WIDTH   = `YNK_ADDR_WIDTH,
    parameter AXI_ID_WIDTH = `YNK_AXI_ID_WIDTH,
    parameter TNI_ENTRIES  = `YNK_TNI_ENTRIES,
    parameter VC_DEPTH     = `YNK_VC_DEPTH,
    parameter MESH_X       = `YNK_MESH_X,
    parameter MESH_Y       = `YNK_MESH_Y
) (
    input wire clk,
    input wire rst_n,
    input wire tile_rst_n,
    input wire fuse,

    // Position and start-up
    input wire [`YNK_COORD_W-1:0] coord_x,
    input wire [`YNK_COORD_W-1:0] coord_y,
    input wire                    init_done,
    input wire                    drain_exclude,
    input wire [`YNK_STAMP_W-1:0] net_tick,

    // Active configuration
    input wire [    `YNK_RX_W-1:0] cfg_route,
    input wire [              3:0] cfg_part,
    input wire [   ADDR_WIDTH-1:0] cfg_win_base,
    input wire [   ADDR_WIDTH-1:0] cfg_win_limit,
    input wire [       MESH_Y-1:0] cfg_ctrl_en,
    input wire [MESH_X*MESH_Y-1:0] cfg_member,
    input wire [             31:0] cfg_token,
    input wire [             31:0] cfg_timeouts,
    input wire [              3:0] cfg_epoch,
    input wire [  `YNK_NUM_VC-1:0] cfg_stop,

    // Tree number lookup in the node's active table
    output wire [`YNK_TILE_W-1:0] tree_req_tile,
    input  wire [`YNK_TNUM_W-1:0] tree_req_num,
    output wire [`YNK_TILE_W-1:0] tree_rsp_tile,
    input  wire [`YNK_TNUM_W-1:0] tree_rsp_num,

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
    input  wire                    s_axi_wvalid,
    output wire                    s_axi_wready,
    input  wire [  DATA_WIDTH-1:0] s_axi_wdata,
    input  wire [DATA_WIDTH/8-1:0] s_axi_wstrb,
    input  wire                    s_axi_wlast,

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
    input  wire                    s_creq_tvalid,
    output wire                    s_creq_tready,
    input  wire [  DATA_WIDTH-1:0] s_creq_tdata,
    input  wire [DATA_WIDTH/8-1:0] s_creq_tkeep,
    input  wire                    s_creq_tlast,
    input  wire [  `YNK_TID_W-1:0] s_creq_tid,
    input  wire [ `YNK_TILE_W-1:0] s_creq_tdest,
    input  wire [`YNK_TUSER_W-1:0] s_creq_tuser,

    // C_SNP from the tile
    input  wire                    s_csnp_tvalid,
    output wire                    s_csnp_tready,
    input  wire [  DATA_WIDTH-1:0] s_csnp_tdata,
    input  wire [DATA_WIDTH/8-1:0] s_csnp_tkeep,
    input  wire                    s_csnp_tlast,
    input  wire [  `YNK_TID_W-1:0] s_csnp_tid,
    input  wire [ `YNK_TILE_W-1:0] s_csnp_tdest,
    input  wire [`YNK_TUSER_W-1:0] s_csnp_tuser,

    // C_RSP from the tile
    input  wire                    s_crsp_tvalid,
    output wire                    s_crsp_tready,
    input  wire [  DATA_WIDTH-1:0] s_crsp_tdata,
    input  wire [DATA_WIDTH/8-1:0] s_crsp_tkeep,
    input  wire                    s_crsp_tlast,
    input  wire [  `YNK_TID_W-1:0] s_crsp_tid,
    input  wire [ `YNK_TILE_W-1:0] s_crsp_tdest,
    input  wire [`YNK_TUSER_W-1:0] s_crsp_tuser,

    // C_REQ to the tile
    output wire                    m_creq_tvalid,
    input  wire                    m_creq_tready,
    output wire [  DATA_WIDTH-1:0] m_creq_tdata,
    output wire [DATA_WIDTH/8-1:0] m_creq_tkeep,
    output wire                    m_creq_tlast,
    output wire [  `YNK_TID_W-1:0] m_creq_tid,
    output wire [ `YNK_TILE_W-1:0] m_creq_tdest,
    output wire [`YNK_TUSER_W-1:0] m_creq_tuser,

    // C_SNP to the tile
    output wire                    m_csnp_tvalid,
    input  wire                    m_csnp_tready,
    output wire [  DATA_WIDTH-1:0] m_csnp_tdata,
    output wire [DATA_WIDTH/8-1:0] m_csnp_tkeep,
    output wire                    m_csnp_tlast,
    output wire [  `YNK_TID_W-1:0] m_csnp_tid,
    output wire [ `YNK_TILE_W-1:0] m_csnp_tdest,
    output wire [`YNK_TUSER_W-1:0] m_csnp_tuser,

    // C_RSP to the tile
    output wire                    m_crsp_tvalid,
    input  wire                    m_crsp_tready,
    output wire [  DATA_WIDTH-1:0] m_crsp_tdata,
    output wire [DATA_WIDTH/8-1:0] m_crsp_tkeep,
    output wire                    m_crsp_tlast,
    output wire [  `YNK_TID_W-1:0] m_crsp_tid,
    output wire [ `YNK_TILE_W-1:0] m_crsp_tdest,
    output wire [`YNK_TUSER_W-1:0] m_crsp_tuser,

    // Router L port, injection
    output wire                             m_rtr_valid,
    output wire [`YNK_RF_W(FLIT_WIDTH)-1:0] m_rtr_flit,
    output wire [            `YNK_NQ_W-1:0] m_rtr_req,
    input  wire [          `YNK_NUM_VC-1:0] s_rtr_credit,

    // Router L port, ejection
    input  wire                             s_rtr_valid,
    input  wire [`YNK_RF_W(FLIT_WIDTH)-1:0] s_rtr_flit,
    output wire [          `YNK_NUM_VC-1:0] m_rtr_credit,
    output wire                             ni_reset,
    input  wire                             rtr_rx_empty,

    // Drain and events
    output wire [    `YNK_NUM_VC-1:0] idle,
    output wire                       evt_valid,
    output wire [`YNK_EVT_CODE_W-1:0] evt_code,
    output wire [`YNK_EVT_DATA_W-1:0] evt_data,
    output wire                       evt_lost
);

  localparam RF_W = `YNK_RF_W(FLIT_WIDTH);
  localparam NUM_VC = `YNK_NUM_VC;
  localparam X_W = $clog2(MESH_X);
  localparam Y_W = $clog2(MESH_Y);
  localparam TILE_IDX_W = X_W + Y_W;
  localparam NUM_EVT = 8;
  localparam NUM_LOCAL = 4;
  localparam [NUM_VC-1:0] EJECT_BUFFERED = 5'b10111;

  // Domain classes, whose class codes are also their positions on the domain buses
  localparam NUM_DOM = 3;
  localparam integer DOM_REQ = 0;
  localparam integer DOM_SNP = 1;
  localparam integer DOM_RSP = 2;
  localparam KEEP_W = DATA_WIDTH / 8;

  // Hold the NI in reset while fused
  wire ni_rst_n;
  wire accept_en;

  assign ni_rst_n  = rst_n && tile_rst_n && !fuse;
  assign ni_reset  = !ni_rst_n;
  assign accept_en = ni_rst_n && init_done;

  // Form the own tile number
  wire [TILE_IDX_W-1:0] own_tile;
  wire [`YNK_TILE_W+TILE_IDX_W-1:0] own_tile_wide;
  wire [`YNK_TILE_W-1:0] own_tdest;

  assign own_tile = {coord_y[Y_W-1:0], coord_x[X_W-1:0]};
  assign own_tile_wide = {{`YNK_TILE_W{1'b0}}, own_tile};
  assign own_tdest = own_tile_wide[`YNK_TILE_W-1:0];

  wire unused_tile_bits = ^own_tile_wide[`YNK_TILE_W+TILE_IDX_W-1:`YNK_TILE_W];

  // Per-class flit streams between the sides and the router port
  wire [NUM_VC-1:0] side_valid;
  wire [NUM_VC-1:0] side_ready;
  wire [NUM_VC*RF_W-1:0] side_flit;
  wire [NUM_VC-1:0] eject_valid;
  wire [NUM_VC-1:0] eject_ready;
  wire [NUM_VC*RF_W-1:0] eject_flit;
  wire [NUM_VC-1:0] eject_cut;
  wire [NUM_VC-1:0] inject_busy;

  // Local responses: three rejections and the snoop completion
  wire [NUM_LOCAL-1:0] local_valid;
  wire [NUM_LOCAL-1:0] local_ready;
  wire [NUM_LOCAL*`YNK_TID_W-1:0] local_tid;
  wire [NUM_LOCAL*`YNK_TILE_W-1:0] local_tdest;
  wire [NUM_LOCAL*`YNK_TUSER_W-1:0] local_tuser;
  wire merged_valid;
  wire merged_ready;
  wire [`YNK_TID_W-1:0] merged_tid;
  wire [`YNK_TILE_W-1:0] merged_tdest;
  wire [`YNK_TUSER_W-1:0] merged_tuser;

  // Snoop tags and acks
  wire tag_valid;
  wire [`YNK_STAG_W-1:0] tag;
  wire tag_none;
  wire tag_take;
  wire [`YNK_TID_W-1:0] tag_tid;
  wire ack_valid;
  wire [`YNK_TID_W-1:0] ack_tag;
  wire [`YNK_TILE_W-1:0] ack_src;
  wire cpl_timeout;
  wire bcast_busy;

  wire [NUM_DOM-1:0] stream_busy;
  wire axi_idle_mreq;
  wire axi_idle_mrsp;

  // Events of every part
  wire [NUM_EVT-1:0] part_evt_valid;
  wire [NUM_EVT*`YNK_EVT_CODE_W-1:0] part_evt_code;
  wire [NUM_EVT*`YNK_EVT_DATA_W-1:0] part_evt_data;


  // AXI side
  ynk_tni_axi #(
      .FLIT_WIDTH  (FLIT_WIDTH),
      .DATA_WIDTH  (DATA_WIDTH),
      .ADDR_WIDTH  (ADDR_WIDTH),
      .AXI_ID_WIDTH(AXI_ID_WIDTH),
      .TNI_ENTRIES (TNI_ENTRIES),
      .MESH_X      (MESH_X),
      .MESH_Y      (MESH_Y)
  ) u_axi (
      .clk           (clk),
      .rst_n         (ni_rst_n),
      .coord_x       (coord_x),
      .coord_y       (coord_y),
      .init_done     (accept_en),
      .cfg_route     (cfg_route),
      .cfg_part      (cfg_part),
      .cfg_win_base  (cfg_win_base),
      .cfg_win_limit (cfg_win_limit),
      .cfg_ctrl_en   (cfg_ctrl_en),
      .cfg_token     (cfg_token),
      .cfg_timeouts  (cfg_timeouts),
      .cfg_epoch     (cfg_epoch),
      .cfg_stop_mreq (cfg_stop[`YNK_CLS_M_REQ]),
      .net_tick      (net_tick),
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
      .m_mreq_valid  (side_valid[`YNK_CLS_M_REQ]),
      .m_mreq_ready  (side_ready[`YNK_CLS_M_REQ]),
      .m_mreq_flit   (side_flit[`YNK_CLS_M_REQ*RF_W+:RF_W]),
      .s_mrsp_valid  (eject_valid[`YNK_CLS_M_RSP]),
      .s_mrsp_ready  (eject_ready[`YNK_CLS_M_RSP]),
      .s_mrsp_flit   (eject_flit[`YNK_CLS_M_RSP*RF_W+:RF_W]),
      .s_mrsp_cut    (eject_cut[`YNK_CLS_M_RSP]),
      .idle_mreq     (axi_idle_mreq),
      .idle_mrsp     (axi_idle_mrsp),
      .evt_valid     (part_evt_valid[0]),
      .evt_code      (part_evt_code[0+:`YNK_EVT_CODE_W]),
      .evt_data      (part_evt_data[0+:`YNK_EVT_DATA_W])
  );

  // The tile never injects M_RSP and never receives M_REQ
  assign side_valid[`YNK_CLS_M_RSP] = 1'b0;
  assign side_flit[`YNK_CLS_M_RSP*RF_W+:RF_W] = {RF_W{1'b0}};
  assign eject_ready[`YNK_CLS_M_REQ] = 1'b0;

  wire unused_side_ready = side_ready[`YNK_CLS_M_RSP];
  wire [RF_W+1:0] unused_mreq_eject = {
    eject_valid[`YNK_CLS_M_REQ], eject_cut[`YNK_CLS_M_REQ], eject_flit[`YNK_CLS_M_REQ*RF_W+:RF_W]
  };

  // Domain streams in class order (C_REQ, C_SNP, C_RSP)
  wire [NUM_DOM-1:0] in_tvalid = {s_crsp_tvalid, s_csnp_tvalid, s_creq_tvalid};
  wire [NUM_DOM-1:0] in_tready;
  wire [NUM_DOM*DATA_WIDTH-1:0] in_tdata = {s_crsp_tdata, s_csnp_tdata, s_creq_tdata};
  wire [NUM_DOM*KEEP_W-1:0] in_tkeep = {s_crsp_tkeep, s_csnp_tkeep, s_creq_tkeep};
  wire [NUM_DOM-1:0] in_tlast = {s_crsp_tlast, s_csnp_tlast, s_creq_tlast};
  wire [NUM_DOM*`YNK_TID_W-1:0] in_tid = {s_crsp_tid, s_csnp_tid, s_creq_tid};
  wire [NUM_DOM*`YNK_TILE_W-1:0] in_tdest = {s_crsp_tdest, s_csnp_tdest, s_creq_tdest};
  wire [NUM_DOM*`YNK_TUSER_W-1:0] in_tuser = {s_crsp_tuser, s_csnp_tuser, s_creq_tuser};

  assign {s_crsp_tready, s_csnp_tready, s_creq_tready} = in_tready;

  // Tree lookups of C_REQ and C_RSP, since a snoop follows the spanning tree
  wire [NUM_DOM*`YNK_TILE_W-1:0] tree_tile;
  wire [NUM_DOM*`YNK_TNUM_W-1:0] tree_num = {tree_rsp_num, {`YNK_TNUM_W{1'b0}}, tree_req_num};

  assign tree_req_tile = tree_tile[DOM_REQ*`YNK_TILE_W+:`YNK_TILE_W];
  assign tree_rsp_tile = tree_tile[DOM_RSP*`YNK_TILE_W+:`YNK_TILE_W];

  wire [`YNK_TILE_W-1:0] unused_snoop_tree_tile = tree_tile[DOM_SNP*`YNK_TILE_W+:`YNK_TILE_W];

  // Snoop tags, taken by the C_SNP ingress only
  wire [NUM_DOM-1:0] stream_tag_take;
  wire [NUM_DOM*`YNK_TID_W-1:0] stream_tag_tid;

  assign tag_take = stream_tag_take[DOM_SNP];
  assign tag_tid  = stream_tag_tid[DOM_SNP*`YNK_TID_W+:`YNK_TID_W];

  wire [2*`YNK_TID_W+1:0] unused_stream_tags = {
    stream_tag_take[DOM_RSP],
    stream_tag_take[DOM_REQ],
    stream_tag_tid[DOM_RSP*`YNK_TID_W+:`YNK_TID_W],
    stream_tag_tid[DOM_REQ*`YNK_TID_W+:`YNK_TID_W]
  };

  // Domain ingress, one per class
  genvar cls;
  generate
    for (cls = 0; cls < NUM_DOM; cls = cls + 1) begin : g_dom_in
      localparam SNOOP = (cls == DOM_SNP) ? 1 : 0;

      ynk_tni_stream_in #(
          .FLIT_WIDTH(FLIT_WIDTH),
          .DATA_WIDTH(DATA_WIDTH),
          .MESH_X    (MESH_X),
          .MESH_Y    (MESH_Y),
          .CLS       (cls),
          .SNOOP     (SNOOP)
      ) u_stream_in (
          .clk          (clk),
          .rst_n        (ni_rst_n),
          .enable       (accept_en),
          .coord_x      (coord_x),
          .coord_y      (coord_y),
          .cfg_dom_route(cfg_route[`YNK_RX_DOM]),
          .cfg_tmode    (cfg_route[`YNK_RX_TMODE]),
          .cfg_tparent  (cfg_route[`YNK_RX_TPARENT]),
          .cfg_tnum     (cfg_route[`YNK_RX_TNUM]),
          .cfg_trange   (cfg_route[`YNK_RX_TRANGE]),
          .cfg_part     (cfg_part),
          .cfg_member   (cfg_member),
          .cfg_stop     (cfg_stop[cls]),
          .net_tick     (net_tick),
          .tree_tile    (tree_tile[cls*`YNK_TILE_W+:`YNK_TILE_W]),
          .tree_num     (tree_num[cls*`YNK_TNUM_W+:`YNK_TNUM_W]),
          .s_tvalid     (in_tvalid[cls]),
          .s_tready     (in_tready[cls]),
          .s_tdata      (in_tdata[cls*DATA_WIDTH+:DATA_WIDTH]),
          .s_tkeep      (in_tkeep[cls*KEEP_W+:KEEP_W]),
          .s_tlast      (in_tlast[cls]),
          .s_tid        (in_tid[cls*`YNK_TID_W+:`YNK_TID_W]),
          .s_tdest      (in_tdest[cls*`YNK_TILE_W+:`YNK_TILE_W]),
          .s_tuser      (in_tuser[cls*`YNK_TUSER_W+:`YNK_TUSER_W]),
          .m_valid      (side_valid[cls]),
          .m_ready      (side_ready[cls]),
          .m_flit       (side_flit[cls*RF_W+:RF_W]),
          .m_rej_valid  (local_valid[cls]),
          .m_rej_ready  (local_ready[cls]),
          .m_rej_tid    (local_tid[cls*`YNK_TID_W+:`YNK_TID_W]),
          .m_rej_tdest  (local_tdest[cls*`YNK_TILE_W+:`YNK_TILE_W]),
          .s_tag_valid  (SNOOP ? tag_valid : 1'b0),
          .s_tag        (SNOOP ? tag : {`YNK_STAG_W{1'b0}}),
          .s_tag_none   (SNOOP ? tag_none : 1'b0),
          .m_tag_take   (stream_tag_take[cls]),
          .m_tag_tid    (stream_tag_tid[cls*`YNK_TID_W+:`YNK_TID_W]),
          .busy         (stream_busy[cls]),
          .evt_valid    (part_evt_valid[1+cls]),
          .evt_data     (part_evt_data[(1+cls)*`YNK_EVT_DATA_W+:`YNK_EVT_DATA_W])
      );
    end
  endgenerate

  // Rejections carry the error flag
  assign local_tuser[0*`YNK_TUSER_W+:`YNK_TUSER_W] = 16'd1 << `YNK_TUSER_ERR;
  assign local_tuser[1*`YNK_TUSER_W+:`YNK_TUSER_W] = 16'd1 << `YNK_TUSER_ERR;
  assign local_tuser[2*`YNK_TUSER_W+:`YNK_TUSER_W] = 16'd1 << `YNK_TUSER_ERR;

  // Broadcast and acknowledgement unit
  ynk_tni_bcast #(
      .MESH_X(MESH_X),
      .MESH_Y(MESH_Y)
  ) u_bcast (
      .clk              (clk),
      .rst_n            (ni_rst_n),
      .coord_x          (coord_x),
      .coord_y          (coord_y),
      .cfg_member       (cfg_member),
      .cfg_epoch        (cfg_epoch),
      .cfg_snoop_timeout(cfg_timeouts[31:16]),
      .m_tag_valid      (tag_valid),
      .m_tag            (tag),
      .m_tag_none       (tag_none),
      .s_tag_take       (tag_take),
      .s_tag_tid        (tag_tid),
      .s_ack_valid      (ack_valid),
      .s_ack_tag        (ack_tag),
      .s_ack_src        (ack_src),
      .m_cpl_valid      (local_valid[3]),
      .m_cpl_ready      (local_ready[3]),
      .m_cpl_tid        (local_tid[3*`YNK_TID_W+:`YNK_TID_W]),
      .m_cpl_timeout    (cpl_timeout),
      .busy             (bcast_busy),
      .evt_valid        (part_evt_valid[4]),
      .evt_data         (part_evt_data[4*`YNK_EVT_DATA_W+:`YNK_EVT_DATA_W])
  );

  // Completions go to the snooping tile itself
  assign local_tdest[3*`YNK_TILE_W+:`YNK_TILE_W] = own_tdest;
  assign local_tuser[3*`YNK_TUSER_W+:`YNK_TUSER_W] =
      (16'd1 << `YNK_TUSER_ACK) | ({15'd0, cpl_timeout} << `YNK_TUSER_ERR);

  ynk_tni_stream_local #(
      .NUM_SRC(NUM_LOCAL)
  ) u_local (
      .clk    (clk),
      .rst_n  (ni_rst_n),
      .s_valid(local_valid),
      .s_ready(local_ready),
      .s_tid  (local_tid),
      .s_tdest(local_tdest),
      .s_tuser(local_tuser),
      .m_valid(merged_valid),
      .m_ready(merged_ready),
      .m_tid  (merged_tid),
      .m_tdest(merged_tdest),
      .m_tuser(merged_tuser)
  );

  // Domain streams to the tile in class order
  wire [NUM_DOM-1:0] out_tvalid;
  wire [NUM_DOM-1:0] out_tready = {m_crsp_tready, m_csnp_tready, m_creq_tready};
  wire [NUM_DOM*DATA_WIDTH-1:0] out_tdata;
  wire [NUM_DOM*KEEP_W-1:0] out_tkeep;
  wire [NUM_DOM-1:0] out_tlast;
  wire [NUM_DOM*`YNK_TID_W-1:0] out_tid;
  wire [NUM_DOM*`YNK_TILE_W-1:0] out_tdest;
  wire [NUM_DOM*`YNK_TUSER_W-1:0] out_tuser;

  assign {m_crsp_tvalid, m_csnp_tvalid, m_creq_tvalid} = out_tvalid;
  assign {m_crsp_tdata, m_csnp_tdata, m_creq_tdata} = out_tdata;
  assign {m_crsp_tkeep, m_csnp_tkeep, m_creq_tkeep} = out_tkeep;
  assign {m_crsp_tlast, m_csnp_tlast, m_creq_tlast} = out_tlast;
  assign {m_crsp_tid, m_csnp_tid, m_creq_tid} = out_tid;
  assign {m_crsp_tdest, m_csnp_tdest, m_creq_tdest} = out_tdest;
  assign {m_crsp_tuser, m_csnp_tuser, m_creq_tuser} = out_tuser;

  // Local responses and snoop acks, on the C_RSP delivery only
  wire [NUM_DOM-1:0] stream_local_ready;
  wire [NUM_DOM-1:0] stream_ack_valid;
  wire [NUM_DOM*`YNK_TID_W-1:0] stream_ack_tag;
  wire [NUM_DOM*`YNK_TILE_W-1:0] stream_ack_src;

  assign merged_ready = stream_local_ready[DOM_RSP];
  assign ack_valid = stream_ack_valid[DOM_RSP];
  assign ack_tag = stream_ack_tag[DOM_RSP*`YNK_TID_W+:`YNK_TID_W];
  assign ack_src = stream_ack_src[DOM_RSP*`YNK_TILE_W+:`YNK_TILE_W];

  wire [2*(`YNK_TID_W+`YNK_TILE_W+2)-1:0] unused_stream_acks = {
    stream_local_ready[DOM_SNP],
    stream_local_ready[DOM_REQ],
    stream_ack_valid[DOM_SNP],
    stream_ack_valid[DOM_REQ],
    stream_ack_tag[DOM_SNP*`YNK_TID_W+:`YNK_TID_W],
    stream_ack_tag[DOM_REQ*`YNK_TID_W+:`YNK_TID_W],
    stream_ack_src[DOM_SNP*`YNK_TILE_W+:`YNK_TILE_W],
    stream_ack_src[DOM_REQ*`YNK_TILE_W+:`YNK_TILE_W]
  };

  // Domain delivery, one per class
  generate
    for (cls = 0; cls < NUM_DOM; cls = cls + 1) begin : g_dom_out
      localparam RESPONSE = (cls == DOM_RSP) ? 1 : 0;

      ynk_tni_stream_out #(
          .FLIT_WIDTH(FLIT_WIDTH),
          .DATA_WIDTH(DATA_WIDTH),
          .MESH_X    (MESH_X),
          .MESH_Y    (MESH_Y),
          .ACK_SPLIT (RESPONSE),
          .LOCAL     (RESPONSE)
      ) u_stream_out (
          .clk          (clk),
          .rst_n        (ni_rst_n),
          .coord_x      (coord_x),
          .coord_y      (coord_y),
          .s_valid      (eject_valid[cls]),
          .s_ready      (eject_ready[cls]),
          .s_flit       (eject_flit[cls*RF_W+:RF_W]),
          .s_cut        (eject_cut[cls]),
          .s_local_valid(RESPONSE ? merged_valid : 1'b0),
          .s_local_ready(stream_local_ready[cls]),
          .s_local_tid  (RESPONSE ? merged_tid : {`YNK_TID_W{1'b0}}),
          .s_local_tdest(RESPONSE ? merged_tdest : {`YNK_TILE_W{1'b0}}),
          .s_local_tuser(RESPONSE ? merged_tuser : {`YNK_TUSER_W{1'b0}}),
          .m_tvalid     (out_tvalid[cls]),
          .m_tready     (out_tready[cls]),
          .m_tdata      (out_tdata[cls*DATA_WIDTH+:DATA_WIDTH]),
          .m_tkeep      (out_tkeep[cls*KEEP_W+:KEEP_W]),
          .m_tlast      (out_tlast[cls]),
          .m_tid        (out_tid[cls*`YNK_TID_W+:`YNK_TID_W]),
          .m_tdest      (out_tdest[cls*`YNK_TILE_W+:`YNK_TILE_W]),
          .m_tuser      (out_tuser[cls*`YNK_TUSER_W+:`YNK_TUSER_W]),
          .m_ack_valid  (stream_ack_valid[cls]),
          .m_ack_tag    (stream_ack_tag[cls*`YNK_TID_W+:`YNK_TID_W]),
          .m_ack_src    (stream_ack_src[cls*`YNK_TILE_W+:`YNK_TILE_W]),
          .evt_valid    (part_evt_valid[5+cls]),
          .evt_data     (part_evt_data[(5+cls)*`YNK_EVT_DATA_W+:`YNK_EVT_DATA_W])
      );
    end
  endgenerate

  // Injection arbiter, credits and output register
  ynk_tni_inject #(
      .FLIT_WIDTH(FLIT_WIDTH),
      .VC_DEPTH  (VC_DEPTH)
  ) u_inject (
      .clk         (clk),
      .rst_n       (ni_rst_n),
      .cfg_stop    (cfg_stop),
      .rtr_rx_empty(rtr_rx_empty),
      .s_valid     (side_valid),
      .s_ready     (side_ready),
      .s_flit      (side_flit),
      .m_rtr_valid (m_rtr_valid),
      .m_rtr_flit  (m_rtr_flit),
      .m_rtr_req   (m_rtr_req),
      .s_rtr_credit(s_rtr_credit),
      .busy        (inject_busy)
  );

  // Eject buffers
  ynk_tni_eject #(
      .FLIT_WIDTH(FLIT_WIDTH),
      .VC_DEPTH  (VC_DEPTH),
      .BUFFERED  (EJECT_BUFFERED)
  ) u_eject (
      .clk          (clk),
      .rst_n        (ni_rst_n),
      .drain_exclude(drain_exclude),
      .s_rtr_valid  (s_rtr_valid),
      .s_rtr_flit   (s_rtr_flit),
      .m_rtr_credit (m_rtr_credit),
      .m_valid      (eject_valid),
      .m_ready      (eject_ready),
      .m_flit       (eject_flit),
      .m_cut        (eject_cut)
  );

  // Report idle per class, counting held messages only while the class runs
  assign idle[`YNK_CLS_C_REQ] = !inject_busy[`YNK_CLS_C_REQ] &&
      (cfg_stop[`YNK_CLS_C_REQ] || !stream_busy[DOM_REQ]);
  assign idle[`YNK_CLS_C_SNP] = !inject_busy[`YNK_CLS_C_SNP] &&
      (cfg_stop[`YNK_CLS_C_SNP] || !stream_busy[DOM_SNP]) && !bcast_busy;
  assign idle[`YNK_CLS_C_RSP] = !inject_busy[`YNK_CLS_C_RSP] &&
      (cfg_stop[`YNK_CLS_C_RSP] || !stream_busy[DOM_RSP]);
  assign idle[`YNK_CLS_M_REQ] = !inject_busy[`YNK_CLS_M_REQ] && axi_idle_mreq;
  assign idle[`YNK_CLS_M_RSP] = !inject_busy[`YNK_CLS_M_RSP] && axi_idle_mrsp;

  // Tag stream events with their codes
  assign part_evt_code[1*`YNK_EVT_CODE_W+:`YNK_EVT_CODE_W] = `YNK_EVT_MSG_REJECT;
  assign part_evt_code[2*`YNK_EVT_CODE_W+:`YNK_EVT_CODE_W] = `YNK_EVT_MSG_REJECT;
  assign part_evt_code[3*`YNK_EVT_CODE_W+:`YNK_EVT_CODE_W] = `YNK_EVT_MSG_REJECT;
  assign part_evt_code[4*`YNK_EVT_CODE_W+:`YNK_EVT_CODE_W] = `YNK_EVT_STALE_ACK;
  assign part_evt_code[5*`YNK_EVT_CODE_W+:`YNK_EVT_CODE_W] = `YNK_EVT_TRUNCATED;
  assign part_evt_code[6*`YNK_EVT_CODE_W+:`YNK_EVT_CODE_W] = `YNK_EVT_TRUNCATED;
  assign part_evt_code[7*`YNK_EVT_CODE_W+:`YNK_EVT_CODE_W] = `YNK_EVT_TRUNCATED;

  // Merge events, lowest index first
  reg evt_valid_reg;
  reg evt_lost_reg;
  reg [`YNK_EVT_CODE_W-1:0] evt_code_reg;
  reg [`YNK_EVT_DATA_W-1:0] evt_data_reg;
  reg [`YNK_EVT_CODE_W-1:0] evt_code_pick;
  reg [`YNK_EVT_DATA_W-1:0] evt_data_pick;
  wire evt_several;

  integer e;
  always @(*) begin
    evt_code_pick = `YNK_EVT_NONE;
    evt_data_pick = {`YNK_EVT_DATA_W{1'b0}};
    for (e = NUM_EVT - 1; e >= 0; e = e - 1) begin
      if (part_evt_valid[e]) begin
        evt_code_pick = part_evt_code[e*`YNK_EVT_CODE_W+:`YNK_EVT_CODE_W];
        evt_data_pick = part_evt_data[e*`YNK_EVT_DATA_W+:`YNK_EVT_DATA_W];
      end
    end
  end

  assign evt_several = |(part_evt_valid & (part_evt_valid - 1'b1));

  always @(posedge clk) begin
    if (!ni_rst_n) begin
      evt_valid_reg <= 1'b0;
      evt_lost_reg  <= 1'b0;
      evt_code_reg  <= `YNK_EVT_NONE;
      evt_data_reg  <= {`YNK_EVT_DATA_W{1'b0}};
    end else begin
      evt_valid_reg <= |part_evt_valid;
      evt_lost_reg  <= evt_several;
      evt_code_reg  <= evt_code_pick;
      evt_data_reg  <= evt_data_pick;
    end
  end

  assign evt_valid = evt_valid_reg;
  assign evt_lost  = evt_lost_reg;
  assign evt_code  = evt_code_reg;
  assign evt_data  = evt_data_reg;

endmodule
