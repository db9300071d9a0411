// Single router proof harness
`include "ynk_defs.vh"

module ynk_formal_router
  import ynk_formal_pkg::*;
#(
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
`ifdef NI_RESET
  localparam bit WITH_NI_RESET = 1'b1;
`else
  localparam bit WITH_NI_RESET = 1'b0;
`endif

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
  wire [`YNK_NQ_W-1:0] l_req = request_of(l_ctrl);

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

  wire e_conn = conn_set(cfg_route, e_out_cls, DIR_E);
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
        end
      end

      // No head through a port whose connectivity bit is clear
      if (e_sa_accept && e_sa_flit[`YNK_RF_HEAD]) begin
        assert (e_conn);
      end

      // Tracked flits leave once, at their own port, in order
      for (out = 0; out < NUM_OUT; out = out + 1) begin
        if (out_valid[out]) begin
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

      // Nothing handed to an NI in reset
      if (l_ni_reset && l_reset_d1_reg) begin
        assert (!m_l_valid);
      end

      // Link ends stay up
      assert (link_failed == '0);
    end
  end

`ifdef INDUCTION
  // Router state read for the invariants
  localparam int NP = 5;
  localparam int RC_W = $clog2(VC_DEPTH + 1);
  localparam int PTR_W = (VC_DEPTH > 1) ? $clog2(VC_DEPTH) : 1;
  localparam [1:0] MODE_IDLE = 2'd0;
  localparam [1:0] MODE_UNI = 2'd1;
  localparam [1:0] MODE_BCAST = 2'd2;
  localparam [1:0] MODE_DROP = 2'd3;

  wire [RC_W-1:0] in_count[NP][NUM_VC];
  wire [1:0] in_mode[NP][NUM_VC];
  wire [`YNK_PORT_WIDTH-1:0] in_out[NP][NUM_VC];
  wire [PTR_W-1:0] in_rd[NP][NUM_VC];
  wire [PTR_W-1:0] in_wr[NP][NUM_VC];
  wire [NUM_VC-1:0] in_open[NP];
  wire [NUM_VC-1:0] in_closing[NP];
  wire [RC_W-1:0] out_credit[NP][NUM_VC];
  wire [NUM_VC-1:0] out_owned[NP];
  wire [NUM_VC-1:0] out_hold[NP];
  wire [NUM_VC-1:0] in_pick[NP];
  wire [`YNK_PORT_WIDTH-1:0] out_owner[NP][NUM_VC];
  wire [NP-1:0] st_valid;
  wire [NP-1:0] st_sink;
  wire [CLS_W-1:0] st_cls[NP];

  genvar port_index;
  genvar vc_index;
  generate
    for (port_index = 0; port_index < NP; port_index = port_index + 1) begin : g_state
      assign in_open[port_index] = u_router.g_in[port_index].u_input.open_reg;
      assign in_closing[port_index] = u_router.g_in[port_index].u_input.closing_reg;
      assign in_pick[port_index] = u_router.g_in[port_index].u_input.pick_reg;
      assign out_owned[port_index] = u_router.g_out[port_index].u_output.owner_valid_reg;
      assign out_hold[port_index] = u_router.g_out[port_index].u_output.hold_reg;
      assign st_valid[port_index] = u_router.g_out[port_index].u_output.st_valid;
      assign st_sink[port_index] = u_router.g_out[port_index].u_output.st_sink;
      assign st_cls[port_index] = u_router.g_out[port_index].u_output.st_cls;
      for (vc_index = 0; vc_index < NUM_VC; vc_index = vc_index + 1) begin : g_vc
        assign in_count[port_index][vc_index] = u_router.g_in[port_index].u_input.vc_count_reg[vc_index*RC_W+:RC_W];
        assign in_mode[port_index][vc_index] = u_router.g_in[port_index].u_input.mode_reg[vc_index*2+:2];
        assign in_out[port_index][vc_index] = u_router.g_in[port_index].u_input.out_reg[vc_index*`YNK_PORT_WIDTH+:`YNK_PORT_WIDTH];
        assign in_rd[port_index][vc_index] = u_router.g_in[port_index].u_input.rd_ptr_reg[vc_index*PTR_W+:PTR_W];
        assign in_wr[port_index][vc_index] = u_router.g_in[port_index].u_input.wr_ptr_reg[vc_index*PTR_W+:PTR_W];
        assign out_credit[port_index][vc_index] = u_router.g_out[port_index].u_output.credit_reg[vc_index];
        assign out_owner[port_index][vc_index] = u_router.g_out[port_index].u_output.owner_reg[vc_index];
      end
    end
  endgenerate

  wire [NUM_VC-1:0] l_credit_pending = u_router.g_ni[0].credit_reg;

  // VC buffer slots, ST selects and arrivals of every input
  // The queue views hold the flits of each VC in order from its read pointer.
  wire [CTRL_W-1:0] slot_ctrl[NP][NUM_VC][VC_DEPTH];
  wire [FLIT_WIDTH-1:0] slot_tag[NP][NUM_VC][VC_DEPTH];
  wire [CTRL_W-1:0] queue_ctrl[NP][NUM_VC][VC_DEPTH];
  wire [FLIT_WIDTH-1:0] queue_tag[NP][NUM_VC][VC_DEPTH];
  wire [CLS_W-1:0] st_vc[NP];
  wire [PTR_W-1:0] st_slot[NP];
  wire [NP-1:0] st_synth;
  wire [CTRL_W-1:0] st_synth_ctrl[NP];
  wire [NP-1:0] st_sel[NP];
  wire [NP-1:0] sa_valid;
  genvar depth_index;
  generate
    for (port_index = 0; port_index < NP; port_index = port_index + 1) begin : g_buffer
      assign st_vc[port_index] = u_router.g_in[port_index].u_input.u_buffer.st_vc_reg;
      assign st_slot[port_index] = u_router.g_in[port_index].u_input.u_buffer.st_slot_reg;
      assign st_synth[port_index] = u_router.g_in[port_index].u_input.u_buffer.st_synth_reg;
      assign st_synth_ctrl[port_index] = u_router.g_in[port_index].u_input.u_buffer.st_ctrl_reg;
      assign st_sel[port_index] = u_router.g_out[port_index].u_output.st_sel;
      for (vc_index = 0; vc_index < NUM_VC; vc_index = vc_index + 1) begin : g_vc
        for (depth_index = 0; depth_index < VC_DEPTH; depth_index = depth_index + 1) begin : g_slot
          assign slot_ctrl[port_index][vc_index][depth_index] =
              u_router.g_in[port_index].u_input.u_buffer.buf_mem[vc_index][depth_index][CTRL_W-1:0];
          assign slot_tag[port_index][vc_index][depth_index] =
              u_router.g_in[port_index].u_input.u_buffer.buf_mem[vc_index][depth_index][CTRL_W+:FLIT_WIDTH];
          assign queue_ctrl[port_index][vc_index][depth_index] =
              slot_ctrl[port_index][vc_index][PTR_W'(in_rd[port_index][vc_index] + PTR_W'(depth_index))];
          assign queue_tag[port_index][vc_index][depth_index] =
              slot_tag[port_index][vc_index][PTR_W'(in_rd[port_index][vc_index] + PTR_W'(depth_index))];
        end
      end
    end
    for (port_index = 0; port_index < NUM_MESH; port_index = port_index + 1) begin : g_arrival
      assign sa_valid[port_index] = u_router.g_link[port_index].sa_valid_reg;
    end
    assign sa_valid[PORT_L] = 1'b0;
  endgenerate

  // Reset seen in the last cycle
  logic after_reset_reg;
  always @(posedge clk) after_reset_reg <= !rst_n;

  // Retry buffers of both east link directions
  localparam int ENTRY_W = LF_W - 2;
  wire [RETRY_DEPTH*ENTRY_W-1:0] out_entries;
  wire [RETRY_DEPTH*ENTRY_W-1:0] in_entries;
  genvar slot;
  generate
    for (slot = 0; slot < RETRY_DEPTH; slot = slot + 1) begin : g_entry
      assign out_entries[slot*ENTRY_W+:ENTRY_W] = u_router.g_link[DIR_E].u_tx.entry_reg[slot];
      assign in_entries[slot*ENTRY_W+:ENTRY_W] = u_east_tx.entry_reg[slot];
    end
  endgenerate

  // Retry entries not yet accepted, oldest first
  localparam int SEQ_W = `YNK_SEQ_W;
  localparam int INDEX_W = $clog2(RETRY_DEPTH);
  localparam int FLIT_LSB = SEQ_W + 16;
  wire [SEQ_W-1:0] in_expected = u_router.g_link[DIR_E].u_rx.expected_reg;
  wire [SEQ_W-1:0] in_tail = u_east_tx.tail_reg;
  wire [SEQ_W-1:0] out_expected = u_east_rx.expected_reg;
  wire [SEQ_W-1:0] out_tail = u_router.g_link[DIR_E].u_tx.tail_reg;
  wire [RETRY_DEPTH-1:0] in_live;
  wire [RETRY_DEPTH-1:0] out_live;
  wire [CTRL_W-1:0] in_queue_ctrl[RETRY_DEPTH];
  wire [CTRL_W-1:0] out_queue_ctrl[RETRY_DEPTH];
  wire [FLIT_WIDTH-1:0] in_queue_tag[RETRY_DEPTH];
  wire [FLIT_WIDTH-1:0] out_queue_tag[RETRY_DEPTH];
  generate
    for (slot = 0; slot < RETRY_DEPTH; slot = slot + 1) begin : g_live
      wire [INDEX_W-1:0] in_slot = INDEX_W'(in_expected) + INDEX_W'(slot);
      wire [INDEX_W-1:0] out_slot = INDEX_W'(out_expected) + INDEX_W'(slot);
      assign in_live[slot] = SEQ_W'(slot) < SEQ_W'(in_tail - in_expected);
      assign out_live[slot] = SEQ_W'(slot) < SEQ_W'(out_tail - out_expected);
      assign in_queue_ctrl[slot] = in_entries[in_slot*ENTRY_W+FLIT_LSB+:CTRL_W];
      assign out_queue_ctrl[slot] = out_entries[out_slot*ENTRY_W+FLIT_LSB+:CTRL_W];
      assign in_queue_tag[slot] = in_entries[in_slot*ENTRY_W+FLIT_LSB+CTRL_W+:FLIT_WIDTH];
      assign out_queue_tag[slot] = out_entries[out_slot*ENTRY_W+FLIT_LSB+CTRL_W+:FLIT_WIDTH];
    end
  endgenerate

  // Link from the router to the east neighbour
  wire [COUNT_W-1:0] out_unsent[NUM_VC];
  wire [COUNT_W-1:0] out_returning[NUM_VC];

  ynk_formal_link_inv #(
      .FLIT_WIDTH (FLIT_WIDTH),
      .RETRY_DEPTH(RETRY_DEPTH),
      .COUNT_W    (COUNT_W)
  ) u_out_link (
      .check          (rst_n && started_reg),
      .after_reset    (after_reset_reg),
      .head           (u_router.g_link[DIR_E].u_tx.head_reg),
      .tail           (u_router.g_link[DIR_E].u_tx.tail_reg),
      .send           (u_router.g_link[DIR_E].u_tx.send_reg),
      .free           (u_router.g_link[DIR_E].u_tx.free_reg),
      .entries        (out_entries),
      .link_data      (u_router.g_link[DIR_E].u_tx.link_data_reg),
      .link_valid     (u_router.g_link[DIR_E].u_tx.link_valid_reg),
      .link_hb        (u_router.g_link[DIR_E].u_tx.link_hb_reg),
      .credit_seen    (u_router.g_link[DIR_E].u_tx.credit_seen_reg),
      .tx_failed      (u_router.g_link[DIR_E].u_tx.failed_reg),
      .nbr_dead       (u_router.g_link[DIR_E].u_tx.nbr_dead_reg),
      .expected       (u_east_rx.expected_reg),
      .rx_data        (u_east_rx.rx_flit_reg),
      .rx_valid       (u_east_rx.rx_valid_reg),
      .rx_hb          (u_east_rx.rx_hb_reg),
      .sb             (u_east_rx.sb_reg),
      .credit_count   (u_east_rx.credit_count_reg),
      .episode_counted(u_east_rx.episode_counted_reg),
      .rx_nack_tgl    (u_east_rx.nack_tgl_reg),
      .rx_failed      (u_east_rx.failed_reg),
      .unsent         (out_unsent),
      .returning      (out_returning)
  );

  // Link from the east neighbour to the router
  wire [COUNT_W-1:0] in_unsent[NUM_VC];
  wire [COUNT_W-1:0] in_returning[NUM_VC];

  ynk_formal_link_inv #(
      .FLIT_WIDTH (FLIT_WIDTH),
      .RETRY_DEPTH(RETRY_DEPTH),
      .COUNT_W    (COUNT_W)
  ) u_in_link (
      .check          (rst_n && started_reg),
      .after_reset    (after_reset_reg),
      .head           (u_east_tx.head_reg),
      .tail           (u_east_tx.tail_reg),
      .send           (u_east_tx.send_reg),
      .free           (u_east_tx.free_reg),
      .entries        (in_entries),
      .link_data      (u_east_tx.link_data_reg),
      .link_valid     (u_east_tx.link_valid_reg),
      .link_hb        (u_east_tx.link_hb_reg),
      .credit_seen    (u_east_tx.credit_seen_reg),
      .tx_failed      (u_east_tx.failed_reg),
      .nbr_dead       (u_east_tx.nbr_dead_reg),
      .expected       (u_router.g_link[DIR_E].u_rx.expected_reg),
      .rx_data        (u_router.g_link[DIR_E].u_rx.rx_flit_reg),
      .rx_valid       (u_router.g_link[DIR_E].u_rx.rx_valid_reg),
      .rx_hb          (u_router.g_link[DIR_E].u_rx.rx_hb_reg),
      .sb             (u_router.g_link[DIR_E].u_rx.sb_reg),
      .credit_count   (u_router.g_link[DIR_E].u_rx.credit_count_reg),
      .episode_counted(u_router.g_link[DIR_E].u_rx.episode_counted_reg),
      .rx_nack_tgl    (u_router.g_link[DIR_E].u_rx.nack_tgl_reg),
      .rx_failed      (u_router.g_link[DIR_E].u_rx.failed_reg),
      .unsent         (in_unsent),
      .returning      (in_returning)
  );

  // Credits plus occupancy, exclusive ownership and packet state
  // The invariants are checked in the state they describe, because a clocked
  // assertion is checked a cycle late and the induction step would then
  // start from a state that they do not constrain.
  always @(*) begin
    if (rst_n && started_reg) begin
      for (int lane = 0; lane < NUM_VC; lane = lane + 1) begin
        // Sender credits at L against the L input
        // Bound each term on its own, because the 4-bit sums below wrap.
        assert (in_count[PORT_L][lane] <= RC_W'(VC_DEPTH));
        assert (l_credit_reg[lane] <= COUNT_W'(VC_DEPTH));
        assert (l_used_reg[lane] <= COUNT_W'(VC_DEPTH));
        assert (l_used_reg[lane] == COUNT_W'(in_count[PORT_L][lane]) + COUNT_W'(l_credit_pending[lane]));
        if (l_wait_reg) begin
          assert (l_credit_reg[lane] == '0);
        end else begin
          assert (l_credit_reg[lane] + l_used_reg[lane] == COUNT_W'(VC_DEPTH));
        end

        // Output credits at L against the flits on their way and held by the NI
        assert (COUNT_W'(out_credit[PORT_L][lane]) +
            COUNT_W'(st_valid[PORT_L] && !st_sink[PORT_L] && (st_cls[PORT_L] == lane)) +
            COUNT_W'(m_l_valid && (l_out_cls == lane)) + held_reg[OUT_L][lane] == COUNT_W'(VC_DEPTH));

        // Credits across the east link in both directions
        assert (COUNT_W'(out_credit[PORT_E][lane]) +
            COUNT_W'(st_valid[PORT_E] && !st_sink[PORT_E] && (st_cls[PORT_E] == lane)) +
            out_unsent[lane] + held_reg[OUT_E][lane] + out_returning[lane] == COUNT_W'(VC_DEPTH));
        assert (e_credit_reg[lane] + in_unsent[lane] + COUNT_W'(in_count[PORT_E][lane]) +
            in_returning[lane] == COUNT_W'(VC_DEPTH));

        for (int port = 0; port < NP; port = port + 1) begin
          // Buffer pointers follow the count
          assert (in_count[port][lane] <= RC_W'(VC_DEPTH));
          assert (in_wr[port][lane] == PTR_W'(in_rd[port][lane] + PTR_W'(in_count[port][lane])));
          assert (out_credit[port][lane] <= RC_W'(VC_DEPTH));

          // A unicast packet open at an input owns its output VC, and only it
          if (lane != `YNK_CLS_C_SNP) begin
            assert (in_mode[port][lane] != MODE_BCAST);
            if (out_owned[port][lane]) begin
              assert (out_owner[port][lane] < NP);
            end
            if (in_mode[port][lane] == MODE_UNI) begin
              assert (in_out[port][lane] < NP);
              for (int owner = 0; owner < NP; owner = owner + 1) begin
                if (in_out[port][lane] == owner) begin
                  assert (out_owned[owner][lane] && (out_owner[owner][lane] == port));
                end
              end
            end
            for (int owner = 0; owner < NP; owner = owner + 1) begin
              if (out_owned[owner][lane] && (out_owner[owner][lane] == port)) begin
                assert ((in_mode[port][lane] == MODE_UNI) && (in_out[port][lane] == owner));
              end
            end
          end
        end

        // No output sinks, because no link fails and the NI is not reset
        for (int port = 0; port < NP; port = port + 1) begin
`ifdef NI_RESET
          if (port != PORT_L) begin
            assert (out_hold[port][lane] == 1'b0);
          end
`else
          assert (out_hold[port][lane] == 1'b0);
`endif
        end

        // Absent links bring no flit
        for (int port = 0; port < NP; port = port + 1) begin
          if ((port != PORT_L) && (port != PORT_E)) begin
            assert (in_count[port][lane] == '0);
            assert (in_mode[port][lane] == MODE_IDLE);
            assert (!in_open[port][lane]);
          end
        end

        // Live buffer slots hold flits of their own class
        for (int port = 0; port < NP; port = port + 1) begin
          for (int offset = 0; offset < VC_DEPTH; offset = offset + 1) begin
            if (offset < in_count[port][lane]) begin
              assert (queue_ctrl[port][lane][offset][`YNK_RF_CLS] == lane);
            end
          end
        end

        // The NI and the L input agree on the open packet
        // A packet cut by an NI reset stays open at the input until its
        // error tail leaves, and the NI waits for that before it sends again.
        if (l_wait_reg) begin
          assert (!l_open_reg[lane]);
        end
        if (in_closing[PORT_L][lane]) begin
          assert (in_open[PORT_L][lane] && l_wait_reg);
        end else begin
          assert (l_open_reg[lane] == in_open[PORT_L][lane]);
        end
        for (int port = 0; port < NP; port = port + 1) begin
          if (port != PORT_L) begin
            assert (!in_closing[port][lane]);
          end
        end
      end
    end
  end

  // Absent ports stay quiet, and the ST flit is the one its output counted
  always @(*) begin
    if (rst_n && started_reg) begin
      for (int port = 0; port < NP; port = port + 1) begin
        if ((port != PORT_L) && (port != PORT_E)) begin
          assert (!sa_valid[port]);
          assert (!st_valid[port]);
          assert (out_owned[port] == '0);
        end
        if (!WITH_NI_RESET || (port != PORT_L)) begin
          assert (!st_sink[port]);
        end
        for (int lane = 0; lane < NUM_VC; lane = lane + 1) begin
          if (in_mode[port][lane] == MODE_UNI) begin
            assert ((in_out[port][lane] == PORT_E) || (in_out[port][lane] == PORT_L));
            if (port == PORT_E) begin
              assert (in_out[port][lane] == PORT_L);
            end
          end
        end
        if (st_valid[port]) begin
          assert (st_cls[port] < NUM_VC);
          assert ((st_sel[port] == NP'(1) << PORT_E) || (st_sel[port] == NP'(1) << PORT_L));
          for (int source = 0; source < NP; source = source + 1) begin
            if (st_sel[port][source]) begin
              assert (st_vc[source] == st_cls[port]);
              if (st_synth[source]) begin
                assert (st_synth_ctrl[source][`YNK_RF_CLS] == st_cls[port]);
              end else begin
                assert (slot_ctrl[source][st_vc[source]][st_slot[source]][`YNK_RF_CLS] == st_cls[port]);
              end
            end
          end
        end
      end
      if (m_l_valid) begin
        assert (l_out_cls < NUM_VC);
      end
`ifndef NI_RESET
      // Only a VC closing after an NI reset synthesizes a tail
      assert (!l_wait_reg);
      assert (st_synth == '0);
`endif
    end
  end

  // Packet order in the VC buffers
  // An acquired snoop head stays first in its VC until its last copy leaves.
  logic [CTRL_W-1:0] entry_ctrl;
  logic [CTRL_W-1:0] last_ctrl;
  always @(*) begin
    for (int port = 0; port < NP; port = port + 1) begin
      for (int lane = 0; lane < NUM_VC; lane = lane + 1) begin
        last_ctrl = '0;
        for (int offset = 0; offset < VC_DEPTH; offset = offset + 1) begin
          entry_ctrl = queue_ctrl[port][lane][offset];
          if (rst_n && started_reg && (offset < in_count[port][lane])) begin
            assert (!entry_ctrl[`YNK_RF_ERR]);
            if (offset == 0) begin
              if (in_mode[port][lane] == MODE_IDLE) begin
                assert (entry_ctrl[`YNK_RF_HEAD]);
              end
              if ((in_mode[port][lane] == MODE_UNI) || (in_mode[port][lane] == MODE_DROP)) begin
                assert (!entry_ctrl[`YNK_RF_HEAD]);
              end
            end else begin
              assert (entry_ctrl[`YNK_RF_HEAD] == last_ctrl[`YNK_RF_TAIL]);
            end
          end
          if (offset < in_count[port][lane]) begin
            last_ctrl = entry_ctrl;
          end
        end
        if (rst_n && started_reg && !in_closing[port][lane]) begin
          if (in_count[port][lane] == '0) begin
            assert (in_open[port][lane] == (in_mode[port][lane] != MODE_IDLE));
          end else begin
            assert (in_open[port][lane] == !last_ctrl[`YNK_RF_TAIL]);
          end
        end
      end
    end
  end

  // Packet order across the link into the router
  logic [CLS_SLOTS-1:0] in_walk;
  logic [CTRL_W-1:0] in_walk_ctrl;
  always @(*) begin
    in_walk = CLS_SLOTS'(in_open[PORT_E]);
    for (int step = 0; step < RETRY_DEPTH; step = step + 1) begin
      in_walk_ctrl = in_queue_ctrl[step];
      if (in_live[step]) begin
        if (rst_n && started_reg) begin
          assert (in_walk_ctrl[`YNK_RF_HEAD] == !in_walk[in_walk_ctrl[`YNK_RF_CLS]]);
          assert (!in_walk_ctrl[`YNK_RF_ERR]);
        end
        in_walk[in_walk_ctrl[`YNK_RF_CLS]] = !in_walk_ctrl[`YNK_RF_TAIL];
      end
    end
    if (rst_n && started_reg) begin
      assert (in_walk[NUM_VC-1:0] == e_open_reg[NUM_VC-1:0]);
    end
  end

  // Flits in switch traversal
  logic [CTRL_W-1:0] st_ctrl[NP];
  always @(*) begin
    for (int port = 0; port < NP; port = port + 1) begin
      st_ctrl[port] = '0;
      for (int source = 0; source < NP; source = source + 1) begin
        if (st_sel[port][source]) begin
          st_ctrl[port] = st_synth[source] ? st_synth_ctrl[source] :
              slot_ctrl[source][st_vc[source]][st_slot[source]];
        end
      end
    end
  end

  // Port bounds, link ends and the east arrival
  always @(*) begin
    if (rst_n && started_reg) begin
      // Bound every term of the wrapping sums above
      for (int lane = 0; lane < NUM_VC; lane = lane + 1) begin
        assert (e_credit_reg[lane] <= COUNT_W'(VC_DEPTH));
        assert (held_reg[OUT_E][lane] <= COUNT_W'(VC_DEPTH));
        assert (held_reg[OUT_L][lane] <= COUNT_W'(VC_DEPTH));
        assert (in_unsent[lane] <= COUNT_W'(VC_DEPTH));
        assert (out_unsent[lane] <= COUNT_W'(VC_DEPTH));
        assert (in_returning[lane] <= COUNT_W'(VC_DEPTH));
        assert (out_returning[lane] <= COUNT_W'(VC_DEPTH));
      end

      // Keep absent links up and every link out of its sink
      assert (!u_router.g_link[0].u_tx.failed_reg && !u_router.g_link[0].u_rx.failed_reg);
      assert (!u_router.g_link[2].u_tx.failed_reg && !u_router.g_link[2].u_rx.failed_reg);
      assert (!u_router.g_link[3].u_tx.failed_reg && !u_router.g_link[3].u_rx.failed_reg);
      assert (!u_router.g_link[0].sink_reg && !u_router.g_link[1].sink_reg);
      assert (!u_router.g_link[2].sink_reg && !u_router.g_link[3].sink_reg);

      // Keep a retry entry for the flit in ST at E
      if (st_valid[PORT_E] && !st_sink[PORT_E]) begin
        assert (u_router.g_link[DIR_E].u_tx.free_reg != '0);
      end

      // Mark an east arrival when the receive register holds the expected flit
      assert (sa_valid[PORT_E] == u_router.g_link[DIR_E].u_rx.sa_in_order);
    end
  end

  // A head granted in the last cycle is in ST
  always @(*) begin
    if (rst_n && started_reg) begin
      for (int port = 0; port < NP; port = port + 1) begin
        if (u_grant.head_granted_reg[port]) begin
          assert (st_valid[port] && st_ctrl[port][`YNK_RF_HEAD]);
        end
      end
    end
  end

  // Packet order from each output to the flits delivered there
  // A snoop VC is also owned from its acquisition until the head copy is
  // granted, so only one direction holds for it.
  logic [CLS_SLOTS-1:0] out_walk[NUM_OUT];
  logic [CTRL_W-1:0] out_walk_ctrl;
  always @(*) begin
    out_walk[OUT_E] = out_open_reg[OUT_E];
    for (int step = 0; step < RETRY_DEPTH; step = step + 1) begin
      out_walk_ctrl = out_queue_ctrl[step];
      if (out_live[step]) begin
        if (rst_n && started_reg) begin
          assert (out_walk_ctrl[`YNK_RF_HEAD] == !out_walk[OUT_E][out_walk_ctrl[`YNK_RF_CLS]]);
          assert (!out_walk_ctrl[`YNK_RF_ERR] || (WITH_NI_RESET && out_walk_ctrl[`YNK_RF_TAIL]));
          if (out_walk_ctrl[`YNK_RF_HEAD]) begin
            assert (conn_set(cfg_route, out_walk_ctrl[`YNK_RF_CLS], DIR_E));
          end
        end
        out_walk[OUT_E][out_walk_ctrl[`YNK_RF_CLS]] = !out_walk_ctrl[`YNK_RF_TAIL];
      end
    end

    out_walk[OUT_L] = out_open_reg[OUT_L];
    if (m_l_valid) begin
      if (rst_n && started_reg) begin
        assert (m_l_flit[`YNK_RF_HEAD] == !out_walk[OUT_L][l_out_cls]);
        assert (!m_l_flit[`YNK_RF_ERR] || (WITH_NI_RESET && m_l_flit[`YNK_RF_TAIL]));
      end
      out_walk[OUT_L][l_out_cls] = !m_l_flit[`YNK_RF_TAIL];
    end

    for (int out = 0; out < NUM_OUT; out = out + 1) begin
      int port;
      port = (out == OUT_E) ? PORT_E : PORT_L;
      if (st_valid[port] && !(WITH_NI_RESET && st_sink[port])) begin
        if (rst_n && started_reg) begin
          assert (st_ctrl[port][`YNK_RF_HEAD] == !out_walk[out][st_cls[port]]);
          assert (!st_ctrl[port][`YNK_RF_ERR] || (WITH_NI_RESET && st_ctrl[port][`YNK_RF_TAIL]));
          if ((out == OUT_E) && st_ctrl[port][`YNK_RF_HEAD]) begin
            assert (conn_set(cfg_route, st_cls[port], DIR_E));
          end
        end
        out_walk[out][st_cls[port]] = !st_ctrl[port][`YNK_RF_TAIL];
      end
      if (rst_n && started_reg) begin
        for (int lane = 0; lane < NUM_VC; lane = lane + 1) begin
          if (WITH_NI_RESET && out_hold[port][lane]) begin
            assert (out_owned[port][lane] && !out_walk[out][lane]);
          end else if (lane != `YNK_CLS_C_SNP) begin
            assert (out_walk[out][lane] == out_owned[port][lane]);
          end else if (out_walk[out][lane]) begin
            assert (out_owned[port][lane]);
          end
        end
      end
    end
  end

  // Broadcast state of the snoop VC
  // A port that has the tail copy is free at once and can carry another
  // input's packet while this input still owes copies elsewhere.
  localparam int SNOOP = `YNK_CLS_C_SNP;
  wire [NP-1:0] snoop_set[NP];
  wire [NP-1:0] snoop_pend[NP];
  wire [NP-1:0] snoop_todo[NP];
  wire [NP-1:0] snoop_todo_valid;
  wire [PTR_W-1:0] snoop_rd[NP];
  wire [RC_W-1:0] snoop_tails[NP];
  generate
    for (port_index = 0; port_index < NP; port_index = port_index + 1) begin : g_snoop
      assign snoop_set[port_index] = u_router.g_in[port_index].u_input.set_reg;
      assign snoop_pend[port_index] = u_router.g_in[port_index].u_input.pend_reg;
      assign snoop_todo[port_index] = u_router.g_in[port_index].u_input.todo_reg;
      assign snoop_todo_valid[port_index] = u_router.g_in[port_index].u_input.todo_valid_reg;
      assign snoop_rd[port_index] = u_router.g_in[port_index].u_input.snoop_rd_reg;
      assign snoop_tails[port_index] = u_router.g_in[port_index].u_input.tails_reg;
    end
  endgenerate

  // Branches still owed by a snoop packet that is held whole
  // Only L can hold a set of two branches here. While branches are left, the
  // head stays first in the VC and the snoop read pointer walks the packet
  // for the group that is sending.
  always @(*) begin
    if (rst_n && started_reg) begin
      for (int port = 0; port < NP; port = port + 1) begin
        logic [CTRL_W-1:0] front;
        logic [CTRL_W-1:0] entry;
        int tails;
        int ahead;
        front = slot_ctrl[port][SNOOP][in_rd[port][SNOOP]];
        ahead = int'(PTR_W'(snoop_rd[port] - in_rd[port][SNOOP]));

        // Count the tails held in the VC
        tails = 0;
        for (int offset = 0; offset < VC_DEPTH; offset = offset + 1) begin
          entry = queue_ctrl[port][SNOOP][offset];
          if ((offset < in_count[port][SNOOP]) && entry[`YNK_RF_TAIL]) begin
            tails = tails + 1;
          end
        end
        assert (int'(snoop_tails[port]) == tails);

        if (!snoop_todo_valid[port]) begin
          assert (snoop_rd[port] == in_rd[port][SNOOP]);
        end else begin
          assert (port == PORT_L);
          assert (snoop_todo[port] != '0);
          assert ((snoop_todo[port] & ~(NP'(1) << PORT_E | NP'(1) << PORT_L)) == '0);
          assert (!in_closing[port][SNOOP] || (WITH_NI_RESET && l_wait_reg));
          assert (in_count[port][SNOOP] != '0);
          assert (tails != 0);
          assert (front[`YNK_RF_HEAD] && front[`YNK_RF_BCAST]);
          assert (ahead < in_count[port][SNOOP]);
          if (in_mode[port][SNOOP] == MODE_IDLE) begin
            assert (ahead == 0);
          end else begin
            assert (in_mode[port][SNOOP] == MODE_BCAST);
            assert ((snoop_set[port] & snoop_todo[port]) == '0);
          end

          // Check that the walk has not passed the tail
          for (int offset = 0; offset < VC_DEPTH; offset = offset + 1) begin
            entry = queue_ctrl[port][SNOOP][offset];
            if (offset < ahead) begin
              assert (!entry[`YNK_RF_TAIL]);
            end
          end
        end
      end
    end
  end

  // Order of the inputs for broadcast acquisition
  // The winner moves behind every other input, so the pairwise bits always
  // form one order of the five inputs and never a cycle.
  wire [NP*NP-1:0] acq_ahead = u_router.u_alloc.ahead;
  always @(*) begin
    if (rst_n && started_reg) begin
      for (int first = 0; first < NP; first = first + 1) begin
        for (int second = 0; second < NP; second = second + 1) begin
          for (int third = 0; third < NP; third = third + 1) begin
            if (acq_ahead[first*NP+second] && acq_ahead[second*NP+third]) begin
              assert (acq_ahead[first*NP+third]);
            end
          end
        end
      end
    end
  end

  always @(*) begin
    if (rst_n && started_reg) begin
      for (int port = 0; port < NP; port = port + 1) begin
        logic [CTRL_W-1:0] first;
        logic held;
        first = slot_ctrl[port][SNOOP][snoop_rd[port]];
        held = in_count[port][SNOOP] != '0;
        assert (in_mode[port][SNOOP] != MODE_UNI);
        if (in_mode[port][SNOOP] == MODE_BCAST) begin
          assert (snoop_set[port] != '0);
          assert ((snoop_set[port] & ~(NP'(1) << PORT_E | NP'(1) << PORT_L)) == '0);
          assert ((snoop_pend[port] & ~snoop_set[port]) == '0);
          if (port == PORT_E) begin
            assert (!snoop_set[port][PORT_E]);
          end
          if (snoop_set[port][PORT_E]) begin
            assert (conn_set(cfg_route, SNOOP, DIR_E));
          end
          // Keep the whole set pending, except for an error tail on its way
          if (!held && !in_closing[port][SNOOP]) begin
            assert (snoop_pend[port] == snoop_set[port]);
          end
          for (int out = 0; out < NUM_OUT; out = out + 1) begin
            int target;
            target = (out == OUT_E) ? PORT_E : PORT_L;
            if (snoop_pend[port][target]) begin
              assert (out_owned[target][SNOOP] && (out_owner[target][SNOOP] == port));
              if (!(WITH_NI_RESET && out_hold[target][SNOOP])) begin
                assert (out_walk[out][SNOOP] == !(held && first[`YNK_RF_HEAD]));
              end
            end else if (snoop_set[port][target]) begin
              assert (held || (WITH_NI_RESET && in_closing[port][SNOOP]));
              if (!held || first[`YNK_RF_TAIL]) begin
                assert (!(out_owned[target][SNOOP] && (out_owner[target][SNOOP] == port)));
              end else begin
                assert (out_walk[out][SNOOP] || (WITH_NI_RESET && out_hold[target][SNOOP]));
                assert (out_owned[target][SNOOP] && (out_owner[target][SNOOP] == port));
              end
            end
          end
        end
      end
      for (int out = 0; out < NUM_OUT; out = out + 1) begin
        int target;
        target = (out == OUT_E) ? PORT_E : PORT_L;
        if (out_owned[target][SNOOP]) begin
          assert ((out_owner[target][SNOOP] == PORT_E) || (out_owner[target][SNOOP] == PORT_L));
          for (int port = 0; port < NP; port = port + 1) begin
            if (out_owner[target][SNOOP] == port) begin
              assert ((in_mode[port][SNOOP] == MODE_BCAST) && snoop_set[port][target]);
            end
          end
        end
      end
    end
  end

  // Route exports with the tile a member through its NI reset
  // The router leaves L out of a snoop set that it computes while the NI is
  // in reset, so a stored set can lack L against these, and never more.
  localparam [NP-1:0] SET_KEPT = WITH_NI_RESET ? ~(NP'(1) << PORT_L) : '1;
  logic [RX_W-1:0] l_export;
  logic [RX_W-1:0] e_export;
  always @(*) begin
    l_export = u_router.g_in[PORT_L].u_input.u_route.own_export;
    e_export = u_router.g_in[PORT_E].u_input.u_route.own_export;
    l_export[`YNK_RX_MEMBER] = cfg_route[`YNK_RX_MEMBER];
    e_export[`YNK_RX_MEMBER] = cfg_route[`YNK_RX_MEMBER];
  end

  // Route of the tracked flits
  // Both tracked flits carry the route fields of the first, so one route
  // compute gives the ports that either can leave through.
  wire first_route_bcast;
  wire first_route_drop;
  wire [NP-1:0] first_route_set;
  ynk_formal_route #(
      .IN_PORT(PORT_L)
  ) u_first_route (
      .own_export(l_export),
      .nbr_export(nbr_export),
      .head_ctrl (first_ctrl_reg),
      .out_port  (),
      .drop      (first_route_drop),
      .bcast     (first_route_bcast),
      .bcast_set (first_route_set)
  );
  wire [NP-1:0] first_dest = first_route_bcast ? first_route_set :
      first_route_drop ? '0 : (NP'(1) << first_port);
  wire [CLS_W-1:0] first_cls = first_ctrl_reg[`YNK_RF_CLS];

  function automatic logic first_route(input logic [CTRL_W-1:0] ctrl);
    first_route = (ctrl[CTRL_W-1:SAME_LSB] == first_ctrl_reg[CTRL_W-1:SAME_LSB]) &&
        (ctrl[`YNK_RF_CLS] == first_cls);
  endfunction

  // Route of the packet that each L VC sends or drops
  logic [CTRL_W-1:0] packet_ctrl[NUM_VC];
  always @(*) begin
    for (int lane = 0; lane < NUM_VC; lane = lane + 1) begin
      logic [CTRL_W-1:0] first;
      first = slot_ctrl[PORT_L][lane][in_rd[PORT_L][lane]];
      packet_ctrl[lane] = ((in_count[PORT_L][lane] != '0) && (!first[`YNK_RF_HEAD] ||
          (in_mode[PORT_L][lane] == MODE_BCAST) ||
          ((lane == SNOOP) && snoop_todo_valid[PORT_L]))) ? first : l_route_reg[lane];
      packet_ctrl[lane][`YNK_RF_CLS] = CLS_W'(lane);
    end
  end

  wire [NUM_VC-1:0] packet_drop;
  wire [NUM_VC-1:0] packet_bcast;
  wire [NP-1:0] packet_set[NUM_VC];
  wire [`YNK_PORT_WIDTH-1:0] packet_port[NUM_VC];
  generate
    for (vc_index = 0; vc_index < NUM_VC; vc_index = vc_index + 1) begin : g_packet
      ynk_formal_route #(
          .IN_PORT(PORT_L)
      ) u_packet_route (
          .own_export(l_export),
          .nbr_export(nbr_export),
          .head_ctrl (packet_ctrl[vc_index]),
          .out_port  (packet_port[vc_index]),
          .drop      (packet_drop[vc_index]),
          .bcast     (packet_bcast[vc_index]),
          .bcast_set (packet_set[vc_index])
      );
    end
  endgenerate

  // Route fields along each packet at L
  always @(*) begin
    if (rst_n && started_reg) begin
      for (int lane = 0; lane < NUM_VC; lane = lane + 1) begin
        logic [CTRL_W-1:0] previous;
        logic [CTRL_W-1:0] current;
        previous = '0;
        for (int offset = 0; offset < VC_DEPTH; offset = offset + 1) begin
          current = queue_ctrl[PORT_L][lane][offset];
          if (offset < in_count[PORT_L][lane]) begin
            if ((offset > 0) && !current[`YNK_RF_HEAD]) begin
              assert (current[CTRL_W-1:SAME_LSB] == previous[CTRL_W-1:SAME_LSB]);
            end
            previous = current;
          end
        end
        if (l_open_reg[lane] && (in_count[PORT_L][lane] != '0)) begin
          assert (previous[CTRL_W-1:SAME_LSB] == l_route_reg[lane][CTRL_W-1:SAME_LSB]);
        end

        // Mode of the packet being popped
        if ((in_count[PORT_L][lane] != '0) || l_open_reg[lane]) begin
          if (in_mode[PORT_L][lane] == MODE_UNI) begin
            assert (!packet_drop[lane] && !packet_bcast[lane]);
            assert (packet_port[lane] == in_out[PORT_L][lane]);
          end
          if (in_mode[PORT_L][lane] == MODE_BCAST) begin
            assert (packet_bcast[lane] && ((snoop_set[PORT_L] & ~packet_set[lane]) == '0));

            // Split only a packet that is held whole
            // A set without L that its route gives was taken in a reset,
            // and the packet then keeps the NI waiting.
            if (snoop_tails[PORT_L] == '0) begin
              assert ((snoop_set[PORT_L] & SET_KEPT) == (packet_set[lane] & SET_KEPT));
              if ((packet_set[lane] & ~snoop_set[PORT_L]) != '0) begin
                assert (l_wait_reg);
              end
            end
          end
          if ((lane == SNOOP) && snoop_todo_valid[PORT_L]) begin
            assert (packet_bcast[lane] && ((snoop_todo[PORT_L] & ~packet_set[lane]) == '0));
          end
          if (in_mode[PORT_L][lane] == MODE_DROP) begin
            assert (packet_bcast[lane] ? ((packet_set[lane] & SET_KEPT) == '0) : packet_drop[lane]);
            if (packet_bcast[lane] && (packet_set[lane] != '0)) begin
              assert (l_wait_reg);
            end
          end
          if (first_sent_reg && first_route(packet_ctrl[lane])) begin
            if (in_mode[PORT_L][lane] == MODE_UNI) begin
              assert (first_dest == (NP'(1) << in_out[PORT_L][lane]));
            end
            if (in_mode[PORT_L][lane] == MODE_BCAST) begin
              assert ((snoop_set[PORT_L] & ~first_dest) == '0);
              if (snoop_tails[PORT_L] == '0) begin
                assert ((snoop_set[PORT_L] & SET_KEPT) == (first_dest & SET_KEPT));
                if ((first_dest & ~snoop_set[PORT_L]) != '0) begin
                  assert (l_wait_reg);
                end
              end
            end
            if ((lane == SNOOP) && snoop_todo_valid[PORT_L]) begin
              assert ((snoop_todo[PORT_L] & ~first_dest) == '0);
            end
            if (in_mode[PORT_L][lane] == MODE_DROP) begin
              assert ((first_dest & SET_KEPT) == '0);
              if (first_dest != '0) begin
                assert (l_wait_reg);
              end
            end
          end
        end
      end
    end
  end

  // Registered requests of every input
  // The input unit describes each VC head a cycle ahead, so the stored
  // description must match the head now in the buffer. A VC popped in the
  // last cycle is described by the flit that was behind its head.
  wire [NUM_VC-1:0] popped[NP];
  wire [NUM_VC-1:0] head_drop[NP];
  wire [NP-1:0] head_set[NP];
  wire [NUM_VC-1:0] stay_head[NP];
  wire [NUM_VC-1:0] stay_bcast[NP];
  wire [NUM_VC-1:0] stay_drop[NP];
  wire [NP-1:0] stay_ports[NP][NUM_VC];
  wire [NP-1:0] stay_set[NP];
  wire [NP-1:0] pop_ports[NP];
  wire [NP-1:0] pop_head;
  wire [NP-1:0] pop_bcast;
  wire [NP-1:0] pop_drop;
  generate
    for (port_index = 0; port_index < NP; port_index = port_index + 1) begin : g_request
      assign popped[port_index] = u_router.g_in[port_index].u_input.u_route.popped_reg;
      assign head_drop[port_index] = u_router.g_in[port_index].u_input.u_route.head_drop;
      assign head_set[port_index] = u_router.g_in[port_index].u_input.u_route.snoop_set;
      assign stay_head[port_index] = u_router.g_in[port_index].u_input.u_route.stay_head_reg;
      assign stay_bcast[port_index] = u_router.g_in[port_index].u_input.u_route.stay_bcast_reg;
      assign stay_drop[port_index] = u_router.g_in[port_index].u_input.u_route.stay_drop_reg;
      assign stay_set[port_index] = u_router.g_in[port_index].u_input.u_route.stay_set_reg;
      assign pop_ports[port_index] = u_router.g_in[port_index].u_input.u_route.pop_ports_reg;
      assign pop_head[port_index] = u_router.g_in[port_index].u_input.u_route.pop_head_reg;
      assign pop_bcast[port_index] = u_router.g_in[port_index].u_input.u_route.pop_bcast_reg;
      assign pop_drop[port_index] = u_router.g_in[port_index].u_input.u_route.pop_drop_reg;
      for (vc_index = 0; vc_index < NUM_VC; vc_index = vc_index + 1) begin : g_vc
        assign stay_ports[port_index][vc_index] =
            u_router.g_in[port_index].u_input.u_route.stay_ports_reg[vc_index];
      end
    end
  endgenerate

  // Snoop set of each snoop VC head from the route reference
  wire [NP-1:0] ref_set[NP];
  assign ref_set[0] = head_set[0];
  assign ref_set[2] = head_set[2];
  assign ref_set[3] = head_set[3];

  ynk_formal_route #(
      .IN_PORT(PORT_L)
  ) u_l_snoop_route (
      .own_export(l_export),
      .nbr_export(nbr_export),
      .head_ctrl (u_router.g_in[PORT_L].u_input.u_route.head_ctrls[SNOOP*CTRL_W+:CTRL_W]),
      .out_port  (),
      .drop      (),
      .bcast     (),
      .bcast_set (ref_set[PORT_L])
  );

  ynk_formal_route #(
      .IN_PORT(PORT_E)
  ) u_e_snoop_route (
      .own_export(e_export),
      .nbr_export(nbr_export),
      .head_ctrl (u_router.g_in[PORT_E].u_input.u_route.head_ctrls[SNOOP*CTRL_W+:CTRL_W]),
      .out_port  (),
      .drop      (),
      .bcast     (),
      .bcast_set (ref_set[PORT_E])
  );

  always @(*) begin
    if (rst_n && started_reg) begin
      for (int port = 0; port < NP; port = port + 1) begin
        // Keep the registered pick and pop at one VC at most
        assert ((in_pick[port] & (in_pick[port] - 1'b1)) == '0);
        assert ((popped[port] & (popped[port] - 1'b1)) == '0);

        for (int lane = 0; lane < NUM_VC; lane = lane + 1) begin
          logic [CTRL_W-1:0] first;
          first = slot_ctrl[port][lane][(lane == SNOOP) ? snoop_rd[port] : in_rd[port][lane]];

          // Skip the snoop VC while branches are owed
          // A step of the snoop read pointer is not a pop, so the stored
          // description can be a flit behind. It is not read until the last
          // group takes the head.
          if ((in_count[port][lane] != '0) && !((lane == SNOOP) && snoop_todo_valid[port])) begin
            if (popped[port][lane]) begin
              assert (pop_ports[port] == (NP'(1) << first[`YNK_RF_LA_PORT]));
              assert (pop_head[port] == first[`YNK_RF_HEAD]);
              assert (pop_bcast[port] == (first[`YNK_RF_BCAST] && (lane == SNOOP)));
              assert (pop_drop[port] == head_drop[port][lane]);
            end else begin
              assert (stay_ports[port][lane] == (NP'(1) << first[`YNK_RF_LA_PORT]));
              assert (stay_head[port][lane] == first[`YNK_RF_HEAD]);
              assert (stay_bcast[port][lane] == (first[`YNK_RF_BCAST] && (lane == SNOOP)));
              assert (stay_drop[port][lane] == head_drop[port][lane]);
              if (lane == SNOOP) begin
                assert ((stay_set[port] & ~ref_set[port]) == '0);
                assert ((ref_set[port] & ~stay_set[port] & SET_KEPT) == '0);
                if (!l_reset_d1_reg) begin
                  assert (stay_set[port] == ref_set[port]);
                end
              end
            end
          end
        end
      end
    end
  end

  // Registered bundle of the flit in SA at the east input
  // The bundle and the drop are registered from LT, and the receive register
  // loads the same link word in every cycle. Only the receive register is
  // left unreset, so the drop and the set hold from the second cycle.
  wire [CTRL_W-1:0] east_sa_ctrl = u_router.g_link[DIR_E].u_rx.sa_flit[CTRL_W-1:0];
  wire east_sa_drop;
  wire [NP-1:0] east_sa_set;
  ynk_formal_route #(
      .IN_PORT(PORT_E)
  ) u_east_sa_route (
      .own_export(e_export),
      .nbr_export(nbr_export),
      .head_ctrl (east_sa_ctrl),
      .out_port  (),
      .drop      (east_sa_drop),
      .bcast     (),
      .bcast_set (east_sa_set)
  );

  wire [`YNK_NQ_W-1:0] east_sa_req = request_of(east_sa_ctrl);

  always @(*) begin
    if (rst_n && started_reg) begin
      assert (u_router.g_in[PORT_E].u_input.u_route.g_lt_bundle.arr_req_reg ==
          (sa_valid[PORT_E] ? east_sa_req : '0));
      if (!after_reset_reg) begin
        assert (u_router.g_in[PORT_E].u_input.u_route.g_lt_bundle.arr_drop_reg == east_sa_drop);
        assert ((u_router.g_in[PORT_E].u_input.u_route.g_lt_bundle.arr_set_reg & ~east_sa_set) == '0);
        assert ((east_sa_set & ~u_router.g_in[PORT_E].u_input.u_route.g_lt_bundle.arr_set_reg &
                 SET_KEPT) == '0);
        if (!l_reset_d1_reg) begin
          assert (u_router.g_in[PORT_E].u_input.u_route.g_lt_bundle.arr_set_reg == east_sa_set);
        end
      end
    end
  end

  // Where each tracked flit can be
  // A copy is ranked by its distance from each output, so that the order
  // check compares ranks: delivered, L output register or east retry
  // buffer, ST, then the L input VC.
  localparam int POS_W = 4;
  localparam [POS_W-1:0] POS_NONE = '1;
  logic [POS_W-1:0] tag_pos[2][NUM_OUT];
  always @(*) begin
    for (int index = 0; index < 2; index = index + 1) begin
      logic [FLIT_WIDTH-1:0] tag;
      logic sent;
      logic [NUM_OUT-1:0] seen;
      int held;
      tag = (index == 0) ? TAG_FIRST : TAG_SECOND;
      sent = (index == 0) ? first_sent_reg : second_sent_reg;
      seen = (index == 0) ? first_seen_reg : second_seen_reg;

      // Count live copies in the VC buffers
      held = 0;
      for (int port = 0; port < NP; port = port + 1) begin
        for (int lane = 0; lane < NUM_VC; lane = lane + 1) begin
          for (int offset = 0; offset < VC_DEPTH; offset = offset + 1) begin
            if ((offset < in_count[port][lane]) &&
                (queue_tag[port][lane][offset] == tag)) begin
              held = held + 1;
              if (rst_n && started_reg) begin
                assert ((port == PORT_L) && (lane == first_cls));
                assert (queue_ctrl[port][lane][offset][CTRL_W-1:SAME_LSB] ==
                    first_ctrl_reg[CTRL_W-1:SAME_LSB]);
                if (index == 0) begin
                  assert (queue_ctrl[port][lane][offset] == first_ctrl_reg);
                end
              end
            end
          end
        end
      end
      if (rst_n && started_reg) begin
        assert (held <= 1);
        if (!sent) begin
          assert (held == 0);
        end
      end

      for (int out = 0; out < NUM_OUT; out = out + 1) begin
        int port;
        int copies;
        logic [POS_W-1:0] pos;
        port = (out == OUT_E) ? PORT_E : PORT_L;
        copies = 0;
        pos = POS_NONE;
        if (seen[out]) begin
          copies = copies + 1;
          pos = 0;
        end

        // Delivery path
        if (out == OUT_L) begin
          if (m_l_valid && (m_l_flit[CTRL_W+:FLIT_WIDTH] == tag)) begin
            copies = copies + 1;
            if (pos == POS_NONE) pos = 1;
          end
        end else begin
          for (int step = RETRY_DEPTH - 1; step >= 0; step = step - 1) begin
            if (out_live[step] && (out_queue_tag[step] == tag)) begin
              copies = copies + 1;
              if ((pos == POS_NONE) || (pos > POS_W'(1 + step))) pos = POS_W'(1 + step);
            end
          end
        end
        if (st_valid[port] && st_sel[port][PORT_L] && !st_synth[PORT_L] &&
            (slot_tag[PORT_L][st_vc[PORT_L]][st_slot[PORT_L]] == tag)) begin
          copies = copies + 1;
          if (pos == POS_NONE) pos = POS_W'(1 + RETRY_DEPTH);
        end
        if (rst_n && started_reg && (copies != 0)) begin
          assert (sent && first_dest[port]);
        end

        // Copies still owed by the L input
        // The snoop packet that has started owes its flits to every branch
        // still to do, and to the sending group from its walk on. Branches
        // served by an earlier group are owed nothing of it.
        for (int lane = 0; lane < NUM_VC; lane = lane + 1) begin
          logic kept;
          logic owed;
          int walk;
          kept = (lane == SNOOP) &&
              (snoop_todo_valid[PORT_L] || (in_mode[PORT_L][lane] == MODE_BCAST));
          walk = int'(PTR_W'(snoop_rd[PORT_L] - in_rd[PORT_L][SNOOP]));
          for (int offset = 0; offset < VC_DEPTH; offset = offset + 1) begin
            if (kept) begin
              owed = (snoop_todo_valid[PORT_L] && snoop_todo[PORT_L][port]) ||
                  ((in_mode[PORT_L][lane] == MODE_BCAST) && snoop_set[PORT_L][port] &&
                   ((offset > walk) || ((offset == walk) && snoop_pend[PORT_L][port])));
            end else begin
              owed = first_dest[port];
            end
            if ((offset < in_count[PORT_L][lane]) &&
                (queue_tag[PORT_L][lane][offset] == tag) && owed) begin
              copies = copies + 1;
              if (pos == POS_NONE) pos = POS_W'(2 + RETRY_DEPTH + offset);
            end

            // Leave the kept packet after its tail
            if ((offset < in_count[PORT_L][lane]) &&
                queue_ctrl[PORT_L][lane][offset][`YNK_RF_TAIL]) begin
              kept = 1'b0;
            end
          end
        end
        // A copy on its way to L can be sunk by an NI reset
        if (rst_n && started_reg) begin
          if (WITH_NI_RESET && (out == OUT_L) && first_reset_reg) begin
            assert (copies <= ((sent && first_dest[port]) ? 1 : 0));
          end else begin
            assert (copies == ((sent && first_dest[port]) ? 1 : 0));
          end
        end
        tag_pos[index][out] = pos;
      end
    end

    // Keep the second behind the first at every output
    // Both delivered copies rank 0, and the delivery of the second is
    // checked at the port, so only a second copy on its way is compared.
    if (rst_n && started_reg) begin
      for (int out = 0; out < NUM_OUT; out = out + 1) begin
        if ((tag_pos[1][out] != POS_NONE) && (tag_pos[1][out] != '0) &&
            !(WITH_NI_RESET && (out == OUT_L) && first_reset_reg)) begin
          assert (tag_pos[0][out] < tag_pos[1][out]);
        end
      end
      assert (first_sent_reg || !second_sent_reg);
`ifndef NI_RESET
      assert (!first_reset_reg);
`endif
    end
  end

`ifdef NI_RESET
  // Tile NI reset at the L port
  // A cut packet keeps its output VC in the sink until its error tail, and
  // the NI sends nothing until its input has drained, so every flit that
  // the L input holds while the NI waits was sent before the reset.
  always @(*) begin
    if (rst_n && started_reg) begin
      if (l_reset_d1_reg) begin
        assert (l_wait_reg && !m_l_valid);
      end
      if (first_reset_reg) begin
        assert (first_sent_reg);
      end
      if (l_wait_reg && first_sent_reg) begin
        assert (first_reset_reg);
      end
      for (int port = 0; port < NP; port = port + 1) begin
        for (int lane = 0; lane < NUM_VC; lane = lane + 1) begin
          if (out_hold[port][lane]) begin
            assert (out_owned[port][lane]);
            if (out_owner[port][lane] == PORT_L) begin
              assert (l_wait_reg);
            end
          end
        end
      end
      if (st_valid[PORT_L] && st_sink[PORT_L] && st_sel[PORT_L][PORT_L]) begin
        assert (l_wait_reg);
      end

      // Keep the head of each open packet at L for its error tail
      for (int lane = 0; lane < NUM_VC; lane = lane + 1) begin
        if (in_open[PORT_L][lane]) begin
          assert (u_router.g_in[PORT_L].u_input.u_buffer.pkt_ctrl_reg[lane][`YNK_RF_CLS] == lane);
        end
      end
    end
  end
`endif

  // Snoop flits carry the broadcast bit
  always @(*) begin
    if (rst_n && started_reg) begin
      for (int port = 0; port < NP; port = port + 1) begin
        for (int offset = 0; offset < VC_DEPTH; offset = offset + 1) begin
          if (offset < in_count[port][SNOOP]) begin
            assert (queue_ctrl[port][SNOOP][offset][`YNK_RF_BCAST]);
          end
        end
      end
      for (int step = 0; step < RETRY_DEPTH; step = step + 1) begin
        if (in_live[step] && (in_queue_ctrl[step][`YNK_RF_CLS] == SNOOP)) begin
          assert (in_queue_ctrl[step][`YNK_RF_BCAST]);
        end
      end
      if (sa_valid[PORT_E] && (east_sa_ctrl[`YNK_RF_CLS] == SNOOP)) begin
        assert (east_sa_ctrl[`YNK_RF_BCAST]);
      end
      if (l_open_reg[SNOOP]) begin
        assert (l_route_reg[SNOOP][`YNK_RF_BCAST]);
      end
      if (e_open_reg[SNOOP]) begin
        assert (e_route_reg[SNOOP][`YNK_RF_BCAST]);
      end
    end
  end

  // Flits from the east carry no tag
  always @(*) begin
    if (rst_n && started_reg) begin
      for (int lane = 0; lane < NUM_VC; lane = lane + 1) begin
        for (int offset = 0; offset < VC_DEPTH; offset = offset + 1) begin
          if (offset < in_count[PORT_E][lane]) begin
            assert (queue_tag[PORT_E][lane][offset] == TAG_NONE);
          end
        end
      end
      if (!st_synth[PORT_E]) begin
        for (int port = 0; port < NP; port = port + 1) begin
          if (st_valid[port] && st_sel[port][PORT_E]) begin
            assert (slot_tag[PORT_E][st_vc[PORT_E]][st_slot[PORT_E]] == TAG_NONE);
          end
        end
      end
      for (int step = 0; step < RETRY_DEPTH; step = step + 1) begin
        if (in_live[step]) begin
          assert (in_queue_tag[step] == TAG_NONE);
        end
      end
    end
  end
`endif

`ifdef SPLIT_COVER
  // Reach a snoop packet at L that keeps branches for a later group
  always @(*) begin
    if (rst_n && started_reg) begin
      cover (u_router.g_in[PORT_L].u_input.todo_valid_reg);
    end
  end
`endif

endmodule
