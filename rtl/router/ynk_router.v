// Mesh router
`include "ynk_defs.vh"

module ynk_router #(
    parameter FLIT_WIDTH  = `YNK_FLIT_WIDTH,
    parameter VC_DEPTH    = `YNK_VC_DEPTH,
    parameter RETRY_DEPTH = `YNK_RETRY_DEPTH,
    parameter HAS_M       = 0
) (
    input wire clk,
    input wire rst_n,

    // Configuration
    input  wire [                 `YNK_COORD_W-1:0] coord_x,
    input  wire [                 `YNK_COORD_W-1:0] coord_y,
    input  wire [                    `YNK_RX_W-1:0] cfg_route,
    input  wire [                    `YNK_LC_W-1:0] cfg_link,
    input  wire                                     cfg_drain_exclude,
    input  wire [                  `YNK_NUM_VC-1:0] cfg_drain_prio,
    output wire [                    `YNK_RX_W-1:0] rt_export,
    input  wire [`YNK_NUM_MESH_PORTS*`YNK_RX_W-1:0] nbr_export,
    input  wire [          `YNK_NUM_MESH_PORTS-1:0] link_present,

    // Mesh links
    output wire [`YNK_NUM_MESH_PORTS*`YNK_LF_W(FLIT_WIDTH)-1:0] m_link_flit,
    input  wire [            `YNK_NUM_MESH_PORTS*`YNK_SB_W-1:0] s_link_sb,
    input  wire [`YNK_NUM_MESH_PORTS*`YNK_LF_W(FLIT_WIDTH)-1:0] s_link_flit,
    output wire [            `YNK_NUM_MESH_PORTS*`YNK_SB_W-1:0] m_link_sb,

    // Tile NI port
    input  wire                             s_l_valid,
    input  wire [`YNK_RF_W(FLIT_WIDTH)-1:0] s_l_flit,
    input  wire [            `YNK_NQ_W-1:0] s_l_req,
    output wire [          `YNK_NUM_VC-1:0] m_l_credit,
    output wire                             m_l_valid,
    output wire [`YNK_RF_W(FLIT_WIDTH)-1:0] m_l_flit,
    input  wire [          `YNK_NUM_VC-1:0] s_l_credit,
    input  wire                             l_ni_reset,
    output wire                             l_ni_rx_empty,
    output wire [         `YNK_STAMP_W-1:0] net_tick,

    // Target NI port
    /* verilator lint_off UNUSEDSIGNAL */  // inputs are left open when HAS_M is 0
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

    // Drain, events and faults
    output wire [        `YNK_NUM_VC-1:0] idle,
    output wire                           evt_valid,
    input  wire                           evt_ready,
    output wire [    `YNK_EVT_CODE_W-1:0] evt_code,
    output wire [    `YNK_EVT_DATA_W-1:0] evt_data,
    output wire                           evt_lost,
    output wire [`YNK_NUM_MESH_PORTS-1:0] link_failed
);

  localparam NUM_VC = `YNK_NUM_VC;
  localparam NUM_MESH = `YNK_NUM_MESH_PORTS;
  localparam NP = (HAS_M != 0) ? 6 : 5;
  localparam RF_W = `YNK_RF_W(FLIT_WIDTH);
  localparam LF_W = `YNK_LF_W(FLIT_WIDTH);
  localparam SB_W = `YNK_SB_W;
  localparam RX_W = `YNK_RX_W;
  localparam CLS_W = `YNK_CLS_WIDTH;
  localparam CTRL_W = `YNK_RF_CTRL_W;
  localparam NQ_W = `YNK_NQ_W;
  localparam CW = `YNK_SB_CREDIT_CW;
  localparam SEQ_W = `YNK_SEQ_W;
  localparam HB_HALF_W = $clog2(`YNK_HB_PERIOD / 2);
  localparam NUM_SRC = 2 * NP + 2 * NUM_MESH;
  localparam EVT_W = `YNK_EVT_CODE_W + `YNK_EVT_DATA_W;
  localparam LOST_W = 8;

  // Toggle the router heartbeat
  reg [HB_HALF_W-1:0] hb_count_reg;
  reg hb_reg;
  always @(posedge clk) begin
    if (!rst_n) begin
      hb_count_reg <= {HB_HALF_W{1'b0}};
      hb_reg <= 1'b0;
    end else begin
      hb_count_reg <= hb_count_reg + 1'b1;
      if (hb_count_reg == {HB_HALF_W{1'b1}}) begin
        hb_reg <= !hb_reg;
      end
    end
  end

  // Count network time for the age of M_REQ heads
  // Every router counts from the same rst_n edge, and the tile NI stamps its
  // heads with the tick of its own router, so stamps and ticks agree across
  // the mesh without a shared wire.
  reg [`YNK_NET_TIME_W-1:0] net_time_reg;
  always @(posedge clk) begin
    if (!rst_n) begin
      net_time_reg <= {`YNK_NET_TIME_W{1'b0}};
    end else begin
      net_time_reg <= net_time_reg + 1'b1;
    end
  end
  assign net_tick = net_time_reg[`YNK_NET_TIME_W-1:`YNK_TICK_SHIFT];

  // Mask the C bits of failed or absent links
  wire [NUM_MESH-1:0] link_up = link_present & ~link_failed;
  wire [RX_W-1:0] own_export;

  ynk_own_export u_own_export (
      .cfg_route    (cfg_route),
      .link_up      (link_up),
      .tile_ni_reset(l_ni_reset),
      .own_export   (own_export)
  );

  assign rt_export = own_export;

  // Per-port buses
  wire [NP-1:0] in_lt_valid;
  wire [NP*CTRL_W-1:0] in_lt_ctrl;
  wire [NP-1:0] in_valid;
  wire [NP*RF_W-1:0] in_flit;
  wire [NP*NQ_W-1:0] in_req;
  wire [NP-1:0] in_accept;
  wire [NP-1:0] in_close;

  wire [NP*NUM_VC-1:0] out_credit_ok;
  wire [NP*NUM_VC-1:0] out_pkt_ok;
  wire [NP*NUM_VC-1:0] out_vc_free;
  wire [NP-1:0] out_tx_ok;
  wire [NP*NUM_VC*CW-1:0] out_credit_ret;
  wire [NP*SEQ_W-1:0] out_tx_free;
  wire [NP-1:0] out_sink;
  wire [NP-1:0] out_reload;

  wire [NP*NP-1:0] req_out;
  wire [NP*CLS_W-1:0] req_cls;
  wire [NP-1:0] req_spec;
  wire [NP*`YNK_AGE_W-1:0] req_age;
  wire [NP*`YNK_AGE_W-1:0] req_crsp_age;
  wire [NP*`YNK_SNOOP_AGE_W-1:0] req_snoop_age;
  wire [NP-1:0] req_acq;
  wire [NP*NP-1:0] acq_set;
  wire [NP-1:0] req_head;
  wire [NP-1:0] req_tail;
  wire [NP-1:0] cancel;
  wire [NP*NUM_VC-1:0] vc_busy;
  wire [NP*NUM_VC-1:0] vc_aged;
  wire [NP*NUM_VC-1:0] vc_starve;
  wire [NP*NP-1:0] out_gnt;
  wire [NP*NP-1:0] in_gnt;
  wire [NP-1:0] acq_win;

  wire [NP*RF_W-1:0] st_flit;
  wire [NP*RF_W-1:0] xbar_flit;
  wire [NP-1:0] st_valid;
  wire [NP*NP-1:0] st_sel;
  wire [NP-1:0] st_sink;
  wire [NP-1:0] st_sink_unit;

  wire [NP-1:0] credit_valid;
  wire [NP*CLS_W-1:0] credit_vc;
  wire [NP-1:0] rx_empty;
  wire [NP*NUM_VC-1:0] in_cls_busy;
  wire [NP*NUM_VC-1:0] out_cls_busy;

  wire [NUM_SRC-1:0] src_valid;
  wire [NUM_SRC*EVT_W-1:0] src_event;

  wire [NUM_MESH-1:0] tx_failed;
  wire [NUM_MESH-1:0] rx_failed;
  wire [NUM_MESH-1:0] nbr_dead;
  wire [NUM_MESH*NUM_VC-1:0] tx_idle;
  wire [NUM_MESH*NUM_VC-1:0] rx_idle;

  assign link_failed = tx_failed | rx_failed;

  // Attach a link transmitter and receiver per mesh port
  genvar dir;
  generate
    for (dir = 0; dir < NUM_MESH; dir = dir + 1) begin : g_link
      wire lt_valid;
      /* verilator lint_off UNUSEDSIGNAL */  // only the route fields are read in LT
      wire [RF_W-1:0] lt_flit;
      /* verilator lint_on UNUSEDSIGNAL */
      reg sa_valid_reg;

      ynk_link_rx #(
          .FLIT_WIDTH(FLIT_WIDTH)
      ) u_rx (
          .clk         (clk),
          .rst_n       (rst_n),
          .link_present(link_present[dir]),
          .cfg_link    (cfg_link),
          .fail_in     (tx_failed[dir]),
          .hbeat       (hb_reg),
          .s_link      (s_link_flit[dir*LF_W+:LF_W]),
          .m_sb        (m_link_sb[dir*SB_W+:SB_W]),
          .lt_valid    (lt_valid),
          .lt_flit     (lt_flit),
          .sa_flit     (in_flit[dir*RF_W+:RF_W]),
          .sa_accept   (in_accept[dir]),
          .credit_valid(credit_valid[dir]),
          .credit_vc   (credit_vc[dir*CLS_W+:CLS_W]),
          .idle        (rx_idle[dir*NUM_VC+:NUM_VC]),
          .link_failed (rx_failed[dir])
      );

      // Mark a flit in the receive register before its CRC check
      always @(posedge clk) begin
        if (!rst_n) begin
          sa_valid_reg <= 1'b0;
        end else begin
          sa_valid_reg <= lt_valid;
        end
      end

      assign in_lt_valid[dir] = lt_valid;
      assign in_lt_ctrl[dir*CTRL_W+:CTRL_W] = lt_flit[CTRL_W-1:0];
      assign in_req[dir*NQ_W+:NQ_W] = {NQ_W{1'b0}};
      assign in_valid[dir] = sa_valid_reg;
      assign in_close[dir] = link_failed[dir];

      ynk_link_tx #(
          .FLIT_WIDTH (FLIT_WIDTH),
          .RETRY_DEPTH(RETRY_DEPTH)
      ) u_tx (
          .clk         (clk),
          .rst_n       (rst_n),
          .link_present(link_present[dir]),
          .cfg_link    (cfg_link),
          .fail_in     (rx_failed[dir]),
          .s_valid     (st_valid[dir] && !st_sink[dir]),
          .s_flit      (xbar_flit[dir*RF_W+:RF_W]),
          .tx_free     (out_tx_free[dir*SEQ_W+:SEQ_W]),
          .m_link      (m_link_flit[dir*LF_W+:LF_W]),
          .s_sb        (s_link_sb[dir*SB_W+:SB_W]),
          .credit_ret  (out_credit_ret[dir*NUM_VC*CW+:NUM_VC*CW]),
          .idle        (tx_idle[dir*NUM_VC+:NUM_VC]),
          .link_failed (tx_failed[dir]),
          .nbr_dead    (nbr_dead[dir])
      );

      // Sink from the cycle after the failure, off the allocation path
      reg sink_reg;
      always @(posedge clk) begin
        if (!rst_n) begin
          sink_reg <= 1'b0;
        end else begin
          sink_reg <= link_failed[dir];
        end
      end

      assign out_sink[dir]   = sink_reg;
      assign out_reload[dir] = 1'b0;
    end
  endgenerate

  // NI ports, the tile NI at position 0 and the target NI at 1
  localparam NUM_NI = NP - NUM_MESH;

  /* verilator lint_off UNUSEDSIGNAL */  // the target NI inputs are open when HAS_M is 0
  wire [1:0] ni_valid = {s_mp_valid, s_l_valid};
  wire [2*RF_W-1:0] ni_flit = {s_mp_flit, s_l_flit};
  wire [2*NQ_W-1:0] ni_req = {s_mp_req, s_l_req};
  wire [2*NUM_VC-1:0] ni_credit = {s_mp_credit, s_l_credit};
  wire [1:0] ni_reset = {mp_ni_reset, l_ni_reset};
  wire [1:0] ni_sink = {mp_ni_reset, l_ni_reset || cfg_drain_exclude};
  /* verilator lint_on UNUSEDSIGNAL */

  wire [1:0] ni_out_valid;
  wire [2*RF_W-1:0] ni_out_flit;
  wire [2*NUM_VC-1:0] ni_out_credit;
  wire [1:0] ni_rx_empty;

  genvar ni;
  genvar lane;
  generate
    for (ni = 0; ni < NUM_NI; ni = ni + 1) begin : g_ni
      localparam PORT = NUM_MESH + ni;

      // Take flits and credits from the NI, which has no link stage
      assign in_lt_valid[PORT] = 1'b0;
      assign in_lt_ctrl[PORT*CTRL_W+:CTRL_W] = {CTRL_W{1'b0}};
      assign in_valid[PORT] = ni_valid[ni] && !ni_reset[ni];
      assign in_flit[PORT*RF_W+:RF_W] = ni_flit[ni*RF_W+:RF_W];
      assign in_req[PORT*NQ_W+:NQ_W] = ni_req[ni*NQ_W+:NQ_W];
      assign in_accept[PORT] = 1'b1;
      assign in_close[PORT] = ni_reset[ni];

      wire [NUM_VC*CW-1:0] credit_ret;
      for (lane = 0; lane < NUM_VC; lane = lane + 1) begin : g_credit
        assign credit_ret[lane*CW+:CW] = {
          {(CW - 1) {1'b0}}, ni_credit[ni*NUM_VC+lane] && !ni_reset[ni]
        };
      end
      assign out_credit_ret[PORT*NUM_VC*CW+:NUM_VC*CW] = credit_ret;
      assign out_tx_free[PORT*SEQ_W+:SEQ_W] = {SEQ_W{1'b1}};
      assign out_sink[PORT] = ni_sink[ni];
      assign out_reload[PORT] = ni_reset[ni];

      // Register flits and credits toward the NI
      reg valid_reg;
      reg [RF_W-1:0] flit_reg;
      reg [NUM_VC-1:0] credit_reg;
      always @(posedge clk) begin
        if (!rst_n) begin
          valid_reg  <= 1'b0;
          credit_reg <= {NUM_VC{1'b0}};
        end else begin
          valid_reg <= st_valid[PORT] && !st_sink[PORT] && !ni_reset[ni];
          credit_reg <= credit_valid[PORT] ?
              ({{(NUM_VC - 1) {1'b0}}, 1'b1} << credit_vc[PORT*CLS_W+:CLS_W]) : {NUM_VC{1'b0}};
        end
      end

      always @(posedge clk) begin
        flit_reg <= xbar_flit[PORT*RF_W+:RF_W];
      end

      assign ni_out_valid[ni] = valid_reg;
      assign ni_out_flit[ni*RF_W+:RF_W] = flit_reg;
      assign ni_out_credit[ni*NUM_VC+:NUM_VC] = credit_reg;
      assign ni_rx_empty[ni] = rx_empty[PORT];
    end

    if (HAS_M == 0) begin : g_no_m
      assign ni_out_valid[1] = 1'b0;
      assign ni_out_flit[RF_W+:RF_W] = {RF_W{1'b0}};
      assign ni_out_credit[NUM_VC+:NUM_VC] = {NUM_VC{1'b0}};
      assign ni_rx_empty[1] = 1'b1;
    end
  endgenerate

  assign m_l_valid = ni_out_valid[0];
  assign m_l_flit = ni_out_flit[0+:RF_W];
  assign m_l_credit = ni_out_credit[0+:NUM_VC];
  assign l_ni_rx_empty = ni_rx_empty[0];
  assign m_mp_valid = ni_out_valid[1];
  assign m_mp_flit = ni_out_flit[RF_W+:RF_W];
  assign m_mp_credit = ni_out_credit[NUM_VC+:NUM_VC];
  assign mp_ni_rx_empty = ni_rx_empty[1];

  // Input units
  genvar port;
  generate
    for (port = 0; port < NP; port = port + 1) begin : g_in
      // Tie the port identity as a pin, so one macro serves every mesh input
      localparam [`YNK_PORT_WIDTH-1:0] PORT_CODE = port;
      ynk_input_unit #(
          .FLIT_WIDTH(FLIT_WIDTH),
          .VC_DEPTH  (VC_DEPTH),
          .NUM_PORTS (NP),
          .HAS_M     (HAS_M),
          .LT_PICK   ((port < NUM_MESH) ? 1 : 0)
      ) u_input (
          .clk           (clk),
          .rst_n         (rst_n),
          .in_port       (PORT_CODE),
          .coord_x       (coord_x),
          .coord_y       (coord_y),
          .cfg_route     (cfg_route),
          .nbr_export    (nbr_export),
          .cfg_drain_prio(cfg_drain_prio),
          .link_present  (link_present),
          .link_failed   (link_failed),
          .tile_ni_reset (l_ni_reset),
          .net_tick      (net_tick),
          .lt_valid      (in_lt_valid[port]),
          .lt_ctrl       (in_lt_ctrl[port*CTRL_W+:CTRL_W]),
          .s_valid       (in_valid[port]),
          .s_flit        (in_flit[port*RF_W+:RF_W]),
          .s_req         (in_req[port*NQ_W+:NQ_W]),
          .s_accept      (in_accept[port]),
          .close         (in_close[port]),
          .vc_aged       (vc_aged[port*NUM_VC+:NUM_VC]),
          .vc_starve     (vc_starve[port*NUM_VC+:NUM_VC]),
          .out_credit_ok (out_credit_ok),
          .out_pkt_ok    (out_pkt_ok),
          .out_vc_free   (out_vc_free),
          .out_tx_ok     (out_tx_ok),
          .req_out       (req_out[port*NP+:NP]),
          .req_cls       (req_cls[port*CLS_W+:CLS_W]),
          .req_spec      (req_spec[port]),
          .req_age       (req_age[port*`YNK_AGE_W+:`YNK_AGE_W]),
          .req_crsp_age  (req_crsp_age[port*`YNK_AGE_W+:`YNK_AGE_W]),
          .req_snoop_age (req_snoop_age[port*`YNK_SNOOP_AGE_W+:`YNK_SNOOP_AGE_W]),
          .req_acq       (req_acq[port]),
          .acq_set       (acq_set[port*NP+:NP]),
          .req_head      (req_head[port]),
          .req_tail      (req_tail[port]),
          .cancel        (cancel[port]),
          .vc_busy       (vc_busy[port*NUM_VC+:NUM_VC]),
          .gnt_out       (in_gnt[port*NP+:NP]),
          .acq_win       (acq_win[port]),
          .st_flit       (st_flit[port*RF_W+:RF_W]),
          .credit_valid  (credit_valid[port]),
          .credit_vc     (credit_vc[port*CLS_W+:CLS_W]),
          .rx_empty      (rx_empty[port]),
          .cls_busy      (in_cls_busy[port*NUM_VC+:NUM_VC]),
          .evt_valid     (src_valid[port]),
          .evt_code      (src_event[port*EVT_W+`YNK_EVT_DATA_W+:`YNK_EVT_CODE_W]),
          .evt_data      (src_event[port*EVT_W+:`YNK_EVT_DATA_W])
      );
    end
  endgenerate

  // Allocator
  ynk_vc_sw_alloc #(
      .NUM_PORTS(NP)
  ) u_alloc (
      .clk             (clk),
      .rst_n           (rst_n),
      .cfg_age_limit   (cfg_link[`YNK_LC_AGE_LIMIT]),
      .cfg_starve_limit(cfg_link[`YNK_LC_STARVE_LIMIT]),
      .cfg_drain_prio  (cfg_drain_prio),
      .req_out         (req_out),
      .req_cls         (req_cls),
      .req_spec        (req_spec),
      .req_age         (req_age),
      .req_crsp_age    (req_crsp_age),
      .req_snoop_age   (req_snoop_age),
      .req_acq         (req_acq),
      .cancel          (cancel),
      .vc_busy         (vc_busy),
      .out_vc_free     (out_vc_free),
      .out_gnt         (out_gnt),
      .in_gnt          (in_gnt),
      .acq_win         (acq_win),
      .vc_aged         (vc_aged),
      .vc_starve       (vc_starve)
  );

  // Output units
  generate
    for (port = 0; port < NP; port = port + 1) begin : g_out
      wire [NP-1:0] acq_here;
      genvar source;
      for (source = 0; source < NP; source = source + 1) begin : g_acq
        assign acq_here[source] = acq_win[source] && acq_set[source*NP+port];
      end

      ynk_output_unit #(
          .VC_DEPTH (VC_DEPTH),
          .NUM_PORTS(NP),
          .OUT_PORT (port)
      ) u_output (
          .clk       (clk),
          .rst_n     (rst_n),
          .gnt       (out_gnt[port*NP+:NP]),
          .in_cls    (req_cls),
          .in_head   (req_head),
          .in_tail   (req_tail),
          .acq_here  (acq_here),
          .credit_ret(out_credit_ret[port*NUM_VC*CW+:NUM_VC*CW]),
          .tx_free   (out_tx_free[port*SEQ_W+:SEQ_W]),
          .sink      (out_sink[port]),
          .reload    (out_reload[port]),
          .credit_ok (out_credit_ok[port*NUM_VC+:NUM_VC]),
          .pkt_ok    (out_pkt_ok[port*NUM_VC+:NUM_VC]),
          .vc_free   (out_vc_free[port*NUM_VC+:NUM_VC]),
          .tx_ok     (out_tx_ok[port]),
          .st_valid  (st_valid[port]),
          .st_sel    (st_sel[port*NP+:NP]),
          .st_sink   (st_sink_unit[port]),
          .cls_busy  (out_cls_busy[port*NUM_VC+:NUM_VC]),
          .evt_valid (src_valid[NP+port]),
          .evt_code  (src_event[(NP+port)*EVT_W+`YNK_EVT_DATA_W+:`YNK_EVT_CODE_W]),
          .evt_data  (src_event[(NP+port)*EVT_W+:`YNK_EVT_DATA_W])
      );
    end
  endgenerate

  // Sink the ST flits of a link from the cycle it fails
  // The output unit sinks only from the cycle after, so a flit granted just
  // before the failure would otherwise go to the failed link with its C bit
  // already cleared.
  assign st_sink = st_sink_unit | {{(NP - NUM_MESH) {1'b0}}, link_failed};

  // Crossbar
  ynk_crossbar #(
      .NUM_PORTS(NP),
      .WIDTH    (RF_W)
  ) u_xbar (
      .in_flit (st_flit),
      .sel     (st_sel),
      .out_flit(xbar_flit)
  );

  // Log link failure and dead neighbour on the rising edge
  reg [NUM_MESH-1:0] failed_seen_reg;
  reg [NUM_MESH-1:0] dead_seen_reg;
  always @(posedge clk) begin
    if (!rst_n) begin
      failed_seen_reg <= {NUM_MESH{1'b0}};
      dead_seen_reg   <= {NUM_MESH{1'b0}};
    end else begin
      failed_seen_reg <= link_failed;
      dead_seen_reg   <= nbr_dead;
    end
  end

  generate
    for (dir = 0; dir < NUM_MESH; dir = dir + 1) begin : g_fail_evt
      localparam [`YNK_PORT_WIDTH-1:0] DIR_CODE = dir;
      assign src_valid[2*NP+dir] = link_failed[dir] && !failed_seen_reg[dir];
      assign src_event[(2*NP+dir)*EVT_W+:EVT_W] = {
        `YNK_EVT_LINK_FAIL, {(`YNK_EVT_DATA_W - 6) {1'b0}}, DIR_CODE, {CLS_W{1'b0}}
      };
      assign src_valid[2*NP+NUM_MESH+dir] = nbr_dead[dir] && !dead_seen_reg[dir];
      assign src_event[(2*NP+NUM_MESH+dir)*EVT_W+:EVT_W] = {
        `YNK_EVT_NBR_DEAD, {(`YNK_EVT_DATA_W - 6) {1'b0}}, DIR_CODE, {CLS_W{1'b0}}
      };
    end
  endgenerate

  // Queue events, one slot per source
  reg [NUM_SRC-1:0] pend_valid_reg;
  reg [EVT_W-1:0] pend_event_reg[0:NUM_SRC-1];
  wire [NUM_SRC-1:0] take;
  wire [NUM_SRC-1:0] evt_gnt;
  reg evt_valid_reg;

  // Hold the output event until the node takes it
  wire evt_out_free = !evt_valid_reg || evt_ready;

  ynk_rr_arb #(
      .NUM_REQ(NUM_SRC)
  ) u_evt_arb (
      .clk    (clk),
      .rst_n  (rst_n),
      .req    (pend_valid_reg),
      .advance(evt_out_free),
      .gnt    (evt_gnt)
  );

  assign take = evt_gnt & {NUM_SRC{evt_out_free}};

  reg [EVT_W-1:0] taken_event;
  always @(*) begin : taken_select
    integer source_index;
    taken_event = {EVT_W{1'b0}};
    for (source_index = 0; source_index < NUM_SRC; source_index = source_index + 1) begin
      if (take[source_index]) begin
        taken_event = pend_event_reg[source_index];
      end
    end
  end

  // Count every lost event, then pay them out one pulse per cycle
  wire [NUM_SRC-1:0] lost = src_valid & pend_valid_reg & ~take;
  reg  [ LOST_W-1:0] lost_count;
  always @(*) begin : lost_sum
    integer source_index;
    lost_count = {LOST_W{1'b0}};
    for (source_index = 0; source_index < NUM_SRC; source_index = source_index + 1) begin
      lost_count = lost_count + {{(LOST_W - 1) {1'b0}}, lost[source_index]};
    end
  end

  reg [ EVT_W-1:0] evt_reg;
  reg [LOST_W-1:0] lost_debt_reg;
  reg [LOST_W-1:0] lost_debt_sum;
  always @(*) begin
    lost_debt_sum = lost_debt_reg + lost_count;
    if (lost_debt_sum < lost_count) begin
      lost_debt_sum = {LOST_W{1'b1}};
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      pend_valid_reg <= {NUM_SRC{1'b0}};
      evt_valid_reg <= 1'b0;
      evt_reg <= {EVT_W{1'b0}};
      lost_debt_reg <= {LOST_W{1'b0}};
    end else begin
      pend_valid_reg <= (pend_valid_reg & ~take) | src_valid;
      if (evt_out_free) begin
        evt_valid_reg <= |take;
        evt_reg <= taken_event;
      end
      lost_debt_reg <= lost_debt_sum - {{(LOST_W - 1) {1'b0}}, lost_debt_reg != {LOST_W{1'b0}}};
    end
  end

  always @(posedge clk) begin : pending_store
    integer source_index;
    for (source_index = 0; source_index < NUM_SRC; source_index = source_index + 1) begin
      if (src_valid[source_index] && !(pend_valid_reg[source_index] && !take[source_index])) begin
        pend_event_reg[source_index] <= src_event[source_index*EVT_W+:EVT_W];
      end
    end
  end

  assign evt_valid = evt_valid_reg;
  assign evt_code  = evt_reg[`YNK_EVT_DATA_W+:`YNK_EVT_CODE_W];
  assign evt_data  = evt_reg[`YNK_EVT_DATA_W-1:0];
  assign evt_lost  = lost_debt_reg != {LOST_W{1'b0}};

  // Register idle per class
  reg [NUM_VC-1:0] busy;
  reg [NUM_VC-1:0] idle_reg;
  always @(*) begin : register_idle
    integer class_index;
    integer unit;
    for (class_index = 0; class_index < NUM_VC; class_index = class_index + 1) begin
      busy[class_index] = (m_l_valid && (m_l_flit[`YNK_RF_CLS] == class_index[CLS_W-1:0])) ||
          (m_mp_valid && (m_mp_flit[`YNK_RF_CLS] == class_index[CLS_W-1:0]));
      for (unit = 0; unit < NP; unit = unit + 1) begin
        busy[class_index] = busy[class_index] || in_cls_busy[unit*NUM_VC+class_index] ||
            out_cls_busy[unit*NUM_VC+class_index];
      end
      for (unit = 0; unit < NUM_MESH; unit = unit + 1) begin
        busy[class_index] = busy[class_index] || !tx_idle[unit*NUM_VC+class_index] ||
            !rx_idle[unit*NUM_VC+class_index];
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      idle_reg <= {NUM_VC{1'b1}};
    end else begin
      idle_reg <= cfg_drain_exclude ? {NUM_VC{1'b1}} : ~busy;
    end
  end
  assign idle = idle_reg;

endmodule
