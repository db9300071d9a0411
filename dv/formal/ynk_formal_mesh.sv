// 2x2 mesh proof harness
`include "ynk_defs.vh"

module ynk_formal_mesh
  import ynk_formal_pkg::*;
#(
    parameter int FLIT_WIDTH  = 2,
    parameter int VC_DEPTH    = 2,
    parameter int RETRY_DEPTH = 4
) (
    input logic clk,
    input logic rst_n,

    // NI drivers and sinks, L of tiles 0 to 3, then M of tiles 2 and 3
    input logic [               6-1:0] ni_valid,
    input logic [6*`YNK_RF_CTRL_W-1:0] ni_ctrl,
    input logic [    6*FLIT_WIDTH-1:0] ni_tag,
    input logic [   6*`YNK_NUM_VC-1:0] ni_free,

    // Damage on each link direction, router t direction d at t*4+d
    input logic [16-1:0] corrupt_flit,
    input logic [16-1:0] corrupt_sb,

    // Configuration, sampled in reset
    input logic [4*`YNK_RX_W-1:0] cfg_route_in,
    input logic [            7:0] ack_timeout_in,
    input logic [           15:0] arb_cfg_in
);

  localparam int RF_W = `YNK_RF_W(FLIT_WIDTH);
  localparam int LF_W = `YNK_LF_W(FLIT_WIDTH);
  localparam int SB_W = `YNK_SB_W;
  localparam int RX_W = `YNK_RX_W;
  localparam int NUM_VC = `YNK_NUM_VC;
  localparam int NUM_DIRS = `YNK_NUM_MESH_PORTS;
  localparam int NUM_TILES = 4;
  localparam int NUM_LINKS = NUM_TILES * NUM_DIRS;
  localparam int NUM_NI = 6;
  localparam int CW = `YNK_SB_CREDIT_CW;
  localparam int CTRL_W = `YNK_RF_CTRL_W;
  localparam int CLS_W = `YNK_CLS_WIDTH;
  localparam int COUNT_W = 4;
  localparam int CLS_SLOTS = 1 << `YNK_CLS_WIDTH;
  localparam int SAME_LSB = `YNK_RF_ERR + 1;
  localparam int CRC16_LSB = 6;
  localparam int CRC8_LSB = 26;
  localparam [FLIT_WIDTH-1:0] TAG_NONE = '0;
  localparam [FLIT_WIDTH-1:0] TAG_FIRST = 1;
  localparam [FLIT_WIDTH-1:0] TAG_SECOND = 2;

  // Reset in the first cycle
  logic started_reg = 1'b0;
  always @(posedge clk) started_reg <= 1'b1;
  always @(*) if (!started_reg) assume (!rst_n);

  // Take any configuration during reset and hold it
  logic [NUM_TILES*RX_W-1:0] cfg_route;
  logic [7:0] ack_timeout;
  logic [15:0] arb_cfg;
  always @(posedge clk) begin
    if (!rst_n) begin
      cfg_route <= cfg_route_in;
      ack_timeout <= ack_timeout_in;
      arb_cfg <= arb_cfg_in;
    end
  end
  wire [`YNK_LC_W-1:0] cfg_link = {arb_cfg, ack_timeout, 24'h000000};

  // Keep each spanning tree a tree of present links, the same seen from both ends
  wire [3:0] tree[NUM_TILES];
  genvar t;
  generate
    for (t = 0; t < NUM_TILES; t = t + 1) begin : g_tree
      wire [RX_W-1:0] route = cfg_route[t*RX_W+:RX_W];
      assign tree[t] = route[`YNK_RX_TREE];
    end
  endgenerate

  always @(*) begin
    assume (tree[0][`YNK_DIR_S] == 1'b0 && tree[0][`YNK_DIR_W] == 1'b0);
    assume (tree[1][`YNK_DIR_S] == 1'b0 && tree[1][`YNK_DIR_E] == 1'b0);
    assume (tree[2][`YNK_DIR_N] == 1'b0 && tree[2][`YNK_DIR_W] == 1'b0);
    assume (tree[3][`YNK_DIR_N] == 1'b0 && tree[3][`YNK_DIR_E] == 1'b0);
    assume (tree[0][`YNK_DIR_E] == tree[1][`YNK_DIR_W]);
    assume (tree[2][`YNK_DIR_E] == tree[3][`YNK_DIR_W]);
    assume (tree[0][`YNK_DIR_N] == tree[2][`YNK_DIR_S]);
    assume (tree[1][`YNK_DIR_N] == tree[3][`YNK_DIR_S]);
    assume (!(tree[0][`YNK_DIR_E] && tree[2][`YNK_DIR_E] && tree[0][`YNK_DIR_N] &&
              tree[1][`YNK_DIR_N]));
  end

  // Router buses, router t direction d at [(t*4+d)*W +: W]
  wire [NUM_LINKS*LF_W-1:0] flit_out;
  wire [NUM_LINKS*LF_W-1:0] flit_in;
  wire [NUM_LINKS*SB_W-1:0] sb_out;
  wire [NUM_LINKS*SB_W-1:0] sb_in;
  wire [NUM_LINKS*RX_W-1:0] nbr_export;
  wire [NUM_TILES*RX_W-1:0] rt_export;
  wire [NUM_LINKS-1:0] link_failed;

  wire [NUM_NI-1:0] ni_out_valid;
  wire [NUM_NI*RF_W-1:0] ni_out_flit;
  wire [NUM_NI*NUM_VC-1:0] ni_credit;

  genvar d;
  generate
    for (t = 0; t < NUM_TILES; t = t + 1) begin : g_tile
      localparam int X = t % 2;
      localparam int Y = t / 2;
      localparam int HAS_M = Y;
      localparam int NP = HAS_M ? 6 : 5;
      localparam [NUM_DIRS-1:0] PRESENT = {X > 0, Y > 0, X < 1, Y < 1};

      // Links with damage on the wire
      for (d = 0; d < NUM_DIRS; d = d + 1) begin : g_dir
        localparam int NBR = (d == `YNK_DIR_N) ? t + 2 : (d == `YNK_DIR_E) ? t + 1 :
            (d == `YNK_DIR_S) ? t - 2 : t - 1;
        localparam int OUT = t * NUM_DIRS + d;
        localparam int BACK = NBR * NUM_DIRS + (d + 2) % NUM_DIRS;
        if (PRESENT[d]) begin : g_link
          assign flit_in[BACK*LF_W+:LF_W] = flit_out[OUT*LF_W+:LF_W] ^
              (LF_W'(corrupt_flit[OUT]) << CRC16_LSB);
          assign sb_in[OUT*SB_W+:SB_W] = sb_out[BACK*SB_W+:SB_W] ^
              (SB_W'(corrupt_sb[BACK]) << CRC8_LSB);
          assign nbr_export[OUT*RX_W+:RX_W] = rt_export[NBR*RX_W+:RX_W];
        end else begin : g_edge
          assign flit_in[OUT*LF_W+:LF_W] = '0;
          assign sb_in[OUT*SB_W+:SB_W] = '0;
          assign nbr_export[OUT*RX_W+:RX_W] = '0;
        end
      end

      wire [RF_W-1:0] l_flit = {ni_tag[t*FLIT_WIDTH+:FLIT_WIDTH], ni_ctrl[t*CTRL_W+:CTRL_W]};
      wire [RF_W-1:0] m_flit = {
        ni_tag[(t+2)*FLIT_WIDTH+:FLIT_WIDTH], ni_ctrl[(t+2)*CTRL_W+:CTRL_W]
      };
      wire [`YNK_NQ_W-1:0] l_req = request_of(ni_ctrl[t*CTRL_W+:CTRL_W]);
      wire [`YNK_NQ_W-1:0] m_req = request_of(ni_ctrl[(t+2)*CTRL_W+:CTRL_W]);
      wire [NUM_VC-1:0] m_credit;
      wire m_valid;
      wire [RF_W-1:0] m_out_flit;
      wire l_rx_empty;
      wire m_rx_empty;
      wire [NUM_VC-1:0] idle;
      wire evt_valid;
      wire [`YNK_EVT_CODE_W-1:0] evt_code;
      wire [`YNK_EVT_DATA_W-1:0] evt_data;
      wire evt_lost;

      ynk_router #(
          .FLIT_WIDTH (FLIT_WIDTH),
          .VC_DEPTH   (VC_DEPTH),
          .RETRY_DEPTH(RETRY_DEPTH),
          .HAS_M      (HAS_M)
      ) u_router (
          .clk              (clk),
          .rst_n            (rst_n),
          .coord_x          (3'(X)),
          .coord_y          (3'(Y)),
          .cfg_route        (cfg_route[t*RX_W+:RX_W]),
          .cfg_link         (cfg_link),
          .cfg_drain_exclude(1'b0),
          .cfg_drain_prio   ({NUM_VC{1'b0}}),
          .rt_export        (rt_export[t*RX_W+:RX_W]),
          .nbr_export       (nbr_export[t*NUM_DIRS*RX_W+:NUM_DIRS*RX_W]),
          .link_present     (PRESENT),
          .m_link_flit      (flit_out[t*NUM_DIRS*LF_W+:NUM_DIRS*LF_W]),
          .s_link_sb        (sb_in[t*NUM_DIRS*SB_W+:NUM_DIRS*SB_W]),
          .s_link_flit      (flit_in[t*NUM_DIRS*LF_W+:NUM_DIRS*LF_W]),
          .m_link_sb        (sb_out[t*NUM_DIRS*SB_W+:NUM_DIRS*SB_W]),
          .s_l_valid        (ni_valid[t]),
          .s_l_flit         (l_flit),
          .s_l_req          (l_req),
          .m_l_credit       (ni_credit[t*NUM_VC+:NUM_VC]),
          .m_l_valid        (ni_out_valid[t]),
          .m_l_flit         (ni_out_flit[t*RF_W+:RF_W]),
          .s_l_credit       (ni_free[t*NUM_VC+:NUM_VC]),
          .l_ni_reset       (1'b0),
          .l_ni_rx_empty    (l_rx_empty),
          .s_mp_valid       (HAS_M ? ni_valid[t+2] : 1'b0),
          .s_mp_flit        (HAS_M ? m_flit : {RF_W{1'b0}}),
          .s_mp_req         (HAS_M ? m_req : {`YNK_NQ_W{1'b0}}),
          .m_mp_credit      (m_credit),
          .m_mp_valid       (m_valid),
          .m_mp_flit        (m_out_flit),
          .s_mp_credit      (HAS_M ? ni_free[(t+2)*NUM_VC+:NUM_VC] : {NUM_VC{1'b0}}),
          .mp_ni_reset      (!HAS_M),
          .mp_ni_rx_empty   (m_rx_empty),
          .idle             (idle),
          .evt_valid        (evt_valid),
          .evt_ready        (1'b1),
          .evt_code         (evt_code),
          .evt_data         (evt_data),
          .evt_lost         (evt_lost),
          .link_failed      (link_failed[t*NUM_DIRS+:NUM_DIRS])
      );

      if (HAS_M) begin : g_m
        assign ni_out_valid[t+2] = m_valid;
        assign ni_out_flit[(t+2)*RF_W+:RF_W] = m_out_flit;
        assign ni_credit[(t+2)*NUM_VC+:NUM_VC] = m_credit;
      end

      // Granted head departs in the next cycle
      ynk_formal_router_grant #(
          .FLIT_WIDTH(FLIT_WIDTH),
          .NUM_PORTS (NP)
      ) u_grant (
          .clk      (clk),
          .rst_n    (rst_n),
          .out_gnt  (u_router.out_gnt),
          .req_head (u_router.req_head),
          .st_valid (u_router.st_valid),
          .xbar_flit(u_router.xbar_flit)
      );
    end
  endgenerate

  // Link ports inside the routers, per link direction
  wire [NUM_LINKS-1:0] tx_write;
  wire [NUM_LINKS*RF_W-1:0] tx_flit;
  wire [NUM_LINKS*NUM_VC*CW-1:0] tx_credit_ret;
  wire [NUM_LINKS-1:0] rx_accept;
  wire [NUM_LINKS*RF_W-1:0] rx_flit;
  wire [NUM_LINKS-1:0] rx_free;
  wire [NUM_LINKS*CLS_W-1:0] rx_free_vc;

  generate
    for (t = 0; t < NUM_TILES; t = t + 1) begin : g_probe
      for (d = 0; d < NUM_DIRS; d = d + 1) begin : g_dir
        localparam int OUT = t * NUM_DIRS + d;
        assign tx_write[OUT] = g_tile[t].u_router.g_link[d].u_tx.s_valid &&
            !g_tile[t].u_router.g_link[d].u_tx.failed_reg;
        assign tx_flit[OUT*RF_W+:RF_W] = g_tile[t].u_router.g_link[d].u_tx.s_flit;
        assign tx_credit_ret[OUT*NUM_VC*CW+:NUM_VC*CW] = g_tile[t].u_router.g_link[d].u_tx.credit_ret;
        assign rx_accept[OUT] = g_tile[t].u_router.g_link[d].u_rx.sa_accept;
        assign rx_flit[OUT*RF_W+:RF_W] = g_tile[t].u_router.g_link[d].u_rx.sa_flit;
        assign rx_free[OUT] = g_tile[t].u_router.g_link[d].u_rx.credit_valid;
        assign rx_free_vc[OUT*CLS_W+:CLS_W] = g_tile[t].u_router.g_link[d].u_rx.credit_vc;
      end
    end
  endgenerate

  // Injection state per NI
  logic [COUNT_W-1:0] ni_credit_reg[NUM_NI][CLS_SLOTS];
  logic [COUNT_W-1:0] ni_used_reg[NUM_NI][CLS_SLOTS];
  logic [CLS_SLOTS-1:0] ni_open_reg[NUM_NI];
  logic [1:0] ni_length_reg[NUM_NI][CLS_SLOTS];
  logic [CTRL_W-1:0] ni_route_reg[NUM_NI][CLS_SLOTS];

  // Ejection state per NI
  logic [COUNT_W-1:0] ni_held_reg[NUM_NI][CLS_SLOTS];
  logic [CLS_SLOTS-1:0] ni_out_open_reg[NUM_NI];

  // Link state per direction
  logic [COUNT_W-1:0] link_sent_reg[NUM_LINKS][CLS_SLOTS];
  logic [COUNT_W-1:0] link_held_reg[NUM_LINKS][CLS_SLOTS];
  logic [CLS_SLOTS-1:0] link_open_reg[NUM_LINKS];

  // Tracked flits
  logic first_sent_reg;
  logic second_sent_reg;
  logic [2:0] first_src_reg;
  logic [CTRL_W-1:0] first_ctrl_reg;
  logic [NUM_NI-1:0] first_out_reg;
  logic [NUM_NI-1:0] second_out_reg;
  logic [NUM_LINKS-1:0] first_link_reg;
  logic [NUM_LINKS-1:0] second_link_reg;

  wire [CTRL_W-1:0] ctrl[NUM_NI];
  wire [FLIT_WIDTH-1:0] tag[NUM_NI];
  wire [CLS_W-1:0] cls[NUM_NI];
  generate
    for (t = 0; t < NUM_NI; t = t + 1) begin : g_ni
      assign ctrl[t] = ni_ctrl[t*CTRL_W+:CTRL_W];
      assign tag[t]  = ni_tag[t*FLIT_WIDTH+:FLIT_WIDTH];
      assign cls[t]  = ctrl[t][`YNK_RF_CLS];
    end
  endgenerate

  // Destination at the NI's own router
  wire [NUM_NI-1:0] ni_here;
  generate
    for (t = 0; t < NUM_NI; t = t + 1) begin : g_here
      localparam int TILE = (t < 4) ? t : t - 2;
      assign ni_here[t] = (ctrl[t][`YNK_RF_DST_X] == 3'(TILE % 2)) &&
          (ctrl[t][`YNK_RF_DST_Y] == 3'(TILE / 2));
    end
  endgenerate

  // Legal packets and frees from every NI
  // Every flit of a packet repeats the class and route fields of its head.
  integer ni;
  integer vc;
  integer link;
  always @(*) begin
    for (ni = 0; ni < NUM_NI; ni = ni + 1) begin
      if (ni_valid[ni]) begin
        assume (cls[ni] < NUM_VC);
        assume (ni_credit_reg[ni][cls[ni]] != '0);
        assume (!ctrl[ni][`YNK_RF_ERR]);
        assume (ctrl[ni][`YNK_RF_HEAD] == !ni_open_reg[ni][cls[ni]]);
        if (ni_open_reg[ni][cls[ni]]) begin
          assume (ctrl[ni][CTRL_W-1:SAME_LSB] == ni_route_reg[ni][cls[ni]][CTRL_W-1:SAME_LSB]);
          assume (ctrl[ni][`YNK_RF_TAIL] || (ni_length_reg[ni][cls[ni]] < 2'd2));
        end
        if (cls[ni] == `YNK_CLS_C_SNP) begin
          assume (ctrl[ni][`YNK_RF_BCAST]);
        end

        // Only memory requests address an M port, at a controller tile
        // The tile NI sets DST_M on M_REQ only. Tree routing ejects every domain head at L,
        // so DST_M on C_REQ or C_RSP would be delivered at L.
        if (ctrl[ni][`YNK_RF_DST_M]) begin
          assume (cls[ni] == `YNK_CLS_M_REQ);
          assume ((ctrl[ni][`YNK_RF_DST_Y] == 3'd1) && (ctrl[ni][`YNK_RF_DST_X] <= 3'd1));
        end

        // The NI sends a head to its own router's L or M port only when it is addressed there
        if (ctrl[ni][`YNK_RF_HEAD]) begin
          if (ni_here[ni]) begin
            assume (ctrl[ni][`YNK_RF_LA_PORT] == (ctrl[ni][`YNK_RF_DST_M] ? `YNK_PORT_M : `YNK_PORT_L));
          end else begin
            assume ((ctrl[ni][`YNK_RF_LA_PORT] != `YNK_PORT_L) &&
                    (ctrl[ni][`YNK_RF_LA_PORT] != `YNK_PORT_M));
          end
        end
      end else begin
        assume (tag[ni] == TAG_NONE);
      end
      for (vc = 0; vc < NUM_VC; vc = vc + 1) begin
        if (ni_free[ni*NUM_VC+vc]) begin
          assume (ni_held_reg[ni][vc] != '0);
        end
      end

      // Two tracked flits from one NI, the second later in the same VC with the same route
      assume ((tag[ni] == TAG_NONE) || (tag[ni] == TAG_FIRST) || (tag[ni] == TAG_SECOND));
      if (tag[ni] == TAG_FIRST) begin
        assume (!first_sent_reg);
      end
      if (tag[ni] == TAG_SECOND) begin
        assume (first_sent_reg && !second_sent_reg && (first_src_reg == 3'(ni)));
        assume (cls[ni] == first_ctrl_reg[`YNK_RF_CLS]);
        assume (ctrl[ni][CTRL_W-1:SAME_LSB] == first_ctrl_reg[CTRL_W-1:SAME_LSB]);
      end
    end
    assume ($countones(
        ni_valid & {tag[5] != TAG_NONE, tag[4] != TAG_NONE, tag[3] != TAG_NONE,
                                   tag[2] != TAG_NONE, tag[1] != TAG_NONE, tag[0] != TAG_NONE}
    ) <= 1);
  end

  // Count and follow every flit
  wire [NUM_NI-1:0] out_cls_ok;
  always @(posedge clk) begin
    if (!rst_n) begin
      first_sent_reg  <= 1'b0;
      second_sent_reg <= 1'b0;
      first_out_reg   <= '0;
      second_out_reg  <= '0;
      first_link_reg  <= '0;
      second_link_reg <= '0;
      for (ni = 0; ni < NUM_NI; ni = ni + 1) begin
        ni_open_reg[ni] <= '0;
        ni_out_open_reg[ni] <= '0;
        for (vc = 0; vc < NUM_VC; vc = vc + 1) begin
          ni_credit_reg[ni][vc] <= COUNT_W'(VC_DEPTH);
          ni_used_reg[ni][vc]   <= '0;
          ni_held_reg[ni][vc]   <= '0;
          ni_length_reg[ni][vc] <= '0;
        end
      end
      for (link = 0; link < NUM_LINKS; link = link + 1) begin
        link_open_reg[link] <= '0;
        for (vc = 0; vc < NUM_VC; vc = vc + 1) begin
          link_sent_reg[link][vc] <= '0;
          link_held_reg[link][vc] <= '0;
        end
      end
    end else begin
      for (ni = 0; ni < NUM_NI; ni = ni + 1) begin
        for (vc = 0; vc < NUM_VC; vc = vc + 1) begin
          ni_credit_reg[ni][vc] <= ni_credit_reg[ni][vc] -
              COUNT_W'(ni_valid[ni] && (cls[ni] == vc)) + COUNT_W'(ni_credit[ni*NUM_VC+vc]);
          ni_used_reg[ni][vc] <= ni_used_reg[ni][vc] + COUNT_W'(ni_valid[ni] && (cls[ni] == vc)) -
              COUNT_W'(ni_credit[ni*NUM_VC+vc]);
          ni_held_reg[ni][vc] <= ni_held_reg[ni][vc] +
              COUNT_W'(ni_out_valid[ni] && (ni_out_flit[ni*RF_W+:CLS_W] == vc)) -
              COUNT_W'(ni_free[ni*NUM_VC+vc]);
        end
        if (ni_valid[ni]) begin
          ni_open_reg[ni][cls[ni]] <= !ctrl[ni][`YNK_RF_TAIL];
          ni_length_reg[ni][cls[ni]] <= ctrl[ni][`YNK_RF_HEAD] ? 2'd1 :
              ni_length_reg[ni][cls[ni]] + 2'd1;
          if (ctrl[ni][`YNK_RF_HEAD]) begin
            ni_route_reg[ni][cls[ni]] <= ctrl[ni];
          end
          if (tag[ni] == TAG_FIRST) begin
            first_sent_reg <= 1'b1;
            first_src_reg  <= 3'(ni);
            first_ctrl_reg <= ctrl[ni];
          end
          if (tag[ni] == TAG_SECOND) begin
            second_sent_reg <= 1'b1;
          end
        end
        if (ni_out_valid[ni]) begin
          ni_out_open_reg[ni][ni_out_flit[ni*RF_W+:CLS_W]] <= !ni_out_flit[ni*RF_W+`YNK_RF_TAIL];
          if (ni_out_flit[ni*RF_W+CTRL_W+:FLIT_WIDTH] == TAG_FIRST) begin
            first_out_reg[ni] <= 1'b1;
          end
          if (ni_out_flit[ni*RF_W+CTRL_W+:FLIT_WIDTH] == TAG_SECOND) begin
            second_out_reg[ni] <= 1'b1;
          end
        end
      end

      for (link = 0; link < NUM_LINKS; link = link + 1) begin
        for (vc = 0; vc < NUM_VC; vc = vc + 1) begin
          link_sent_reg[link][vc] <= link_sent_reg[link][vc] +
              COUNT_W'(tx_write[link] && (tx_flit[link*RF_W+:CLS_W] == vc)) -
              COUNT_W'(tx_credit_ret[(link*NUM_VC+vc)*CW+:CW]);
          link_held_reg[link][vc] <= link_held_reg[link][vc] +
              COUNT_W'(rx_accept[link] && (rx_flit[link*RF_W+:CLS_W] == vc)) -
              COUNT_W'(rx_free[link] && (rx_free_vc[link*CLS_W+:CLS_W] == vc));
        end
        if (rx_accept[link]) begin
          link_open_reg[link][rx_flit[link*RF_W+:CLS_W]] <= !rx_flit[link*RF_W+`YNK_RF_TAIL];
          if (rx_flit[link*RF_W+CTRL_W+:FLIT_WIDTH] == TAG_FIRST) begin
            first_link_reg[link] <= 1'b1;
          end
          if (rx_flit[link*RF_W+CTRL_W+:FLIT_WIDTH] == TAG_SECOND) begin
            second_link_reg[link] <= 1'b1;
          end
        end
      end
    end
  end

  // Where a unicast tracked flit may leave the mesh
  wire [2:0] first_dst_x = first_ctrl_reg[`YNK_RF_DST_X];
  wire [2:0] first_dst_y = first_ctrl_reg[`YNK_RF_DST_Y];
  wire first_dst_m = first_ctrl_reg[`YNK_RF_DST_M];
  wire first_bcast = first_ctrl_reg[`YNK_RF_BCAST] && (first_ctrl_reg[`YNK_RF_CLS] == `YNK_CLS_C_SNP);
  wire [NUM_NI-1:0] first_dest;
  generate
    for (t = 0; t < NUM_NI; t = t + 1) begin : g_dest
      localparam int TILE = (t < 4) ? t : t - 2;
      assign first_dest[t] = first_bcast ? (t < 4) : ((first_dst_x == 3'(TILE % 2)) &&
          (first_dst_y == 3'(TILE / 2)) && (first_dst_m == (t >= 4)));
    end
  endgenerate

  // Properties
  always @(posedge clk) begin
    if (rst_n && started_reg) begin
      for (ni = 0; ni < NUM_NI; ni = ni + 1) begin
        for (vc = 0; vc < NUM_VC; vc = vc + 1) begin
          // Credits never above buffer space at the NI ports
          assert (ni_credit_reg[ni][vc] + ni_used_reg[ni][vc] <= COUNT_W'(VC_DEPTH));
          assert (ni_held_reg[ni][vc] <= COUNT_W'(VC_DEPTH));
        end
        if (ni_out_valid[ni]) begin
          // Whole packets, one at a time in each VC
          assert (ni_out_flit[ni*RF_W+`YNK_RF_HEAD] ==
                  !ni_out_open_reg[ni][ni_out_flit[ni*RF_W+:CLS_W]]);
          assert (!ni_out_flit[ni*RF_W+`YNK_RF_ERR]);

          // Tracked flits leave once, at their destination, the second after the first
          if (ni_out_flit[ni*RF_W+CTRL_W+:FLIT_WIDTH] == TAG_FIRST) begin
            assert (first_sent_reg && !first_out_reg[ni] && first_dest[ni]);
          end
          if (ni_out_flit[ni*RF_W+CTRL_W+:FLIT_WIDTH] == TAG_SECOND) begin
            assert (second_sent_reg && !second_out_reg[ni] && first_out_reg[ni]);
          end
        end
      end

      for (link = 0; link < NUM_LINKS; link = link + 1) begin
        for (vc = 0; vc < NUM_VC; vc = vc + 1) begin
          // Credits never above buffer space on a link
          assert (link_sent_reg[link][vc] <= COUNT_W'(VC_DEPTH));
          assert (link_held_reg[link][vc] <= COUNT_W'(VC_DEPTH));
        end
      end
    end
  end

  // Per link direction, checked at the receiving end
  generate
    for (t = 0; t < NUM_TILES; t = t + 1) begin : g_link_check
      for (d = 0; d < NUM_DIRS; d = d + 1) begin : g_dir
        localparam int X = t % 2;
        localparam int Y = t / 2;
        localparam [NUM_DIRS-1:0] PRESENT = {X > 0, Y > 0, X < 1, Y < 1};
        localparam int NBR = (d == `YNK_DIR_N) ? t + 2 : (d == `YNK_DIR_E) ? t + 1 :
            (d == `YNK_DIR_S) ? t - 2 : t - 1;
        localparam int IN = NBR * NUM_DIRS + (d + 2) % NUM_DIRS;
        if (PRESENT[d]) begin : g_present
          wire [RF_W-1:0] flit = rx_flit[IN*RF_W+:RF_W];
          wire [FLIT_WIDTH-1:0] flit_tag = flit[CTRL_W+:FLIT_WIDTH];
          always @(posedge clk) begin
            if (rst_n && started_reg && rx_accept[IN]) begin
              // Whole packets in each VC, and no head through a clear C bit
              assert (flit[`YNK_RF_HEAD] == !link_open_reg[IN][flit[`YNK_RF_CLS]]);
              if (flit[`YNK_RF_HEAD]) begin
                assert (conn_set(cfg_route[t*RX_W+:RX_W], flit[`YNK_RF_CLS], d));
              end

              // Tracked flits cross once and in order, across replays
              if (flit_tag == TAG_FIRST) begin
                assert (first_sent_reg && !first_link_reg[IN]);
              end
              if (flit_tag == TAG_SECOND) begin
                assert (second_sent_reg && !second_link_reg[IN] && first_link_reg[IN]);
              end
            end
          end
        end
      end
    end
  endgenerate

  // Links stay up, since the error threshold is zero
  always @(posedge clk) begin
    if (rst_n && started_reg) begin
      assert (link_failed == '0);
    end
  end

endmodule
