// Router mesh
`include "ynk_defs.vh"

module ynk_mesh #(
    parameter MESH_X      = `YNK_MESH_X,
    parameter MESH_Y      = `YNK_MESH_Y,
    parameter FLIT_WIDTH  = `YNK_FLIT_WIDTH,
    parameter VC_DEPTH    = `YNK_VC_DEPTH,
    parameter RETRY_DEPTH = `YNK_RETRY_DEPTH
) (
    input wire clk,
    input wire rst_n,

    // Router configuration, tile i at [i*W +: W]
    input  wire [  MESH_X*MESH_Y*`YNK_RX_W-1:0] cfg_route,
    input  wire [  MESH_X*MESH_Y*`YNK_LC_W-1:0] cfg_link,
    input  wire [            MESH_X*MESH_Y-1:0] cfg_drain_exclude,
    input  wire [MESH_X*MESH_Y*`YNK_NUM_VC-1:0] cfg_drain_prio,
    output wire [  MESH_X*MESH_Y*`YNK_RX_W-1:0] rt_export,

    // Tile NI ports
    input  wire [                      MESH_X*MESH_Y-1:0] s_l_valid,
    input  wire [MESH_X*MESH_Y*`YNK_RF_W(FLIT_WIDTH)-1:0] s_l_flit,
    input  wire [            MESH_X*MESH_Y*`YNK_NQ_W-1:0] s_l_req,
    output wire [          MESH_X*MESH_Y*`YNK_NUM_VC-1:0] m_l_credit,
    output wire [                      MESH_X*MESH_Y-1:0] m_l_valid,
    output wire [MESH_X*MESH_Y*`YNK_RF_W(FLIT_WIDTH)-1:0] m_l_flit,
    input  wire [          MESH_X*MESH_Y*`YNK_NUM_VC-1:0] s_l_credit,
    input  wire [                      MESH_X*MESH_Y-1:0] l_ni_reset,
    output wire [                      MESH_X*MESH_Y-1:0] l_ni_rx_empty,
    output wire [         MESH_X*MESH_Y*`YNK_STAMP_W-1:0] net_tick,

    // Target NI ports, controller k at [k*W +: W]
    input  wire [                      MESH_Y-1:0] s_mp_valid,
    input  wire [MESH_Y*`YNK_RF_W(FLIT_WIDTH)-1:0] s_mp_flit,
    input  wire [            MESH_Y*`YNK_NQ_W-1:0] s_mp_req,
    output wire [          MESH_Y*`YNK_NUM_VC-1:0] m_mp_credit,
    output wire [                      MESH_Y-1:0] m_mp_valid,
    output wire [MESH_Y*`YNK_RF_W(FLIT_WIDTH)-1:0] m_mp_flit,
    input  wire [          MESH_Y*`YNK_NUM_VC-1:0] s_mp_credit,
    input  wire [                      MESH_Y-1:0] mp_ni_reset,
    output wire [                      MESH_Y-1:0] mp_ni_rx_empty,

    // Drain, events and faults
    output wire [        MESH_X*MESH_Y*`YNK_NUM_VC-1:0] idle,
    output wire [                    MESH_X*MESH_Y-1:0] evt_valid,
    output wire [    MESH_X*MESH_Y*`YNK_EVT_CODE_W-1:0] evt_code,
    output wire [    MESH_X*MESH_Y*`YNK_EVT_DATA_W-1:0] evt_data,
    output wire [                    MESH_X*MESH_Y-1:0] evt_lost,
    output wire [MESH_X*MESH_Y*`YNK_NUM_MESH_PORTS-1:0] link_failed
);

  localparam NUM_TILES = MESH_X * MESH_Y;
  localparam NUM_DIRS = `YNK_NUM_MESH_PORTS;
  localparam NUM_VC = `YNK_NUM_VC;
  localparam RF_W = `YNK_RF_W(FLIT_WIDTH);
  localparam LF_W = `YNK_LF_W(FLIT_WIDTH);
  localparam SB_W = `YNK_SB_W;
  localparam RX_W = `YNK_RX_W;
  localparam LC_W = `YNK_LC_W;
  localparam COORD_W = `YNK_COORD_W;
  localparam HALF_CTRL = MESH_Y / 2;

  // Router link buses, router i direction d at [(i*NUM_DIRS+d)*W +: W]
  wire [NUM_TILES*NUM_DIRS*LF_W-1:0] flit_out;
  wire [NUM_TILES*NUM_DIRS*LF_W-1:0] flit_in;
  wire [NUM_TILES*NUM_DIRS*SB_W-1:0] sb_out;
  wire [NUM_TILES*NUM_DIRS*SB_W-1:0] sb_in;
  wire [NUM_TILES*NUM_DIRS*RX_W-1:0] nbr_export;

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

  // Routers
  genvar x;
  genvar y;
  generate
    for (y = 0; y < MESH_Y; y = y + 1) begin : g_row
      for (x = 0; x < MESH_X; x = x + 1) begin : g_col
        localparam TILE = y * MESH_X + x;
        localparam [COORD_W-1:0] COORD_X = x;
        localparam [COORD_W-1:0] COORD_Y = y;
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
        /* verilator lint_off UNUSEDSIGNAL */  // open on a router without a controller
        wire [NUM_VC-1:0] mp_credit_out;
        wire mp_valid_out;
        wire [RF_W-1:0] mp_flit_out;
        wire mp_rx_empty_out;
        /* verilator lint_on UNUSEDSIGNAL */

        if (IS_CTRL) begin : g_ctrl
          assign mp_valid_in = s_mp_valid[CTRL];
          assign mp_flit_in = s_mp_flit[CTRL*RF_W+:RF_W];
          assign mp_req_in = s_mp_req[CTRL*`YNK_NQ_W+:`YNK_NQ_W];
          assign mp_credit_in = s_mp_credit[CTRL*NUM_VC+:NUM_VC];
          assign mp_reset_in = mp_ni_reset[CTRL];
          assign m_mp_credit[CTRL*NUM_VC+:NUM_VC] = mp_credit_out;
          assign m_mp_valid[CTRL] = mp_valid_out;
          assign m_mp_flit[CTRL*RF_W+:RF_W] = mp_flit_out;
          assign mp_ni_rx_empty[CTRL] = mp_rx_empty_out;
        end else begin : g_no_ctrl
          assign mp_valid_in  = 1'b0;
          assign mp_flit_in   = {RF_W{1'b0}};
          assign mp_req_in    = {`YNK_NQ_W{1'b0}};
          assign mp_credit_in = {NUM_VC{1'b0}};
          assign mp_reset_in  = 1'b1;
        end

        ynk_router #(
            .FLIT_WIDTH (FLIT_WIDTH),
            .VC_DEPTH   (VC_DEPTH),
            .RETRY_DEPTH(RETRY_DEPTH),
            .HAS_M      (IS_CTRL ? 1 : 0)
        ) u_router (
            .clk              (clk),
            .rst_n            (rst_n),
            .coord_x          (COORD_X),
            .coord_y          (COORD_Y),
            .cfg_route        (cfg_route[TILE*RX_W+:RX_W]),
            .cfg_link         (cfg_link[TILE*LC_W+:LC_W]),
            .cfg_drain_exclude(cfg_drain_exclude[TILE]),
            .cfg_drain_prio   (cfg_drain_prio[TILE*NUM_VC+:NUM_VC]),
            .rt_export        (rt_export[TILE*RX_W+:RX_W]),
            .nbr_export       (nbr_export[TILE*NUM_DIRS*RX_W+:NUM_DIRS*RX_W]),
            .link_present     (PRESENT),
            .m_link_flit      (flit_out[TILE*NUM_DIRS*LF_W+:NUM_DIRS*LF_W]),
            .s_link_sb        (sb_in[TILE*NUM_DIRS*SB_W+:NUM_DIRS*SB_W]),
            .s_link_flit      (flit_in[TILE*NUM_DIRS*LF_W+:NUM_DIRS*LF_W]),
            .m_link_sb        (sb_out[TILE*NUM_DIRS*SB_W+:NUM_DIRS*SB_W]),
            .s_l_valid        (s_l_valid[TILE]),
            .s_l_flit         (s_l_flit[TILE*RF_W+:RF_W]),
            .s_l_req          (s_l_req[TILE*`YNK_NQ_W+:`YNK_NQ_W]),
            .m_l_credit       (m_l_credit[TILE*NUM_VC+:NUM_VC]),
            .m_l_valid        (m_l_valid[TILE]),
            .m_l_flit         (m_l_flit[TILE*RF_W+:RF_W]),
            .s_l_credit       (s_l_credit[TILE*NUM_VC+:NUM_VC]),
            .l_ni_reset       (l_ni_reset[TILE]),
            .l_ni_rx_empty    (l_ni_rx_empty[TILE]),
            .net_tick         (net_tick[TILE*`YNK_STAMP_W+:`YNK_STAMP_W]),
            .s_mp_valid       (mp_valid_in),
            .s_mp_flit        (mp_flit_in),
            .s_mp_req         (mp_req_in),
            .m_mp_credit      (mp_credit_out),
            .m_mp_valid       (mp_valid_out),
            .m_mp_flit        (mp_flit_out),
            .s_mp_credit      (mp_credit_in),
            .mp_ni_reset      (mp_reset_in),
            .mp_ni_rx_empty   (mp_rx_empty_out),
            .idle             (idle[TILE*NUM_VC+:NUM_VC]),
            .evt_valid        (evt_valid[TILE]),
            .evt_ready        (1'b1),
            .evt_code         (evt_code[TILE*`YNK_EVT_CODE_W+:`YNK_EVT_CODE_W]),
            .evt_data         (evt_data[TILE*`YNK_EVT_DATA_W+:`YNK_EVT_DATA_W]),
            .evt_lost         (evt_lost[TILE]),
            .link_failed      (link_failed[TILE*NUM_DIRS+:NUM_DIRS])
        );
      end
    end
  endgenerate

endmodule
