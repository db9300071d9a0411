// Router output packet checker
`include "ynk_defs.vh"

module ynk_formal_router_chk #(
    parameter int FLIT_WIDTH = `YNK_FLIT_WIDTH,
    parameter int VC_DEPTH   = `YNK_VC_DEPTH,
    parameter int NUM_PORTS  = 5
) (
    input logic                                       clk,
    input logic                                       rst_n,
    input logic [                      NUM_PORTS-1:0] st_valid,
    input logic [NUM_PORTS*`YNK_RF_W(FLIT_WIDTH)-1:0] xbar_flit,

    // Tile NI port
    input logic                             s_l_valid,
    input logic [`YNK_RF_W(FLIT_WIDTH)-1:0] s_l_flit,
    input logic [          `YNK_NUM_VC-1:0] m_l_credit,
    input logic                             m_l_valid,
    input logic [`YNK_RF_W(FLIT_WIDTH)-1:0] m_l_flit,
    input logic                             l_ni_reset,
    input logic                             l_ni_rx_empty,
    input logic                             cfg_drain_exclude
);

  localparam int RF_W = `YNK_RF_W(FLIT_WIDTH);
  localparam int NUM_VC = `YNK_NUM_VC;

  // Open packet per output VC, followed on the flits in ST
  logic [NUM_VC-1:0] open_reg[NUM_PORTS];

  for (genvar o = 0; o < NUM_PORTS; o++) begin : g_out
    wire [RF_W-1:0] flit = xbar_flit[o*RF_W+:RF_W];
    wire [`YNK_CLS_WIDTH-1:0] cls = flit[`YNK_RF_CLS];

    always_ff @(posedge clk) begin
      if (!rst_n) open_reg[o] <= '0;
      else if (st_valid[o] && (int'(cls) < NUM_VC)) open_reg[o][cls] <= !flit[`YNK_RF_TAIL];
    end

    // One packet at a time in each output VC, never interleaved
    a_head_when_free :
    assert property (@(posedge clk) disable iff (!rst_n)
        st_valid[o] |-> (int'(cls) < NUM_VC) && (flit[`YNK_RF_HEAD] == !open_reg[o][cls]))
    else $error("output %0d VC %0d interleaves packets", o, cls);

    // Error flag only on a tail
    a_err_on_tail :
    assert property (@(posedge clk) disable iff (!rst_n)
        st_valid[o] && flit[`YNK_RF_ERR] |-> flit[`YNK_RF_TAIL])
    else $error("output %0d error flag on a flit that is not a tail", o);
  end

  // NI side of the L port, which restarts at every NI reset
  logic [NUM_VC-1:0] ni_open_reg;
  logic [NUM_VC-1:0] ni_cut_reg;
  logic ni_wait_reg;
  int ni_credit[NUM_VC];
  int ni_used[NUM_VC];
  wire [`YNK_CLS_WIDTH-1:0] in_cls = s_l_flit[`YNK_RF_CLS];
  wire [`YNK_CLS_WIDTH-1:0] out_cls = m_l_flit[`YNK_RF_CLS];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ni_open_reg <= '0;
      ni_cut_reg  <= '0;
      ni_wait_reg <= 1'b0;
      for (int v = 0; v < NUM_VC; v++) begin
        ni_credit[v] <= VC_DEPTH;
        ni_used[v]   <= 0;
      end
    end else begin
      if (l_ni_reset) ni_wait_reg <= 1'b1;
      else if (l_ni_rx_empty) ni_wait_reg <= 1'b0;

      if (l_ni_reset) ni_open_reg <= '0;
      else if (m_l_valid && (int'(out_cls) < NUM_VC))
        ni_open_reg[out_cls] <= !m_l_flit[`YNK_RF_TAIL];

      // Drain exclude sinks the rest of a packet under way, and the NI closes it
      if (l_ni_reset) ni_cut_reg <= '0;
      else begin
        if (cfg_drain_exclude) ni_cut_reg <= ni_cut_reg | ni_open_reg;
        if (m_l_valid && m_l_flit[`YNK_RF_HEAD] && (int'(out_cls) < NUM_VC))
          ni_cut_reg[out_cls] <= 1'b0;
      end

      for (int v = 0; v < NUM_VC; v++) begin
        if (l_ni_reset) ni_credit[v] <= 0;
        else if (ni_wait_reg) ni_credit[v] <= l_ni_rx_empty ? VC_DEPTH : 0;
        else
          ni_credit[v] <= ni_credit[v] - int'(s_l_valid && (int'(in_cls) == v)) +
              int'(m_l_credit[v]);
        ni_used[v] <= ni_used[v] + int'(s_l_valid && !l_ni_reset && (int'(in_cls) == v)) -
            int'(m_l_credit[v]);
      end
    end
  end

  // Whole packets to the NI, also after its reset, except one cut short by drain exclude
  a_ni_head_when_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_l_valid |-> (int'(out_cls) < NUM_VC) &&
      ((m_l_flit[`YNK_RF_HEAD] == !ni_open_reg[out_cls]) ||
       (m_l_flit[`YNK_RF_HEAD] && ni_cut_reg[out_cls])))
  else $error("L output VC %0d hands the NI a broken packet", out_cls);

  // NI credits never above the free space of the L input, reload included
  for (genvar v = 0; v < NUM_VC; v++) begin : g_ni_vc
    a_ni_credit_space :
    assert property (@(posedge clk) disable iff (!rst_n)
        (ni_used[v] >= 0) && (ni_credit[v] + ni_used[v] <= VC_DEPTH))
    else $error("L input VC %0d credit %0d with %0d flits held", v, ni_credit[v], ni_used[v]);
  end

endmodule
