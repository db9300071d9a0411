// Single router proof harness
`include "ynk_defs.vh"

module ynk_formal_router #(
    parameter int FLIT_WIDTH  = 4,
    parameter int VC_DEPTH    = 2,
    parameter int RETRY_DEPTH = 4
) (
    input logic clk,
    input logic rst_n,

    // Tile NI injection and ejection
    input logic                      l_valid,
    input logic [`YNK_RF_CTRL_W-1:0] l_ctrl,
    input logic [    FLIT_WIDTH-1:0] l_tag,
    input logic [   `YNK_NUM_VC-1:0] l_free,
    input logic                      l_reset_in,

    // East neighbour transmitter and receiver
    input logic                      e_valid,
    input logic [`YNK_RF_CTRL_W-1:0] e_ctrl,
    input logic                      e_free,
    input logic [`YNK_CLS_WIDTH-1:0] e_free_vc,
    input logic                      hbeat,

    // Configuration, sampled in reset
    input logic [`YNK_RX_W-1:0] cfg_route_in,
    input logic [`YNK_RX_W-1:0] east_export_in,
    input logic [          7:0] ack_timeout_in,
    input logic [         15:0] arb_cfg_in
);

  localparam int RF_W = `YNK_RF_W(FLIT_WIDTH);
  localparam int LF_W = `YNK_LF_W(FLIT_WIDTH);
  localparam int SB_W = `YNK_SB_W;
  localparam int RX_W = `YNK_RX_W;
  localparam int NUM_VC = `YNK_NUM_VC;
  localparam int NUM_MESH = `YNK_NUM_MESH_PORTS;
  localparam int CW = `YNK_SB_CREDIT_CW;
  localparam int CTRL_W = `YNK_RF_CTRL_W;
  localparam int CLS_W = `YNK_CLS_WIDTH;
  localparam int COUNT_W = 4;
  localparam int CLS_SLOTS = 1 << `YNK_CLS_WIDTH;
  localparam int DIR_E = `YNK_DIR_E;
  localparam int PORT_E = 1;
  localparam int PORT_L = 4;
  localparam int NUM_OUT = 2;
  localparam int OUT_E = 0;
  localparam int OUT_L = 1;
  localparam [FLIT_WIDTH-1:0] TAG_NONE = '0;
  localparam [FLIT_WIDTH-1:0] TAG_FIRST = 1;
  localparam [FLIT_WIDTH-1:0] TAG_SECOND = 2;

  // Reset in the first cycle
  logic started_reg = 1'b0;
  always @(posedge clk) started_reg <= 1'b1;
  always @(*) if (!started_reg) assume (!rst_n);

  // Take any configuration during reset and hold it
  logic [RX_W-1:0] cfg_route;
  logic [RX_W-1:0] east_export;
  logic [7:0] ack_timeout;
  logic [15:0] arb_cfg;
  always @(posedge clk) begin
    if (!rst_n) begin
      cfg_route <= cfg_route_in;
      east_export <= east_export_in;
      ack_timeout <= ack_timeout_in;
      arb_cfg <= arb_cfg_in;
    end
  end
  wire [`YNK_LC_W-1:0] cfg_link = {arb_cfg, ack_timeout, 24'h000000};
  wire [NUM_MESH*RX_W-1:0] nbr_export = {{(2 * RX_W) {1'b0}}, east_export, {RX_W{1'b0}}};

  // Router at (0, 0) with its east link only
  wire [NUM_MESH-1:0] link_present = 4'b0010;

  wire [NUM_MESH*LF_W-1:0] m_link_flit;
  wire [NUM_MESH*SB_W-1:0] s_link_sb;
  wire [NUM_MESH*LF_W-1:0] s_link_flit;
  wire [NUM_MESH*SB_W-1:0] m_link_sb;
  wire [RX_W-1:0] rt_export;
  wire [NUM_VC-1:0] m_l_credit;
  wire m_l_valid;
  wire [RF_W-1:0] m_l_flit;
  wire l_ni_rx_empty;
  wire [NUM_VC-1:0] m_mp_credit;
  wire m_mp_valid;
  wire [RF_W-1:0] m_mp_flit;
  wire mp_ni_rx_empty;
  wire [NUM_VC-1:0] idle;
  wire evt_valid;
  wire [`YNK_EVT_CODE_W-1:0] evt_code;
  wire [`YNK_EVT_DATA_W-1:0] evt_data;
  wire evt_lost;
  wire [NUM_MESH-1:0] link_failed;

  wire [RF_W-1:0] l_flit = {l_tag, l_ctrl};

  // Request bundle that the tile NI registers with its flit
  wire [`YNK_NQ_W-1:0] l_req = {
    l_ctrl[`YNK_RF_BCAST],
    l_ctrl[`YNK_RF_TAIL],
    l_ctrl[`YNK_RF_HEAD],
    6'd1 << l_ctrl[`YNK_RF_LA_PORT],
    5'd1 << l_ctrl[`YNK_RF_CLS]
  };

  // Tile NI reset, free in every cycle when the NI_RESET task runs
`ifdef NI_RESET
  wire l_ni_reset = l_reset_in;
`else
  wire l_ni_reset = 1'b0;
`endif
  wire [RF_W-1:0] e_flit = {TAG_NONE, e_ctrl};

  ynk_router #(
      .FLIT_WIDTH (FLIT_WIDTH),
      .VC_DEPTH   (VC_DEPTH),
      .RETRY_DEPTH(RETRY_DEPTH),
      .HAS_M      (0)
  ) u_router (
      .clk              (clk),
      .rst_n            (rst_n),
      .coord_x          (3'd0),
      .coord_y          (3'd0),
      .cfg_route        (cfg_route),
      .cfg_link         (cfg_link),
      .cfg_drain_exclude(1'b0),
      .cfg_drain_prio   ({NUM_VC{1'b0}}),
      .rt_export        (rt_export),
      .nbr_export       (nbr_export),
      .link_present     (link_present),
      .m_link_flit      (m_link_flit),
      .s_link_sb        (s_link_sb),
      .s_link_flit      (s_link_flit),
      .m_link_sb        (m_link_sb),
      .s_l_valid        (l_valid),
      .s_l_flit         (l_flit),
      .s_l_req          (l_req),
      .m_l_credit       (m_l_credit),
      .m_l_valid        (m_l_valid),
      .m_l_flit         (m_l_flit),
      .s_l_credit       (l_free),
      .l_ni_reset       (l_ni_reset),
      .l_ni_rx_empty    (l_ni_rx_empty),
      .s_mp_valid       (1'b0),
      .s_mp_flit        ({RF_W{1'b0}}),
      .s_mp_req         ({`YNK_NQ_W{1'b0}}),
      .m_mp_credit      (m_mp_credit),
      .m_mp_valid       (m_mp_valid),
      .m_mp_flit        (m_mp_flit),
      .s_mp_credit      ({NUM_VC{1'b0}}),
      .mp_ni_reset      (1'b1),
      .mp_ni_rx_empty   (mp_ni_rx_empty),
      .idle             (idle),
      .evt_valid        (evt_valid),
      .evt_ready        (1'b1),
      .evt_code         (evt_code),
      .evt_data         (evt_data),
      .evt_lost         (evt_lost),
      .link_failed      (link_failed)
  );

  // East neighbour ends of both link directions
  wire [`YNK_SEQ_W-1:0] e_tx_free;
  wire [LF_W-1:0] e_link;
  wire [NUM_VC*CW-1:0] e_credit_ret;
  wire [NUM_VC-1:0] e_tx_idle;
  wire e_tx_failed;
  wire e_nbr_dead;
  wire [SB_W-1:0] e_sb;
  wire e_lt_valid;
  wire [RF_W-1:0] e_lt_flit;
  wire [RF_W-1:0] e_sa_flit;
  wire e_sa_accept;
  wire [NUM_VC-1:0] e_rx_idle;
  wire e_rx_failed;

  assign s_link_flit = {{(2 * LF_W) {1'b0}}, e_link, {LF_W{1'b0}}};
  assign s_link_sb   = {{(2 * SB_W) {1'b0}}, e_sb, {SB_W{1'b0}}};

  ynk_link_tx #(
      .FLIT_WIDTH (FLIT_WIDTH),
      .RETRY_DEPTH(RETRY_DEPTH)
  ) u_east_tx (
      .clk         (clk),
      .rst_n       (rst_n),
      .link_present(1'b1),
      .cfg_link    (cfg_link),
      .fail_in     (1'b0),
      .s_valid     (e_valid),
      .s_flit      (e_flit),
      .tx_free     (e_tx_free),
      .m_link      (e_link),
      .s_sb        (m_link_sb[DIR_E*SB_W+:SB_W]),
      .credit_ret  (e_credit_ret),
      .idle        (e_tx_idle),
      .link_failed (e_tx_failed),
      .nbr_dead    (e_nbr_dead)
  );

  ynk_link_rx #(
      .FLIT_WIDTH(FLIT_WIDTH)
  ) u_east_rx (
      .clk         (clk),
      .rst_n       (rst_n),
      .link_present(1'b1),
      .cfg_link    (cfg_link),
      .fail_in     (1'b0),
      .hbeat       (hbeat),
      .s_link      (m_link_flit[DIR_E*LF_W+:LF_W]),
      .m_sb        (e_sb),
      .lt_valid    (e_lt_valid),
      .lt_flit     (e_lt_flit),
      .sa_flit     (e_sa_flit),
      .sa_accept   (e_sa_accept),
      .credit_valid(e_free),
      .credit_vc   (e_free_vc),
      .idle        (e_rx_idle),
      .link_failed (e_rx_failed)
  );

  // Head departure bound, checked inside the router
  ynk_formal_router_grant #(
      .FLIT_WIDTH(FLIT_WIDTH),
      .NUM_PORTS (5)
  ) u_grant (
      .clk      (clk),
      .rst_n    (rst_n),
      .out_gnt  (u_router.out_gnt),
      .req_head (u_router.req_head),
      .st_valid (u_router.st_valid),
      .xbar_flit(u_router.xbar_flit)
  );

  // Sender credits, packet state and the route fields of the open packet
  logic [COUNT_W-1:0] l_credit_reg[CLS_SLOTS];
  logic [COUNT_W-1:0] l_used_reg[CLS_SLOTS];
  logic l_wait_reg;
  logic l_reset_d1_reg;
  logic [COUNT_W-1:0] e_credit_reg[CLS_SLOTS];
  logic [CLS_SLOTS-1:0] l_open_reg;
  logic [CLS_SLOTS-1:0] e_open_reg;
  logic [1:0] l_length_reg[CLS_SLOTS];
  logic [1:0] e_length_reg[CLS_SLOTS];
  logic [CTRL_W-1:0] l_route_reg[CLS_SLOTS];
  logic [CTRL_W-1:0] e_route_reg[CLS_SLOTS];

  // Receiver occupancy and packet state at each output
  logic [COUNT_W-1:0] held_reg[NUM_OUT][CLS_SLOTS];
  logic [CLS_SLOTS-1:0] out_open_reg[NUM_OUT];

  // Tracked flits
  logic first_sent_reg;
  logic first_reset_reg;
  logic second_sent_reg;
  logic [CTRL_W-1:0] first_ctrl_reg;
  logic [NUM_OUT-1:0] first_seen_reg;
  logic [NUM_OUT-1:0] second_seen_reg;

  wire [CLS_W-1:0] l_cls = l_ctrl[`YNK_RF_CLS];
  wire [CLS_W-1:0] e_cls = e_ctrl[`YNK_RF_CLS];
  localparam int SAME_LSB = `YNK_RF_ERR + 1;
  localparam int SAME_W = CTRL_W - SAME_LSB;

  // Legal packets from the NI and the neighbour
  // Every flit of a packet repeats the class and route fields of its head.
  always @(*) begin
    if (l_ni_reset) begin
      assume (!l_valid);
      assume (l_free == '0);
    end
    if (l_valid) begin
      assume (l_cls < NUM_VC);
      assume (l_credit_reg[l_cls] != '0);
      assume (!l_ctrl[`YNK_RF_ERR]);
      assume (l_ctrl[`YNK_RF_HEAD] == !l_open_reg[l_cls]);
      if (l_open_reg[l_cls]) begin
        assume (l_ctrl[CTRL_W-1:SAME_LSB] == l_route_reg[l_cls][CTRL_W-1:SAME_LSB]);
        assume (l_ctrl[`YNK_RF_TAIL] || (l_length_reg[l_cls] < 2'd2));
      end
      if (l_cls == `YNK_CLS_C_SNP) begin
        assume (l_ctrl[`YNK_RF_BCAST]);
      end
    end
    if (e_valid) begin
      assume (e_cls < NUM_VC);
      assume (e_credit_reg[e_cls] != '0);
      assume (e_tx_free != '0);
      assume (!e_ctrl[`YNK_RF_ERR]);
      assume (e_ctrl[`YNK_RF_HEAD] == !e_open_reg[e_cls]);
      if (e_open_reg[e_cls]) begin
        assume (e_ctrl[CTRL_W-1:SAME_LSB] == e_route_reg[e_cls][CTRL_W-1:SAME_LSB]);
        assume (e_ctrl[`YNK_RF_TAIL] || (e_length_reg[e_cls] < 2'd2));
      end
      if (e_cls == `YNK_CLS_C_SNP) begin
        assume (e_ctrl[`YNK_RF_BCAST]);
      end
    end

    // Two tracked flits from L, the second after the first in its VC
    if (!l_valid) begin
      assume (l_tag == TAG_NONE);
    end
    assume ((l_tag == TAG_NONE) || (l_tag == TAG_FIRST) || (l_tag == TAG_SECOND));
    if (l_tag == TAG_FIRST) begin
      assume (!first_sent_reg);
    end
    if (l_tag == TAG_SECOND) begin
      assume (first_sent_reg && !second_sent_reg);
      assume (l_cls == first_ctrl_reg[`YNK_RF_CLS]);
      assume (l_ctrl[CTRL_W-1:SAME_LSB] == first_ctrl_reg[CTRL_W-1:SAME_LSB]);
    end

    // Free only slots that hold a flit
    if (e_free) begin
      assume (e_free_vc < NUM_VC);
      assume ((held_reg[OUT_E][e_free_vc] != '0) ||
              (e_sa_accept && (e_sa_flit[`YNK_RF_CLS] == e_free_vc)));
    end
  end

  integer vc;
  always @(*) begin
    for (vc = 0; vc < NUM_VC; vc = vc + 1) begin
      if (l_free[vc]) begin
        assume (held_reg[OUT_L][vc] != '0);
      end
    end
  end

  // Count and follow every flit at the ports
  wire [CLS_W-1:0] e_out_cls = e_sa_flit[`YNK_RF_CLS];
  wire [CLS_W-1:0] l_out_cls = m_l_flit[`YNK_RF_CLS];
  wire [NUM_OUT-1:0] out_valid = {m_l_valid, e_sa_accept};
  wire [RF_W-1:0] out_flit[NUM_OUT];
  assign out_flit[OUT_E] = e_sa_flit;
  assign out_flit[OUT_L] = m_l_flit;

  integer out;
  always @(posedge clk) begin
    if (!rst_n) begin
      l_open_reg <= '0;
      e_open_reg <= '0;
      l_wait_reg <= 1'b0;
      l_reset_d1_reg <= 1'b0;
      first_sent_reg <= 1'b0;
      first_reset_reg <= 1'b0;
      second_sent_reg <= 1'b0;
      first_seen_reg <= '0;
      second_seen_reg <= '0;
      for (vc = 0; vc < NUM_VC; vc = vc + 1) begin
        l_credit_reg[vc] <= COUNT_W'(VC_DEPTH);
        l_used_reg[vc]   <= '0;
        e_credit_reg[vc] <= COUNT_W'(VC_DEPTH);
        l_length_reg[vc] <= '0;
        e_length_reg[vc] <= '0;
      end
      for (out = 0; out < NUM_OUT; out = out + 1) begin
        out_open_reg[out] <= '0;
        for (vc = 0; vc < NUM_VC; vc = vc + 1) begin
          held_reg[out][vc] <= '0;
        end
      end
    end else begin
      for (vc = 0; vc < NUM_VC; vc = vc + 1) begin
        if (l_ni_reset) begin
          l_credit_reg[vc] <= '0;
        end else if (l_wait_reg) begin
          l_credit_reg[vc] <= l_ni_rx_empty ? COUNT_W'(VC_DEPTH) : '0;
        end else begin
          l_credit_reg[vc] <= l_credit_reg[vc] - COUNT_W'(l_valid && (l_cls == vc)) +
              COUNT_W'(m_l_credit[vc]);
        end
        l_used_reg[vc] <= l_used_reg[vc] + COUNT_W'(l_valid && (l_cls == vc)) -
            COUNT_W'(m_l_credit[vc]);
        e_credit_reg[vc] <= e_credit_reg[vc] - COUNT_W'(e_valid && (e_cls == vc)) +
            COUNT_W'(e_credit_ret[CW*vc+:CW]);
        held_reg[OUT_E][vc] <= held_reg[OUT_E][vc] + COUNT_W'(e_sa_accept && (e_out_cls == vc)) -
            COUNT_W'(e_free && (e_free_vc == vc));
        if (l_ni_reset) begin
          held_reg[OUT_L][vc] <= '0;
        end else begin
          held_reg[OUT_L][vc] <= held_reg[OUT_L][vc] + COUNT_W'(m_l_valid && (l_out_cls == vc)) -
              COUNT_W'(l_free[vc]);
        end
      end

      l_reset_d1_reg <= l_ni_reset;
      if (l_ni_reset) begin
        l_wait_reg <= 1'b1;
      end else if (l_ni_rx_empty) begin
        l_wait_reg <= 1'b0;
      end

      if (l_ni_reset) begin
        l_open_reg <= '0;
      end else if (l_valid) begin
        l_open_reg[l_cls]   <= !l_ctrl[`YNK_RF_TAIL];
        l_length_reg[l_cls] <= l_ctrl[`YNK_RF_HEAD] ? 2'd1 : l_length_reg[l_cls] + 2'd1;
        if (l_ctrl[`YNK_RF_HEAD]) begin
          l_route_reg[l_cls] <= l_ctrl;
        end
      end
      if (e_valid) begin
        e_open_reg[e_cls]   <= !e_ctrl[`YNK_RF_TAIL];
        e_length_reg[e_cls] <= e_ctrl[`YNK_RF_HEAD] ? 2'd1 : e_length_reg[e_cls] + 2'd1;
        if (e_ctrl[`YNK_RF_HEAD]) begin
          e_route_reg[e_cls] <= e_ctrl;
        end
      end

      if (l_valid && (l_tag == TAG_FIRST)) begin
        first_sent_reg <= 1'b1;
        first_ctrl_reg <= l_ctrl;
      end
      if (first_sent_reg && l_ni_reset) begin
        first_reset_reg <= 1'b1;
      end
      if (l_valid && (l_tag == TAG_SECOND)) begin
        second_sent_reg <= 1'b1;
      end

      for (out = 0; out < NUM_OUT; out = out + 1) begin
        if ((out == OUT_L) && l_ni_reset) begin
          out_open_reg[out] <= '0;
        end else if (out_valid[out]) begin
          out_open_reg[out][out_flit[out][`YNK_RF_CLS]] <= !out_flit[out][`YNK_RF_TAIL];
          if (out_flit[out][CTRL_W+:FLIT_WIDTH] == TAG_FIRST) begin
            first_seen_reg[out] <= 1'b1;
          end
          if (out_flit[out][CTRL_W+:FLIT_WIDTH] == TAG_SECOND) begin
            second_seen_reg[out] <= 1'b1;
          end
        end
      end
    end
  end

  // Connectivity bit of the east port for each network
  wire [`YNK_NR_W-1:0] e_net = (e_out_cls == `YNK_CLS_M_RSP) ? cfg_route[`YNK_RX_MRSP] :
      (e_out_cls == `YNK_CLS_M_REQ) ? cfg_route[`YNK_RX_MEM] : cfg_route[`YNK_RX_DOM];
  wire e_conn = e_net[DIR_E];
  wire [`YNK_PORT_WIDTH-1:0] first_port = first_ctrl_reg[`YNK_RF_LA_PORT];
  wire first_bcast = first_ctrl_reg[`YNK_RF_BCAST];
  wire [`YNK_PORT_WIDTH-1:0] out_port[NUM_OUT];
  assign out_port[OUT_E] = `YNK_PORT_E;
  assign out_port[OUT_L] = `YNK_PORT_L;

  // Properties
  always @(posedge clk) begin
    if (rst_n && started_reg) begin
      for (vc = 0; vc < NUM_VC; vc = vc + 1) begin
        // Credits never above buffer space
        assert (l_credit_reg[vc] + l_used_reg[vc] <= COUNT_W'(VC_DEPTH));
        assert (e_credit_reg[vc] <= COUNT_W'(VC_DEPTH));
        assert (held_reg[OUT_E][vc] <= COUNT_W'(VC_DEPTH));
        assert (held_reg[OUT_L][vc] <= COUNT_W'(VC_DEPTH));
      end

      for (out = 0; out < NUM_OUT; out = out + 1) begin
        if (out_valid[out]) begin
          // Whole packets, one at a time in each output VC
          assert (out_flit[out][`YNK_RF_HEAD] == !out_open_reg[out][out_flit[out][`YNK_RF_CLS]]);

          // Error flag only on a tail
          if (out_flit[out][`YNK_RF_ERR]) begin
            assert (out_flit[out][`YNK_RF_TAIL]);
          end

          // Tracked flits leave once, at their own port, in order
          if (out_flit[out][CTRL_W+:FLIT_WIDTH] == TAG_FIRST) begin
            assert (first_sent_reg && !first_seen_reg[out]);
            assert (first_bcast || (first_port == out_port[out]));
          end
          if (out_flit[out][CTRL_W+:FLIT_WIDTH] == TAG_SECOND) begin
            assert (second_sent_reg && !second_seen_reg[out]);
            assert (first_seen_reg[out] || first_reset_reg);
          end
        end
      end

      // No head through a port whose connectivity bit is clear
      if (e_sa_accept && e_sa_flit[`YNK_RF_HEAD]) begin
        assert (e_conn);
      end

      // Nothing handed to an NI in reset
      if (l_ni_reset && l_reset_d1_reg) begin
        assert (!m_l_valid);
      end

      // Link ends stay up
      assert (link_failed == '0);
    end
  end

endmodule
