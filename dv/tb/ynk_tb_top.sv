// Top-level testbench harness
`include "ynk_defs.vh"
`timescale 1ps / 1ps

module ynk_tb_top #(
    parameter int MESH_X = 8,
    parameter int MESH_Y = 8
);
  import ynk_model_pkg::*;
  import ynk_tb_pkg::*;

  localparam int Tiles = MESH_X * MESH_Y;
  localparam int Ctrls = MESH_Y;
  localparam int IdW = `YNK_AXI_ID_WIDTH;
  localparam int AddrW = `YNK_ADDR_WIDTH;
  localparam int DataW = `YNK_DATA_WIDTH;
  localparam int StrbW = DataW / 8;
  localparam int XidW = $clog2(`YNK_XNI_ENTRIES);
  localparam int HalfPeriod = 1041;

  logic clk = 1'b0;
  always #HalfPeriod clk = ~clk;

  ynk_ctl_if ctl (.clk(clk));
  ynk_apb_if apb (.clk(clk));
  ynk_axi_if tile_axi[Tiles] (.clk(clk));
  ynk_axi_if ctrl_axi[Ctrls] (.clk(clk));
  ynk_axis_if tile_tx[Tiles*3] (.clk(clk));
  ynk_axis_if tile_rx[Tiles*3] (.clk(clk));

  // Tile AXI buses, flattened
  wire [Tiles-1:0] s_axi_awvalid, s_axi_awready, s_axi_awlock;
  wire [Tiles*IdW-1:0] s_axi_awid, s_axi_bid, s_axi_arid, s_axi_rid;
  wire [Tiles*AddrW-1:0] s_axi_awaddr, s_axi_araddr;
  wire [Tiles*8-1:0] s_axi_awlen, s_axi_arlen;
  wire [Tiles*3-1:0] s_axi_awsize, s_axi_awprot, s_axi_arsize, s_axi_arprot;
  wire [Tiles*2-1:0] s_axi_awburst, s_axi_arburst, s_axi_bresp, s_axi_rresp;
  wire [Tiles*4-1:0] s_axi_awcache, s_axi_awqos, s_axi_awregion;
  wire [Tiles*4-1:0] s_axi_arcache, s_axi_arqos, s_axi_arregion;
  wire [Tiles-1:0] s_axi_wvalid, s_axi_wready, s_axi_wlast, s_axi_bvalid, s_axi_bready;
  wire [Tiles-1:0] s_axi_arvalid, s_axi_arready, s_axi_arlock, s_axi_rvalid, s_axi_rready;
  wire [Tiles-1:0] s_axi_rlast;
  wire [Tiles*DataW-1:0] s_axi_wdata, s_axi_rdata;
  wire [Tiles*StrbW-1:0] s_axi_wstrb;

  // Controller AXI buses, flattened
  wire [Ctrls-1:0] m_axi_awvalid, m_axi_awready, m_axi_awlock;
  wire [Ctrls*XidW-1:0] m_axi_awid, m_axi_bid, m_axi_arid, m_axi_rid;
  wire [Ctrls*AddrW-1:0] m_axi_awaddr, m_axi_araddr;
  wire [Ctrls*8-1:0] m_axi_awlen, m_axi_arlen;
  wire [Ctrls*3-1:0] m_axi_awsize, m_axi_awprot, m_axi_arsize, m_axi_arprot;
  wire [Ctrls*2-1:0] m_axi_awburst, m_axi_arburst, m_axi_bresp, m_axi_rresp;
  wire [Ctrls*4-1:0] m_axi_awcache, m_axi_awqos, m_axi_awregion;
  wire [Ctrls*4-1:0] m_axi_arcache, m_axi_arqos, m_axi_arregion;
  wire [Ctrls-1:0] m_axi_wvalid, m_axi_wready, m_axi_wlast, m_axi_bvalid, m_axi_bready;
  wire [Ctrls-1:0] m_axi_arvalid, m_axi_arready, m_axi_arlock, m_axi_rvalid, m_axi_rready;
  wire [Ctrls-1:0] m_axi_rlast;
  wire [Ctrls*DataW-1:0] m_axi_wdata, m_axi_rdata;
  wire [Ctrls*StrbW-1:0] m_axi_wstrb;

  // Coherence streams, flattened, per class
  `define YNK_TB_STREAM_WIRES(cls) \
  wire [Tiles-1:0] s_``cls``_tvalid, s_``cls``_tready, s_``cls``_tlast; \
  wire [Tiles*DataW-1:0] s_``cls``_tdata; \
  wire [Tiles*StrbW-1:0] s_``cls``_tkeep; \
  wire [Tiles*16-1:0] s_``cls``_tid, s_``cls``_tuser; \
  wire [Tiles*6-1:0] s_``cls``_tdest; \
  wire [Tiles-1:0] m_``cls``_tvalid, m_``cls``_tready, m_``cls``_tlast; \
  wire [Tiles*DataW-1:0] m_``cls``_tdata; \
  wire [Tiles*StrbW-1:0] m_``cls``_tkeep; \
  wire [Tiles*16-1:0] m_``cls``_tid, m_``cls``_tuser; \
  wire [Tiles*6-1:0] m_``cls``_tdest;

  `YNK_TB_STREAM_WIRES(creq)
  `YNK_TB_STREAM_WIRES(csnp)
  `YNK_TB_STREAM_WIRES(crsp)

  wire irq;

  // Connect each tile's buses
  `define YNK_TB_STREAM_CONNECT(cls, code) \
  assign s_``cls``_tvalid[i] = tile_tx[i*3+code].tvalid; \
  assign tile_tx[i*3+code].tready = s_``cls``_tready[i]; \
  assign s_``cls``_tdata[i*DataW+:DataW] = tile_tx[i*3+code].tdata; \
  assign s_``cls``_tkeep[i*StrbW+:StrbW] = tile_tx[i*3+code].tkeep; \
  assign s_``cls``_tlast[i] = tile_tx[i*3+code].tlast; \
  assign s_``cls``_tid[i*16+:16] = tile_tx[i*3+code].tid; \
  assign s_``cls``_tdest[i*6+:6] = tile_tx[i*3+code].tdest; \
  assign s_``cls``_tuser[i*16+:16] = tile_tx[i*3+code].tuser; \
  assign tile_rx[i*3+code].tvalid = m_``cls``_tvalid[i]; \
  assign m_``cls``_tready[i] = tile_rx[i*3+code].tready; \
  assign tile_rx[i*3+code].tdata = m_``cls``_tdata[i*DataW+:DataW]; \
  assign tile_rx[i*3+code].tkeep = m_``cls``_tkeep[i*StrbW+:StrbW]; \
  assign tile_rx[i*3+code].tlast = m_``cls``_tlast[i]; \
  assign tile_rx[i*3+code].tid = m_``cls``_tid[i*16+:16]; \
  assign tile_rx[i*3+code].tdest = m_``cls``_tdest[i*6+:6]; \
  assign tile_rx[i*3+code].tuser = m_``cls``_tuser[i*16+:16];

  // Each NI reset is registered once in the block, so an NI stays in reset one edge
  // after its pin is released
  logic [Tiles-1:0] tile_in_reset;
  logic [Ctrls-1:0] ctrl_in_reset;
  always @(posedge clk) begin
    tile_in_reset <= ctl.rst_n ? ~ctl.tile_rst_n[Tiles-1:0] : '1;
    ctrl_in_reset <= ctl.rst_n ? ~ctl.ctrl_rst_n[Ctrls-1:0] : '1;
  end

  // Resets sampled low at the edge before, clear at power-up so that the first edge does not
  // judge the random initial state
  logic top_held = 1'b0;
  logic [Tiles-1:0] tile_held = '0;
  logic [Ctrls-1:0] ctrl_held = '0;
  logic [Tiles-1:0] tile_quiet = '0;
  logic [Ctrls-1:0] ctrl_quiet = '0;
  always @(posedge clk) begin
    top_held <= !ctl.rst_n;
    tile_held <= ~ctl.tile_rst_n[Tiles-1:0];
    ctrl_held <= ~ctl.ctrl_rst_n[Ctrls-1:0];
    tile_quiet <= tile_held;
    ctrl_quiet <= ctrl_held;
  end

  // Block outputs stay low through rst_n
  a_top_quiet :
  assert property (@(posedge clk) top_held |-> !irq && !apb.pready && !apb.pslverr)
  else ynk_tb_port_fault("irq, PREADY or PSLVERR high in rst_n");

  genvar i;
  generate
    for (i = 0; i < Tiles; i++) begin : g_tile
      assign s_axi_awvalid[i] = tile_axi[i].awvalid;
      assign tile_axi[i].awready = s_axi_awready[i];
      assign s_axi_awid[i*IdW+:IdW] = tile_axi[i].awid;
      assign s_axi_awaddr[i*AddrW+:AddrW] = tile_axi[i].awaddr;
      assign s_axi_awlen[i*8+:8] = tile_axi[i].awlen;
      assign s_axi_awsize[i*3+:3] = tile_axi[i].awsize;
      assign s_axi_awburst[i*2+:2] = tile_axi[i].awburst;
      assign s_axi_awlock[i] = tile_axi[i].awlock;
      assign s_axi_awcache[i*4+:4] = tile_axi[i].awcache;
      assign s_axi_awprot[i*3+:3] = tile_axi[i].awprot;
      assign s_axi_awqos[i*4+:4] = tile_axi[i].awqos;
      assign s_axi_awregion[i*4+:4] = tile_axi[i].awregion;
      assign s_axi_wvalid[i] = tile_axi[i].wvalid;
      assign tile_axi[i].wready = s_axi_wready[i];
      assign s_axi_wdata[i*DataW+:DataW] = tile_axi[i].wdata;
      assign s_axi_wstrb[i*StrbW+:StrbW] = tile_axi[i].wstrb;
      assign s_axi_wlast[i] = tile_axi[i].wlast;
      assign tile_axi[i].bvalid = s_axi_bvalid[i];
      assign s_axi_bready[i] = tile_axi[i].bready;
      assign tile_axi[i].bid = s_axi_bid[i*IdW+:IdW];
      assign tile_axi[i].bresp = s_axi_bresp[i*2+:2];
      assign s_axi_arvalid[i] = tile_axi[i].arvalid;
      assign tile_axi[i].arready = s_axi_arready[i];
      assign s_axi_arid[i*IdW+:IdW] = tile_axi[i].arid;
      assign s_axi_araddr[i*AddrW+:AddrW] = tile_axi[i].araddr;
      assign s_axi_arlen[i*8+:8] = tile_axi[i].arlen;
      assign s_axi_arsize[i*3+:3] = tile_axi[i].arsize;
      assign s_axi_arburst[i*2+:2] = tile_axi[i].arburst;
      assign s_axi_arlock[i] = tile_axi[i].arlock;
      assign s_axi_arcache[i*4+:4] = tile_axi[i].arcache;
      assign s_axi_arprot[i*3+:3] = tile_axi[i].arprot;
      assign s_axi_arqos[i*4+:4] = tile_axi[i].arqos;
      assign s_axi_arregion[i*4+:4] = tile_axi[i].arregion;
      assign tile_axi[i].rvalid = s_axi_rvalid[i];
      assign s_axi_rready[i] = tile_axi[i].rready;
      assign tile_axi[i].rid = s_axi_rid[i*IdW+:IdW];
      assign tile_axi[i].rdata = s_axi_rdata[i*DataW+:DataW];
      assign tile_axi[i].rresp = s_axi_rresp[i*2+:2];
      assign tile_axi[i].rlast = s_axi_rlast[i];

      `YNK_TB_STREAM_CONNECT(creq, 0)
      `YNK_TB_STREAM_CONNECT(csnp, 1)
      `YNK_TB_STREAM_CONNECT(crsp, 2)

      initial begin
        ynk_tile_axi_vif[i] = tile_axi[i];
        ynk_tile_tx_vif[i*3+0] = tile_tx[i*3+0];
        ynk_tile_tx_vif[i*3+1] = tile_tx[i*3+1];
        ynk_tile_tx_vif[i*3+2] = tile_tx[i*3+2];
        ynk_tile_rx_vif[i*3+0] = tile_rx[i*3+0];
        ynk_tile_rx_vif[i*3+1] = tile_rx[i*3+1];
        ynk_tile_rx_vif[i*3+2] = tile_rx[i*3+2];
      end

      // Responses hold steady until taken, and stop while the NI is in reset
      a_b_stable :
      assert property (@(posedge clk) disable iff (!ctl.rst_n || !ctl.tile_rst_n[i] || tile_in_reset[i])
        s_axi_bvalid[i] && !s_axi_bready[i] |=> s_axi_bvalid[i] &&
        $stable(
          s_axi_bid[i*IdW+:IdW]
      ) && $stable(
          s_axi_bresp[i*2+:2]
      ));
      a_r_stable :
      assert property (@(posedge clk) disable iff (!ctl.rst_n || !ctl.tile_rst_n[i] || tile_in_reset[i])
        s_axi_rvalid[i] && !s_axi_rready[i] |=> s_axi_rvalid[i] &&
        $stable(
          s_axi_rid[i*IdW+:IdW]
      ) && $stable(
          s_axi_rdata[i*DataW+:DataW]
      ) && $stable(
          s_axi_rlast[i]
      ));
      a_msg_stable :
      assert property (@(posedge clk) disable iff (!ctl.rst_n || !ctl.tile_rst_n[i] || tile_in_reset[i])
        m_creq_tvalid[i] && !m_creq_tready[i] |=> m_creq_tvalid[i] &&
        $stable(
          m_creq_tdata[i*DataW+:DataW]
      ) && $stable(
          m_creq_tid[i*16+:16]
      ));
      a_quiet_in_reset :
      assert property (@(posedge clk) $past(
          !ctl.tile_rst_n[i], 2
      ) |-> !s_axi_bvalid[i] && !s_axi_rvalid[i] && !m_creq_tvalid[i] && !m_csnp_tvalid[i] &&
          !m_crsp_tvalid[i]);

      // Lasts are low with their valids, in both resets
      a_last_in_reset :
      assert property (@(posedge clk) top_held || tile_quiet[i] |-> !s_axi_rlast[i] &&
          !m_creq_tlast[i] && !m_csnp_tlast[i] && !m_crsp_tlast[i])
      else
        ynk_tb_port_fault($sformatf("tile %0d in %0s: RLAST %0d, TLAST of C_REQ %0d, C_SNP %0d, C_RSP %0d",
                                    i, top_held ? "rst_n" : "tile_rst_n", s_axi_rlast[i],
                                    m_creq_tlast[i], m_csnp_tlast[i], m_crsp_tlast[i]));

      // Readies are low from the edge after the pin is sampled low
      a_ready_in_reset :
      assert property (@(posedge clk) top_held || tile_held[i] |-> !s_axi_awready[i] &&
          !s_axi_wready[i] && !s_axi_arready[i] && !s_creq_tready[i] && !s_csnp_tready[i] &&
          !s_crsp_tready[i])
      else ynk_tb_port_fault($sformatf("tile %0d ready output high in reset", i));

      // Valids are low through rst_n
      a_top_valid_quiet :
      assert property (@(posedge clk) top_held |-> !s_axi_bvalid[i] && !s_axi_rvalid[i] &&
          !m_creq_tvalid[i] && !m_csnp_tvalid[i] && !m_crsp_tvalid[i])
      else ynk_tb_port_fault($sformatf("tile %0d valid output high in rst_n", i));
    end

    for (i = 0; i < Ctrls; i++) begin : g_ctrl
      assign ctrl_axi[i].awvalid = m_axi_awvalid[i];
      assign m_axi_awready[i] = ctrl_axi[i].awready;
      assign ctrl_axi[i].awid = IdW'(m_axi_awid[i*XidW+:XidW]);
      assign ctrl_axi[i].awaddr = m_axi_awaddr[i*AddrW+:AddrW];
      assign ctrl_axi[i].awlen = m_axi_awlen[i*8+:8];
      assign ctrl_axi[i].awsize = m_axi_awsize[i*3+:3];
      assign ctrl_axi[i].awburst = m_axi_awburst[i*2+:2];
      assign ctrl_axi[i].awlock = m_axi_awlock[i];
      assign ctrl_axi[i].awcache = m_axi_awcache[i*4+:4];
      assign ctrl_axi[i].awprot = m_axi_awprot[i*3+:3];
      assign ctrl_axi[i].awqos = m_axi_awqos[i*4+:4];
      assign ctrl_axi[i].awregion = m_axi_awregion[i*4+:4];
      assign ctrl_axi[i].wvalid = m_axi_wvalid[i];
      assign m_axi_wready[i] = ctrl_axi[i].wready;
      assign ctrl_axi[i].wdata = m_axi_wdata[i*DataW+:DataW];
      assign ctrl_axi[i].wstrb = m_axi_wstrb[i*StrbW+:StrbW];
      assign ctrl_axi[i].wlast = m_axi_wlast[i];
      assign m_axi_bvalid[i] = ctrl_axi[i].bvalid;
      assign ctrl_axi[i].bready = m_axi_bready[i];
      assign m_axi_bid[i*XidW+:XidW] = ctrl_axi[i].bid[XidW-1:0];
      assign m_axi_bresp[i*2+:2] = ctrl_axi[i].bresp;
      assign ctrl_axi[i].arvalid = m_axi_arvalid[i];
      assign m_axi_arready[i] = ctrl_axi[i].arready;
      assign ctrl_axi[i].arid = IdW'(m_axi_arid[i*XidW+:XidW]);
      assign ctrl_axi[i].araddr = m_axi_araddr[i*AddrW+:AddrW];
      assign ctrl_axi[i].arlen = m_axi_arlen[i*8+:8];
      assign ctrl_axi[i].arsize = m_axi_arsize[i*3+:3];
      assign ctrl_axi[i].arburst = m_axi_arburst[i*2+:2];
      assign ctrl_axi[i].arlock = m_axi_arlock[i];
      assign ctrl_axi[i].arcache = m_axi_arcache[i*4+:4];
      assign ctrl_axi[i].arprot = m_axi_arprot[i*3+:3];
      assign ctrl_axi[i].arqos = m_axi_arqos[i*4+:4];
      assign ctrl_axi[i].arregion = m_axi_arregion[i*4+:4];
      assign m_axi_rvalid[i] = ctrl_axi[i].rvalid;
      assign ctrl_axi[i].rready = m_axi_rready[i];
      assign m_axi_rid[i*XidW+:XidW] = ctrl_axi[i].rid[XidW-1:0];
      assign m_axi_rdata[i*DataW+:DataW] = ctrl_axi[i].rdata;
      assign m_axi_rresp[i*2+:2] = ctrl_axi[i].rresp;
      assign m_axi_rlast[i] = ctrl_axi[i].rlast;

      initial ynk_ctrl_axi_vif[i] = ctrl_axi[i];

      // Requests hold steady until taken, and none leave a target NI in reset
      a_aw_stable :
      assert property (@(posedge clk) disable iff (!ctl.rst_n || !ctl.ctrl_rst_n[i] || ctrl_in_reset[i])
        m_axi_awvalid[i] && !m_axi_awready[i] |=> m_axi_awvalid[i] &&
        $stable(
          m_axi_awaddr[i*AddrW+:AddrW]
      ) && $stable(
          m_axi_awlen[i*8+:8]
      ));
      a_ar_stable :
      assert property (@(posedge clk) disable iff (!ctl.rst_n || !ctl.ctrl_rst_n[i] || ctrl_in_reset[i])
        m_axi_arvalid[i] && !m_axi_arready[i] |=> m_axi_arvalid[i] &&
        $stable(
          m_axi_araddr[i*AddrW+:AddrW]
      ) && $stable(
          m_axi_arlen[i*8+:8]
      ));
      a_w_stable :
      assert property (@(posedge clk) disable iff (!ctl.rst_n || !ctl.ctrl_rst_n[i] || ctrl_in_reset[i])
        m_axi_wvalid[i] && !m_axi_wready[i] |=> m_axi_wvalid[i] &&
        $stable(
          m_axi_wdata[i*DataW+:DataW]
      ) && $stable(
          m_axi_wstrb[i*StrbW+:StrbW]
      ));
      a_quiet_in_reset :
      assert property (@(posedge clk) $past(
          !ctl.ctrl_rst_n[i], 2
      ) |-> !m_axi_awvalid[i] && !m_axi_arvalid[i] && !m_axi_wvalid[i]);

      a_last_in_reset :
      assert property (@(posedge clk) top_held || ctrl_quiet[i] |-> !m_axi_wlast[i])
      else
        ynk_tb_port_fault($sformatf("controller %0d in %0s: WLAST high", i,
                                    top_held ? "rst_n" : "ctrl_rst_n"));

      a_ready_in_reset :
      assert property (@(posedge clk) top_held || ctrl_held[i] |-> !m_axi_bready[i] &&
          !m_axi_rready[i])
      else ynk_tb_port_fault($sformatf("controller %0d BREADY or RREADY high in reset", i));

      a_top_valid_quiet :
      assert property (@(posedge clk) top_held |-> !m_axi_awvalid[i] && !m_axi_arvalid[i] &&
          !m_axi_wvalid[i])
      else ynk_tb_port_fault($sformatf("controller %0d valid output high in rst_n", i));
    end
  endgenerate

  initial begin
    ynk_apb_vif = apb;
    ynk_ctl_vif = ctl;
  end

  // Corner latency probe at the requirement's measurement points: the AR handshake
  // at tile 0 and a header flit entering a target NI's input register
  localparam int RfW = `YNK_RF_W(`YNK_FLIT_WIDTH);
  longint probe_cycle;

  always @(posedge clk) begin
    probe_cycle <= probe_cycle + 1;
    if (s_axi_arvalid[0] && s_axi_arready[0]) ynk_tb_ar0_cycle <= probe_cycle;
    for (int i = 0; i < Ctrls; i++) begin
      if (dut.mp_out_valid[i] && dut.mp_out_flit[i*RfW+`YNK_RF_HEAD]) begin
        ynk_tb_head_cycle[i] <= probe_cycle;
      end
    end
  end

  ynk_noc_top #(
      .MESH_X(MESH_X),
      .MESH_Y(MESH_Y)
  ) dut (
      .clk(clk),
      .rst_n(ctl.rst_n),
      .tile_rst_n(ctl.tile_rst_n[Tiles-1:0]),
      .ctrl_rst_n(ctl.ctrl_rst_n[Ctrls-1:0]),
      .fuse_disable(ctl.fuse_disable[Tiles-1:0]),
      .s_axi_awvalid(s_axi_awvalid),
      .s_axi_awready(s_axi_awready),
      .s_axi_awid(s_axi_awid),
      .s_axi_awaddr(s_axi_awaddr),
      .s_axi_awlen(s_axi_awlen),
      .s_axi_awsize(s_axi_awsize),
      .s_axi_awburst(s_axi_awburst),
      .s_axi_awlock(s_axi_awlock),
      .s_axi_awcache(s_axi_awcache),
      .s_axi_awprot(s_axi_awprot),
      .s_axi_awqos(s_axi_awqos),
      .s_axi_awregion(s_axi_awregion),
      .s_axi_wvalid(s_axi_wvalid),
      .s_axi_wready(s_axi_wready),
      .s_axi_wdata(s_axi_wdata),
      .s_axi_wstrb(s_axi_wstrb),
      .s_axi_wlast(s_axi_wlast),
      .s_axi_bvalid(s_axi_bvalid),
      .s_axi_bready(s_axi_bready),
      .s_axi_bid(s_axi_bid),
      .s_axi_bresp(s_axi_bresp),
      .s_axi_arvalid(s_axi_arvalid),
      .s_axi_arready(s_axi_arready),
      .s_axi_arid(s_axi_arid),
      .s_axi_araddr(s_axi_araddr),
      .s_axi_arlen(s_axi_arlen),
      .s_axi_arsize(s_axi_arsize),
      .s_axi_arburst(s_axi_arburst),
      .s_axi_arlock(s_axi_arlock),
      .s_axi_arcache(s_axi_arcache),
      .s_axi_arprot(s_axi_arprot),
      .s_axi_arqos(s_axi_arqos),
      .s_axi_arregion(s_axi_arregion),
      .s_axi_rvalid(s_axi_rvalid),
      .s_axi_rready(s_axi_rready),
      .s_axi_rid(s_axi_rid),
      .s_axi_rdata(s_axi_rdata),
      .s_axi_rresp(s_axi_rresp),
      .s_axi_rlast(s_axi_rlast),
      .s_creq_tvalid(s_creq_tvalid),
      .s_creq_tready(s_creq_tready),
      .s_creq_tdata(s_creq_tdata),
      .s_creq_tkeep(s_creq_tkeep),
      .s_creq_tlast(s_creq_tlast),
      .s_creq_tid(s_creq_tid),
      .s_creq_tdest(s_creq_tdest),
      .s_creq_tuser(s_creq_tuser),
      .m_creq_tvalid(m_creq_tvalid),
      .m_creq_tready(m_creq_tready),
      .m_creq_tdata(m_creq_tdata),
      .m_creq_tkeep(m_creq_tkeep),
      .m_creq_tlast(m_creq_tlast),
      .m_creq_tid(m_creq_tid),
      .m_creq_tdest(m_creq_tdest),
      .m_creq_tuser(m_creq_tuser),
      .s_csnp_tvalid(s_csnp_tvalid),
      .s_csnp_tready(s_csnp_tready),
      .s_csnp_tdata(s_csnp_tdata),
      .s_csnp_tkeep(s_csnp_tkeep),
      .s_csnp_tlast(s_csnp_tlast),
      .s_csnp_tid(s_csnp_tid),
      .s_csnp_tdest(s_csnp_tdest),
      .s_csnp_tuser(s_csnp_tuser),
      .m_csnp_tvalid(m_csnp_tvalid),
      .m_csnp_tready(m_csnp_tready),
      .m_csnp_tdata(m_csnp_tdata),
      .m_csnp_tkeep(m_csnp_tkeep),
      .m_csnp_tlast(m_csnp_tlast),
      .m_csnp_tid(m_csnp_tid),
      .m_csnp_tdest(m_csnp_tdest),
      .m_csnp_tuser(m_csnp_tuser),
      .s_crsp_tvalid(s_crsp_tvalid),
      .s_crsp_tready(s_crsp_tready),
      .s_crsp_tdata(s_crsp_tdata),
      .s_crsp_tkeep(s_crsp_tkeep),
      .s_crsp_tlast(s_crsp_tlast),
      .s_crsp_tid(s_crsp_tid),
      .s_crsp_tdest(s_crsp_tdest),
      .s_crsp_tuser(s_crsp_tuser),
      .m_crsp_tvalid(m_crsp_tvalid),
      .m_crsp_tready(m_crsp_tready),
      .m_crsp_tdata(m_crsp_tdata),
      .m_crsp_tkeep(m_crsp_tkeep),
      .m_crsp_tlast(m_crsp_tlast),
      .m_crsp_tid(m_crsp_tid),
      .m_crsp_tdest(m_crsp_tdest),
      .m_crsp_tuser(m_crsp_tuser),
      .m_axi_awvalid(m_axi_awvalid),
      .m_axi_awready(m_axi_awready),
      .m_axi_awid(m_axi_awid),
      .m_axi_awaddr(m_axi_awaddr),
      .m_axi_awlen(m_axi_awlen),
      .m_axi_awsize(m_axi_awsize),
      .m_axi_awburst(m_axi_awburst),
      .m_axi_awlock(m_axi_awlock),
      .m_axi_awcache(m_axi_awcache),
      .m_axi_awprot(m_axi_awprot),
      .m_axi_awqos(m_axi_awqos),
      .m_axi_awregion(m_axi_awregion),
      .m_axi_wvalid(m_axi_wvalid),
      .m_axi_wready(m_axi_wready),
      .m_axi_wdata(m_axi_wdata),
      .m_axi_wstrb(m_axi_wstrb),
      .m_axi_wlast(m_axi_wlast),
      .m_axi_bvalid(m_axi_bvalid),
      .m_axi_bready(m_axi_bready),
      .m_axi_bid(m_axi_bid),
      .m_axi_bresp(m_axi_bresp),
      .m_axi_arvalid(m_axi_arvalid),
      .m_axi_arready(m_axi_arready),
      .m_axi_arid(m_axi_arid),
      .m_axi_araddr(m_axi_araddr),
      .m_axi_arlen(m_axi_arlen),
      .m_axi_arsize(m_axi_arsize),
      .m_axi_arburst(m_axi_arburst),
      .m_axi_arlock(m_axi_arlock),
      .m_axi_arcache(m_axi_arcache),
      .m_axi_arprot(m_axi_arprot),
      .m_axi_arqos(m_axi_arqos),
      .m_axi_arregion(m_axi_arregion),
      .m_axi_rvalid(m_axi_rvalid),
      .m_axi_rready(m_axi_rready),
      .m_axi_rid(m_axi_rid),
      .m_axi_rdata(m_axi_rdata),
      .m_axi_rresp(m_axi_rresp),
      .m_axi_rlast(m_axi_rlast),
      .s_apb_psel(apb.psel),
      .s_apb_penable(apb.penable),
      .s_apb_pwrite(apb.pwrite),
      .s_apb_paddr(apb.paddr),
      .s_apb_pwdata(apb.pwdata),
      .s_apb_pstrb(apb.pstrb),
      .s_apb_pprot(apb.pprot),
      .s_apb_pready(apb.pready),
      .s_apb_prdata(apb.prdata),
      .s_apb_pslverr(apb.pslverr),
      .irq(irq)
  );

  // Count power-up edges with rst_n low
  int power_up_edges = 0;
  bit power_up_done = 1'b0;
  always @(posedge clk) begin
    if (ctl.rst_n) power_up_done <= 1'b1;
    else if (!power_up_done) power_up_edges <= power_up_edges + 1;
  end

  // Run one test picked by plusarg
  initial begin
    string name;
    int seed;
    env environment;
    tests suite;
    ctl.rst_n = 1'b0;
    ctl.tile_rst_n = '1;
    ctl.ctrl_rst_n = '1;
    ctl.fuse_disable = '0;
    if (!$value$plusargs("test=%s", name)) name = "smoke";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($value$plusargs("max_cycles=%d", ynk_tb_limit));
    void'($urandom(seed));
    #1;

    // Power up one link receiver failed, which the reset of one edge must clear
    if (name == "reset_one_cycle") begin
      dut.g_row[0].g_col[0].u_tile.u_router.g_link[1].u_rx.failed_reg = 1'b1;
      $display("[0] failed register of the east link receiver of router (0,0) set to %0d",
               dut.g_row[0].g_col[0].u_tile.u_router.g_link[1].u_rx.failed_reg);
    end

    environment = new(MESH_X, MESH_Y);
    suite = new(environment);
    fork
      environment.clock_loop();
      begin
        // Tests with long measured windows raise the limit as they start
        while (ynk_tb_cycle < ynk_tb_limit) @(posedge ctl.clk);
        environment.sb.error($sformatf("test ran past %0d cycles", ynk_tb_limit));
        $display("FAIL: %s (%0d errors)", name, environment.sb.errors + ynk_tb_port_faults);
        $finish;
      end
    join_none
    $display("[0] test %s on a %0dx%0d mesh, seed %0d", name, MESH_X, MESH_Y, seed);
    environment.reset_all(name == "reset_last" ? 5 : name == "reset_one_cycle" ? 0 : 10);
    if (name == "reset_one_cycle") begin
      $display("[%0d] power-up rst_n sampled low by %0d %s", ynk_tb_cycle, power_up_edges,
               power_up_edges == 1 ? string'("edge") : string'("edges"));
      if (power_up_edges != 1)
        environment.sb.error($sformatf("power-up rst_n held for %0d edges, not 1", power_up_edges));
    end
    environment.wait_init();
    suite.run(name);
    if (environment.sb.open_count() != 0) environment.sb.report_open();
    $display("[%0d] %0d bursts and %0d messages checked", ynk_tb_cycle,
             environment.sb.bursts_checked, environment.sb.msgs_checked);
    if (ynk_tb_port_faults != 0)
      $display("[%0d] %0d port assertion failures in reset", ynk_tb_cycle, ynk_tb_port_faults);
    if (environment.sb.errors + ynk_tb_port_faults == 0) $display("PASS: %s", name);
    else $display("FAIL: %s (%0d errors)", name, environment.sb.errors + ynk_tb_port_faults);
    $finish;
  end
endmodule
