// Router checker
`include "ynk_defs.vh"

module ynk_router_chk #(
    parameter int FLIT_WIDTH = `YNK_FLIT_WIDTH,
    parameter int VC_DEPTH   = `YNK_VC_DEPTH,
    parameter int NUM_PORTS  = 5
) (
    input logic clk,
    input logic rst_n,
    input logic [`YNK_COORD_W-1:0] coord_x,
    input logic [`YNK_COORD_W-1:0] coord_y,
    input logic [`YNK_RX_W-1:0] own_export,
    input logic [NUM_PORTS-1:0] st_valid,
    input logic [NUM_PORTS-1:0] st_sink,
    input logic [NUM_PORTS*`YNK_RF_W(FLIT_WIDTH)-1:0] xbar_flit,
    input logic [NUM_PORTS*NUM_PORTS-1:0] out_gnt,
    input logic [NUM_PORTS-1:0] req_head,
    input logic s_l_valid,
    input logic [`YNK_RF_W(FLIT_WIDTH)-1:0] s_l_flit,
    input logic [`YNK_NQ_W-1:0] s_l_req,
    input logic s_mp_valid,
    input logic [`YNK_RF_W(FLIT_WIDTH)-1:0] s_mp_flit,
    input logic [`YNK_NQ_W-1:0] s_mp_req,
    input logic mp_ni_reset,
    input logic [`YNK_NUM_VC-1:0] m_l_credit,
    input logic m_l_valid,
    input logic [`YNK_RF_W(FLIT_WIDTH)-1:0] m_l_flit,
    input logic [`YNK_NUM_VC-1:0] s_l_credit,
    input logic l_ni_reset,
    input logic evt_valid,
    input logic [`YNK_EVT_CODE_W-1:0] evt_code
);

  localparam int NUM_VC = `YNK_NUM_VC;
  localparam int RF_W = `YNK_RF_W(FLIT_WIDTH);
  localparam int NUM_MESH = `YNK_NUM_MESH_PORTS;

  // Each NI request bundle describes the flit it comes with
  function automatic logic [`YNK_NQ_W-1:0] bundle_of(input logic [RF_W-1:0] flit);
    bundle_of = '0;
    bundle_of[`YNK_NQ_CLS] = 5'd1 << flit[`YNK_RF_CLS];
    bundle_of[`YNK_NQ_PORT] = 6'd1 << flit[`YNK_RF_LA_PORT];
    bundle_of[`YNK_NQ_HEAD] = flit[`YNK_RF_HEAD];
    bundle_of[`YNK_NQ_TAIL] = flit[`YNK_RF_TAIL];
    bundle_of[`YNK_NQ_BCAST] = flit[`YNK_RF_BCAST];
  endfunction

  a_l_bundle :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_l_valid && !l_ni_reset |-> s_l_req == bundle_of(s_l_flit))
  else $error("L request bundle does not match its flit");

  a_mp_bundle :
  assert property (@(posedge clk) disable iff (!rst_n)
      (NUM_PORTS > `YNK_PORT_M) && s_mp_valid && !mp_ni_reset |-> s_mp_req == bundle_of(s_mp_flit))
  else $error("M request bundle does not match its flit");

  // No head leaves through a mesh port whose C bit is clear
  for (genvar d = 0; d < NUM_MESH; d++) begin : g_mesh
    wire [RF_W-1:0] flit = xbar_flit[d*RF_W+:RF_W];
    wire [2:0] cls = flit[`YNK_RF_CLS];
    wire [`YNK_NR_W-1:0] net = (cls == `YNK_CLS_M_RSP) ? own_export[`YNK_RX_MRSP] :
        (cls == `YNK_CLS_M_REQ) ? own_export[`YNK_RX_MEM] : own_export[`YNK_RX_DOM];
    wire conn = net[d];

    a_conn_set :
    assert property (@(posedge clk) disable iff (!rst_n)
        st_valid[d] && !st_sink[d] && flit[`YNK_RF_HEAD] |-> conn)
    else $error("head sent to port %0d with its C bit clear", d);
  end

  // Under tree routing a unicast head leaves by its range, the parent or L
  wire tree_mode = own_export[`YNK_RX_TMODE];
  wire [`YNK_PORT_WIDTH-1:0] tree_parent = own_export[`YNK_RX_TPARENT];
  wire [4*`YNK_TR_W-1:0] tree_range = own_export[`YNK_RX_TRANGE];

  for (genvar o = 0; o <= `YNK_PORT_L; o++) begin : g_tree
    wire [RF_W-1:0] flit = xbar_flit[o*RF_W+:RF_W];
    wire [2:0] cls = flit[`YNK_RF_CLS];
    wire [`YNK_TNUM_W-1:0] num = flit[`YNK_RF_DST_NUM];
    wire unicast = (cls == `YNK_CLS_C_REQ) || (cls == `YNK_CLS_C_RSP);
    wire own_tile = (flit[`YNK_RF_DST_X] == coord_x) && (flit[`YNK_RF_DST_Y] == coord_y);
    wire legal;
    if (o < NUM_MESH) begin : g_mesh_port
      wire [`YNK_TR_W-1:0] range = tree_range[o*`YNK_TR_W+:`YNK_TR_W];
      assign legal = ((num >= range[`YNK_TR_LO]) && (num <= range[`YNK_TR_HI])) ||
          (tree_parent == o);
    end else begin : g_local_port
      assign legal = own_tile;
    end

    a_tree_port :
    assert property (@(posedge clk) disable iff (!rst_n)
        st_valid[o] && !st_sink[o] && flit[`YNK_RF_HEAD] && unicast && tree_mode |-> legal)
    else $error("tree-routed head for number %0d left by port %0d", num, o);
  end

  // A granted head is in ST with its head bit the next cycle
  for (genvar o = 0; o < NUM_PORTS; o++) begin : g_out
    for (genvar p = 0; p < NUM_PORTS; p++) begin : g_in
      a_head_departs :
      assert property (@(posedge clk) disable iff (!rst_n)
          out_gnt[o*NUM_PORTS+p] && req_head[p] |=> st_valid[o] &&
          xbar_flit[o*RF_W+`YNK_RF_HEAD])
      else $error("granted head from %0d did not depart on %0d", p, o);
    end
  end

  // Credit handshakes on the tile NI port, counted here independently
  int in_used[NUM_VC];
  int out_credit[NUM_VC];
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int v = 0; v < NUM_VC; v++) begin
        in_used[v] <= 0;
        out_credit[v] <= VC_DEPTH;
      end
    end else begin
      for (int v = 0; v < NUM_VC; v++) begin
        in_used[v] <= in_used[v] + int'(s_l_valid && !l_ni_reset && (int'(s_l_flit[2:0]) == v)) -
            int'(m_l_credit[v]);
        if (l_ni_reset) out_credit[v] <= VC_DEPTH;
        else
          out_credit[v] <= out_credit[v] - int'(m_l_valid && (int'(m_l_flit[2:0]) == v)) +
              int'(s_l_credit[v]);
      end
    end
  end

  for (genvar v = 0; v < NUM_VC; v++) begin : g_vc
    a_l_in_credit :
    assert property (@(posedge clk) disable iff (!rst_n)
        (in_used[v] >= 0) && (in_used[v] <= VC_DEPTH))
    else $error("L input VC %0d holds %0d flits", v, in_used[v]);

    a_l_out_credit :
    assert property (@(posedge clk) disable iff (!rst_n)
        (out_credit[v] >= 0) && (out_credit[v] <= VC_DEPTH))
    else $error("L output VC %0d credit %0d", v, out_credit[v]);
  end

  // Nothing is handed to an NI that has been in reset for a cycle
  a_no_flit_in_reset :
  assert property (@(posedge clk) disable iff (!rst_n)
      l_ni_reset && $past(l_ni_reset || !rst_n) |-> !m_l_valid)
  else $error("flit sent to an NI in reset");

  a_event_code :
  assert property (@(posedge clk) disable iff (!rst_n) evt_valid |-> evt_code != `YNK_EVT_NONE)
  else $error("event without a code");

endmodule
