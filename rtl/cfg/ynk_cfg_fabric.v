// Configuration fabric
`include "ynk_defs.vh"

module ynk_cfg_fabric #(
    parameter MESH_X      = 8,
    parameter MESH_Y      = 8,
    parameter ADDR_WIDTH  = 40,
    parameter XNI_ENTRIES = 64
) (
    input wire clk,
    input wire rst_n,
    input wire [MESH_X*MESH_Y-1:0] fuse,
    input wire [MESH_X*MESH_Y-1:0] tile_rst_n,

    // APB4 slave
    input  wire                       s_apb_psel,
    input  wire                       s_apb_penable,
    input  wire                       s_apb_pwrite,
    input  wire [`YNK_APB_ADDR_W-1:0] s_apb_paddr,
    input  wire [               31:0] s_apb_pwdata,
    input  wire [                3:0] s_apb_pstrb,
    input  wire [                2:0] s_apb_pprot,
    output wire                       s_apb_pready,
    output wire [               31:0] s_apb_prdata,
    output wire                       s_apb_pslverr,
    output wire                       irq,
    output wire                       init_done,

    // Routers
    output wire [  MESH_X*MESH_Y*`YNK_RX_W-1:0] rt_cfg_route,
    output wire [  MESH_X*MESH_Y*`YNK_LC_W-1:0] rt_cfg_link,
    output wire [            MESH_X*MESH_Y-1:0] rt_drain_exclude,
    output wire [              `YNK_NUM_VC-1:0] rt_drain_prio,
    input  wire [MESH_X*MESH_Y*`YNK_NUM_VC-1:0] rt_idle,
    input  wire [          MESH_X*MESH_Y*4-1:0] rt_link_failed,
    input  wire [            MESH_X*MESH_Y-1:0] rt_evt_valid,
    output wire [            MESH_X*MESH_Y-1:0] rt_evt_ready,
    input  wire [          MESH_X*MESH_Y*4-1:0] rt_evt_code,
    input  wire [         MESH_X*MESH_Y*24-1:0] rt_evt_data,
    input  wire [            MESH_X*MESH_Y-1:0] rt_evt_lost,

    // Tile NIs
    output wire [            MESH_X*MESH_Y*4-1:0] tni_part,
    output wire [   MESH_X*MESH_Y*ADDR_WIDTH-1:0] tni_win_base,
    output wire [   MESH_X*MESH_Y*ADDR_WIDTH-1:0] tni_win_limit,
    output wire [       MESH_X*MESH_Y*MESH_Y-1:0] tni_ctrl_en,
    output wire [MESH_X*MESH_Y*MESH_X*MESH_Y-1:0] tni_member,
    output wire [           MESH_X*MESH_Y*32-1:0] tni_token,
    output wire [           MESH_X*MESH_Y*32-1:0] tni_timeouts,
    output wire [            MESH_X*MESH_Y*4-1:0] tni_epoch,
    output wire [              MESH_X*MESH_Y-1:0] tni_transit,
    input  wire [  MESH_X*MESH_Y*`YNK_TILE_W-1:0] tni_req_tile,
    output wire [  MESH_X*MESH_Y*`YNK_TNUM_W-1:0] tni_req_num,
    input  wire [  MESH_X*MESH_Y*`YNK_TILE_W-1:0] tni_rsp_tile,
    output wire [  MESH_X*MESH_Y*`YNK_TNUM_W-1:0] tni_rsp_num,
    output wire [                `YNK_NUM_VC-1:0] tni_stop,
    input  wire [  MESH_X*MESH_Y*`YNK_NUM_VC-1:0] tni_idle,
    input  wire [              MESH_X*MESH_Y-1:0] tni_evt_valid,
    input  wire [            MESH_X*MESH_Y*4-1:0] tni_evt_code,
    input  wire [           MESH_X*MESH_Y*24-1:0] tni_evt_data,
    input  wire [              MESH_X*MESH_Y-1:0] tni_evt_lost,

    // Target NIs
    input  wire [            MESH_Y-1:0] xni_reset,
    output wire [      MESH_Y*16*16-1:0] xni_quota,
    output wire [         MESH_Y*16-1:0] xni_grant_timeout,
    output wire [            MESH_Y-1:0] xni_drain_exclude,
    output wire [       `YNK_NUM_VC-1:0] xni_stop,
    input  wire [MESH_Y*`YNK_NUM_VC-1:0] xni_idle,
    input  wire [            MESH_Y-1:0] xni_evt_valid,
    input  wire [          MESH_Y*4-1:0] xni_evt_code,
    input  wire [         MESH_Y*24-1:0] xni_evt_data,
    input  wire [            MESH_Y-1:0] xni_evt_lost
);

  localparam TILES = MESH_X * MESH_Y;
  localparam NUM_CTRL = MESH_Y;
  localparam VC = `YNK_NUM_VC;

  // Node answers
  wire [MESH_Y*`YNK_CT_W-1:0] row_word;
  wire [TILES-1:0] node_rd_valid;
  wire [TILES*32-1:0] node_rd_data;
  wire [TILES*VC-1:0] node_idle;
  wire [TILES-1:0] node_pending;

  // Controller, trees and target NI nodes
  ynk_cfg_tree #(
      .MESH_X     (MESH_X),
      .MESH_Y     (MESH_Y),
      .XNI_ENTRIES(XNI_ENTRIES)
  ) u_tree (
      .clk              (clk),
      .rst_n            (rst_n),
      .fuse             (fuse),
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
      .rt_drain_prio    (rt_drain_prio),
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

  // Router and tile nodes
  genvar n;
  generate
    for (n = 0; n < TILES; n = n + 1) begin : g_node
      localparam integer NODE_X = n % MESH_X;
      localparam integer NODE_Y = n / MESH_X;
      localparam integer NODE_ID = n;

      ynk_cfg_node #(
          .MESH_X(MESH_X),
          .MESH_Y(MESH_Y),
          .ADDR_WIDTH(ADDR_WIDTH)
      ) u_node (
          .clk(clk),
          .rst_n(rst_n),
          .coord_x(NODE_X[`YNK_COORD_W-1:0]),
          .coord_y(NODE_Y[`YNK_COORD_W-1:0]),
          .node_id(NODE_ID[`YNK_NODE_W-1:0]),
          .fuse(fuse[n]),
          .tile_rst_n(tile_rst_n[n]),
          .s_ct_word(row_word[(n/MESH_X)*`YNK_CT_W+:`YNK_CT_W]),
          .m_rd_valid(node_rd_valid[n]),
          .m_rd_data(node_rd_data[n*32+:32]),
          .idle_out(node_idle[n*VC+:VC]),
          .evt_pending(node_pending[n]),
          .rt_cfg_route(rt_cfg_route[n*`YNK_RX_W+:`YNK_RX_W]),
          .rt_cfg_link(rt_cfg_link[n*`YNK_LC_W+:`YNK_LC_W]),
          .rt_drain_exclude(rt_drain_exclude[n]),
          .rt_idle(rt_idle[n*VC+:VC]),
          .rt_link_failed(rt_link_failed[n*4+:4]),
          .rt_evt_valid(rt_evt_valid[n]),
          .rt_evt_ready(rt_evt_ready[n]),
          .rt_evt_code(rt_evt_code[n*4+:4]),
          .rt_evt_data(rt_evt_data[n*24+:24]),
          .rt_evt_lost(rt_evt_lost[n]),
          .tni_part(tni_part[n*4+:4]),
          .tni_win_base(tni_win_base[n*ADDR_WIDTH+:ADDR_WIDTH]),
          .tni_win_limit(tni_win_limit[n*ADDR_WIDTH+:ADDR_WIDTH]),
          .tni_ctrl_en(tni_ctrl_en[n*NUM_CTRL+:NUM_CTRL]),
          .tni_member(tni_member[n*TILES+:TILES]),
          .tni_token(tni_token[n*32+:32]),
          .tni_timeouts(tni_timeouts[n*32+:32]),
          .tni_epoch(tni_epoch[n*4+:4]),
          .tni_transit(tni_transit[n]),
          .tni_req_tile(tni_req_tile[n*`YNK_TILE_W+:`YNK_TILE_W]),
          .tni_req_num(tni_req_num[n*`YNK_TNUM_W+:`YNK_TNUM_W]),
          .tni_rsp_tile(tni_rsp_tile[n*`YNK_TILE_W+:`YNK_TILE_W]),
          .tni_rsp_num(tni_rsp_num[n*`YNK_TNUM_W+:`YNK_TNUM_W]),
          .tni_idle(tni_idle[n*VC+:VC]),
          .tni_evt_valid(tni_evt_valid[n]),
          .tni_evt_code(tni_evt_code[n*4+:4]),
          .tni_evt_data(tni_evt_data[n*24+:24]),
          .tni_evt_lost(tni_evt_lost[n])
      );
    end
  endgenerate

endmodule
