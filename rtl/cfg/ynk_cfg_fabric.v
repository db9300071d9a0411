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
  localparam NUM_NODES = TILES + NUM_CTRL;
  localparam GROUPS = MESH_Y + 1;
  localparam RD_WIDTH = 33;
  localparam VC = `YNK_NUM_VC;

  // Controller
  wire [`YNK_CT_W-1:0] ct_word;
  wire [RD_WIDTH-1:0] rd_top;
  wire [VC-1:0] idle_top;
  wire [NUM_NODES-1:0] pending_top;
  wire [VC-1:0] stop;

  ynk_part_ctrl #(
      .MESH_X(MESH_X),
      .MESH_Y(MESH_Y)
  ) u_part_ctrl (
      .clk(clk),
      .rst_n(rst_n),
      .fuse(fuse),
      .s_apb_psel(s_apb_psel),
      .s_apb_penable(s_apb_penable),
      .s_apb_pwrite(s_apb_pwrite),
      .s_apb_paddr(s_apb_paddr),
      .s_apb_pwdata(s_apb_pwdata),
      .s_apb_pstrb(s_apb_pstrb),
      .s_apb_pprot(s_apb_pprot),
      .s_apb_pready(s_apb_pready),
      .s_apb_prdata(s_apb_prdata),
      .s_apb_pslverr(s_apb_pslverr),
      .irq(irq),
      .init_done(init_done),
      .m_ct_word(ct_word),
      .s_rd_valid(rd_top[32]),
      .s_rd_data(rd_top[31:0]),
      .idle_all(idle_top),
      .evt_pending(pending_top),
      .stop(stop),
      .drain_prio(rt_drain_prio)
  );

  assign tni_stop = stop;
  assign xni_stop = stop;

  // Group words, one group per row plus the target NIs
  wire [GROUPS*`YNK_CT_W-1:0] group_word;
  wire [GROUPS*RD_WIDTH-1:0] group_rd;
  wire [GROUPS*VC-1:0] group_idle;
  wire [NUM_NODES-1:0] group_pending;

  // Node answers
  wire [NUM_NODES*RD_WIDTH-1:0] node_rd;
  wire [NUM_NODES*VC-1:0] node_idle;
  wire [NUM_NODES-1:0] node_pending;

  genvar g, n;
  generate
    for (g = 0; g < GROUPS; g = g + 1) begin : g_group
      localparam FIRST = g * MESH_X;
      localparam COUNT = (g < MESH_Y) ? MESH_X : NUM_CTRL;

      ynk_cfg_down_stage u_down (
          .clk(clk),
          .rst_n(rst_n),
          .s_word(ct_word),
          .m_word(group_word[g*`YNK_CT_W+:`YNK_CT_W])
      );

      ynk_cfg_reduce_stage #(
          .WIDTH(RD_WIDTH),
          .COUNT(COUNT),
          .AND_REDUCE(0)
      ) u_rd_or (
          .clk(clk),
          .rst_n(rst_n),
          .s_terms(node_rd[FIRST*RD_WIDTH+:COUNT*RD_WIDTH]),
          .m_result(group_rd[g*RD_WIDTH+:RD_WIDTH])
      );

      ynk_cfg_reduce_stage #(
          .WIDTH(VC),
          .COUNT(COUNT),
          .AND_REDUCE(1)
      ) u_idle_and (
          .clk(clk),
          .rst_n(rst_n),
          .s_terms(node_idle[FIRST*VC+:COUNT*VC]),
          .m_result(group_idle[g*VC+:VC])
      );

      ynk_cfg_reduce_stage #(
          .WIDTH(COUNT),
          .COUNT(1),
          .AND_REDUCE(0)
      ) u_pending (
          .clk(clk),
          .rst_n(rst_n),
          .s_terms(node_pending[FIRST+:COUNT]),
          .m_result(group_pending[FIRST+:COUNT])
      );
    end
  endgenerate

  // Top of the return trees
  ynk_cfg_reduce_stage #(
      .WIDTH(RD_WIDTH),
      .COUNT(GROUPS),
      .AND_REDUCE(0)
  ) u_rd_top (
      .clk(clk),
      .rst_n(rst_n),
      .s_terms(group_rd),
      .m_result(rd_top)
  );

  ynk_cfg_reduce_stage #(
      .WIDTH(VC),
      .COUNT(GROUPS),
      .AND_REDUCE(1)
  ) u_idle_top (
      .clk(clk),
      .rst_n(rst_n),
      .s_terms(group_idle),
      .m_result(idle_top)
  );

  ynk_cfg_reduce_stage #(
      .WIDTH(NUM_NODES),
      .COUNT(1),
      .AND_REDUCE(0)
  ) u_pending_top (
      .clk(clk),
      .rst_n(rst_n),
      .s_terms(group_pending),
      .m_result(pending_top)
  );

  // Router and tile nodes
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
          .s_ct_word(group_word[(n/MESH_X)*`YNK_CT_W+:`YNK_CT_W]),
          .m_rd_valid(node_rd[n*RD_WIDTH+32]),
          .m_rd_data(node_rd[n*RD_WIDTH+:32]),
          .idle_out(node_idle[n*VC+:VC]),
          .evt_pending(node_pending[n]),
          .rt_cfg_route(rt_cfg_route[n*`YNK_RX_W+:`YNK_RX_W]),
          .rt_cfg_link(rt_cfg_link[n*`YNK_LC_W+:`YNK_LC_W]),
          .rt_drain_exclude(rt_drain_exclude[n]),
          .rt_idle(rt_idle[n*VC+:VC]),
          .rt_link_failed(rt_link_failed[n*4+:4]),
          .rt_evt_valid(rt_evt_valid[n]),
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

  // Target NI nodes
  generate
    for (n = 0; n < NUM_CTRL; n = n + 1) begin : g_xni_node
      localparam integer NODE_ID = {25'd0, `YNK_NODE_XNI_BASE} + n;

      ynk_xni_node #(
          .XNI_ENTRIES(XNI_ENTRIES)
      ) u_node (
          .clk(clk),
          .rst_n(rst_n),
          .node_id(NODE_ID[`YNK_NODE_W-1:0]),
          .s_ct_word(group_word[MESH_Y*`YNK_CT_W+:`YNK_CT_W]),
          .m_rd_valid(node_rd[(TILES+n)*RD_WIDTH+32]),
          .m_rd_data(node_rd[(TILES+n)*RD_WIDTH+:32]),
          .idle_out(node_idle[(TILES+n)*VC+:VC]),
          .evt_pending(node_pending[TILES+n]),
          .xni_quota(xni_quota[n*256+:256]),
          .xni_grant_timeout(xni_grant_timeout[n*16+:16]),
          .xni_drain_exclude(xni_drain_exclude[n]),
          .xni_idle(xni_idle[n*VC+:VC]),
          .xni_evt_valid(xni_evt_valid[n]),
          .xni_evt_code(xni_evt_code[n*4+:4]),
          .xni_evt_data(xni_evt_data[n*24+:24]),
          .xni_evt_lost(xni_evt_lost[n])
      );
    end
  endgenerate

endmodule
