// Tile NI unit testbench
`include "ynk_defs.vh"

module ynk_tile_ni_tb;

`ifdef TB_DATA_WIDTH
  localparam int FW = `TB_FLIT_WIDTH;
  localparam int DW = `TB_DATA_WIDTH;
`else
  localparam int FW = 256;
  localparam int DW = 256;
`endif
  localparam int KW = DW / 8;
  localparam int AW = 40;
  localparam int IDW = 8;
  localparam int VCD = 5;
  localparam int MX = 8;
  localparam int MY = 8;
  localparam int NT = MX * MY;
  localparam int RF_W = `YNK_RF_W(FW);
  localparam int CW = `YNK_RF_CTRL_W;
  localparam int NVC = `YNK_NUM_VC;
  localparam int OWN_X = 2;
  localparam int OWN_Y = 1;
  localparam int OWN_TILE = OWN_Y * MX + OWN_X;
  localparam int C_REQ = 0;
  localparam int C_SNP = 1;
  localparam int C_RSP = 2;

  typedef struct packed {
    logic [DW-1:0] data;
    logic [KW-1:0] keep;
    logic          last;
    logic [15:0]   tid;
    logic [5:0]    tdest;
    logic [15:0]   tuser;
  } beat_t;

  typedef logic [RF_W-1:0] flit_t;

  // Clock, resets and configuration
  logic clk = 1'b0;
  logic rst_n;
  logic tile_rst_n;
  logic fuse;
  logic init_done;
  logic drain_exclude = 1'b0;
  logic [`YNK_RX_W-1:0] cfg_route;

  // Tree number table as the node would answer it, and the one the tests expect
  logic [5:0] dut_num[64];
  logic [5:0] ref_num[64];
  logic [5:0] tree_req_tile, tree_rsp_tile;
  logic [NT-1:0] cfg_member;
  logic [31:0] cfg_timeouts;
  logic [3:0] cfg_epoch;
  logic [NVC-1:0] cfg_stop;

  always #1 clk = ~clk;

  // Count network time from rst_n, as the router does
  logic [`YNK_NET_TIME_W-1:0] net_time;
  always @(posedge clk) begin
    if (!rst_n) net_time <= '0;
    else net_time <= net_time + 1'b1;
  end

  // Tile streams, index 0 C_REQ, 1 C_SNP, 2 C_RSP
  logic [2:0] s_tvalid;
  logic [2:0] s_tready;
  beat_t s_beat[3];
  logic [2:0] m_tvalid;
  logic [2:0] m_tready;
  beat_t m_beat[3];

  // Router port
  logic m_rtr_valid;
  logic [`YNK_NQ_W-1:0] m_rtr_req;
  flit_t m_rtr_flit;
  logic [NVC-1:0] s_rtr_credit;
  logic s_rtr_valid;
  flit_t s_rtr_flit;
  logic [NVC-1:0] m_rtr_credit;
  logic ni_reset;
  logic rtr_rx_empty;
  logic [NVC-1:0] idle;
  logic evt_valid;
  logic [3:0] evt_code;
  logic [23:0] evt_data;
  logic evt_lost;

  // AXI side held quiet
  logic axi_awready, axi_wready, axi_bvalid, axi_arready, axi_rvalid, axi_rlast;
  logic [IDW-1:0] axi_bid, axi_rid;
  logic [1:0] axi_bresp, axi_rresp;
  logic [DW-1:0] axi_rdata;

  ynk_tile_ni #(
      .FLIT_WIDTH  (FW),
      .DATA_WIDTH  (DW),
      .ADDR_WIDTH  (AW),
      .AXI_ID_WIDTH(IDW),
      .TNI_ENTRIES (64),
      .VC_DEPTH    (VCD),
      .MESH_X      (MX),
      .MESH_Y      (MY)
  ) dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .tile_rst_n    (tile_rst_n),
      .fuse          (fuse),
      .coord_x       (3'(OWN_X)),
      .coord_y       (3'(OWN_Y)),
      .init_done     (init_done),
      .drain_exclude (drain_exclude),
      .net_tick      (net_time[`YNK_NET_TIME_W-1:`YNK_TICK_SHIFT]),
      .cfg_route     (cfg_route),
      .tree_req_tile (tree_req_tile),
      .tree_req_num  (dut_num[tree_req_tile]),
      .tree_rsp_tile (tree_rsp_tile),
      .tree_rsp_num  (dut_num[tree_rsp_tile]),
      .cfg_part      (4'd0),
      .cfg_win_base  ('0),
      .cfg_win_limit ('1),
      .cfg_ctrl_en   ('1),
      .cfg_member    (cfg_member),
      .cfg_token     (32'd0),
      .cfg_timeouts  (cfg_timeouts),
      .cfg_epoch     (cfg_epoch),
      .cfg_stop      (cfg_stop),
      .s_axi_awvalid (1'b0),
      .s_axi_awready (axi_awready),
      .s_axi_awid    ('0),
      .s_axi_awaddr  ('0),
      .s_axi_awlen   ('0),
      .s_axi_awsize  ('0),
      .s_axi_awburst ('0),
      .s_axi_awlock  (1'b0),
      .s_axi_awcache ('0),
      .s_axi_awprot  ('0),
      .s_axi_awqos   ('0),
      .s_axi_awregion('0),
      .s_axi_wvalid  (1'b0),
      .s_axi_wready  (axi_wready),
      .s_axi_wdata   ('0),
      .s_axi_wstrb   ('0),
      .s_axi_wlast   (1'b0),
      .s_axi_bvalid  (axi_bvalid),
      .s_axi_bready  (1'b1),
      .s_axi_bid     (axi_bid),
      .s_axi_bresp   (axi_bresp),
      .s_axi_arvalid (1'b0),
      .s_axi_arready (axi_arready),
      .s_axi_arid    ('0),
      .s_axi_araddr  ('0),
      .s_axi_arlen   ('0),
      .s_axi_arsize  ('0),
      .s_axi_arburst ('0),
      .s_axi_arlock  (1'b0),
      .s_axi_arcache ('0),
      .s_axi_arprot  ('0),
      .s_axi_arqos   ('0),
      .s_axi_arregion('0),
      .s_axi_rvalid  (axi_rvalid),
      .s_axi_rready  (1'b1),
      .s_axi_rid     (axi_rid),
      .s_axi_rdata   (axi_rdata),
      .s_axi_rresp   (axi_rresp),
      .s_axi_rlast   (axi_rlast),
      .s_creq_tvalid (s_tvalid[0]),
      .s_creq_tready (s_tready[0]),
      .s_creq_tdata  (s_beat[0].data),
      .s_creq_tkeep  (s_beat[0].keep),
      .s_creq_tlast  (s_beat[0].last),
      .s_creq_tid    (s_beat[0].tid),
      .s_creq_tdest  (s_beat[0].tdest),
      .s_creq_tuser  (s_beat[0].tuser),
      .s_csnp_tvalid (s_tvalid[1]),
      .s_csnp_tready (s_tready[1]),
      .s_csnp_tdata  (s_beat[1].data),
      .s_csnp_tkeep  (s_beat[1].keep),
      .s_csnp_tlast  (s_beat[1].last),
      .s_csnp_tid    (s_beat[1].tid),
      .s_csnp_tdest  (s_beat[1].tdest),
      .s_csnp_tuser  (s_beat[1].tuser),
      .s_crsp_tvalid (s_tvalid[2]),
      .s_crsp_tready (s_tready[2]),
      .s_crsp_tdata  (s_beat[2].data),
      .s_crsp_tkeep  (s_beat[2].keep),
      .s_crsp_tlast  (s_beat[2].last),
      .s_crsp_tid    (s_beat[2].tid),
      .s_crsp_tdest  (s_beat[2].tdest),
      .s_crsp_tuser  (s_beat[2].tuser),
      .m_creq_tvalid (m_tvalid[0]),
      .m_creq_tready (m_tready[0]),
      .m_creq_tdata  (m_beat[0].data),
      .m_creq_tkeep  (m_beat[0].keep),
      .m_creq_tlast  (m_beat[0].last),
      .m_creq_tid    (m_beat[0].tid),
      .m_creq_tdest  (m_beat[0].tdest),
      .m_creq_tuser  (m_beat[0].tuser),
      .m_csnp_tvalid (m_tvalid[1]),
      .m_csnp_tready (m_tready[1]),
      .m_csnp_tdata  (m_beat[1].data),
      .m_csnp_tkeep  (m_beat[1].keep),
      .m_csnp_tlast  (m_beat[1].last),
      .m_csnp_tid    (m_beat[1].tid),
      .m_csnp_tdest  (m_beat[1].tdest),
      .m_csnp_tuser  (m_beat[1].tuser),
      .m_crsp_tvalid (m_tvalid[2]),
      .m_crsp_tready (m_tready[2]),
      .m_crsp_tdata  (m_beat[2].data),
      .m_crsp_tkeep  (m_beat[2].keep),
      .m_crsp_tlast  (m_beat[2].last),
      .m_crsp_tid    (m_beat[2].tid),
      .m_crsp_tdest  (m_beat[2].tdest),
      .m_crsp_tuser  (m_beat[2].tuser),
      .m_rtr_valid   (m_rtr_valid),
      .m_rtr_req     (m_rtr_req),
      .m_rtr_flit    (m_rtr_flit),
      .s_rtr_credit  (s_rtr_credit),
      .s_rtr_valid   (s_rtr_valid),
      .s_rtr_flit    (s_rtr_flit),
      .m_rtr_credit  (m_rtr_credit),
      .ni_reset      (ni_reset),
      .rtr_rx_empty  (rtr_rx_empty),
      .idle          (idle),
      .evt_valid     (evt_valid),
      .evt_code      (evt_code),
      .evt_data      (evt_data),
      .evt_lost      (evt_lost)
  );

  // Knobs and bookkeeping
  int errors = 0;
  int cycle = 0;
  int p_valid = 100;
  int p_tready = 100;
  int p_drain = 100;
  int p_eject = 100;
  bit drain_hold = 0;
  int evt_count[16];
  int lost_count = 0;
  logic [27:0] evt_log[$];

  // Look for a logged event with the given code and fields, -1 where free
  function automatic bit find_event(logic [3:0] code, int cls, int src, int dst, int detail);
    logic [23:0] d;
    foreach (evt_log[i]) begin
      d = evt_log[i][23:0];
      if (evt_log[i][27:24] == code && d[`YNK_ED_PORT] == `YNK_PORT_L &&
          (cls < 0 || d[`YNK_ED_CLS] == 3'(cls)) && (src < 0 || d[`YNK_ED_SRC] == 6'(src)) &&
          (dst < 0 || d[`YNK_ED_DST] == 6'(dst)) &&
          (detail < 0 || d[`YNK_ED_DETAIL] == 6'(detail)))
        return 1;
    end
    return 0;
  endfunction

  always @(posedge clk) cycle <= cycle + 1;

  `include "ynk_ni_bundle.svh"

  function automatic void fail(string msg);
    errors++;
    $display("[%0t] ERROR: %s", $time, msg);
  endfunction

  function automatic bit chance(int percent);
    return ($urandom % 100) < percent;
  endfunction

  always @(posedge clk) begin
    if (evt_valid) begin
      evt_count[evt_code]++;
      evt_log.push_back({evt_code, evt_data});
    end
    if (evt_lost) lost_count++;
  end

  // Reference functions, written from the flit and header layout
  function automatic logic [14:0] route_bundle(int x, int y, bit xy);
    logic [14:0] b;
    b = '0;
    b[`YNK_DIR_N] = (y < MY - 1);
    b[`YNK_DIR_E] = (x < MX - 1);
    b[`YNK_DIR_S] = (y > 0);
    b[`YNK_DIR_W] = (x > 0);
    if (xy) begin
      b[4+`YNK_TURN_EN] = 1;
      b[4+`YNK_TURN_ES] = 1;
      b[4+`YNK_TURN_WN] = 1;
      b[4+`YNK_TURN_WS] = 1;
    end else begin
      b[4+`YNK_TURN_NE] = 1;
      b[4+`YNK_TURN_NW] = 1;
      b[4+`YNK_TURN_SE] = 1;
      b[4+`YNK_TURN_SW] = 1;
    end
    b[14:12] = 3'd7;
    return b;
  endfunction

  // First-hop port by the LBDR equations, 7 when none is permitted
  function automatic logic [2:0] ref_port(logic [14:0] b, int dx, int dy);
    bit np, sp, ep, wp, n, e, s, w;
    logic [3:0] c;
    logic [7:0] r;
    c  = b[3:0];
    r  = b[11:4];
    np = dy > OWN_Y;
    sp = dy < OWN_Y;
    ep = dx > OWN_X;
    wp = dx < OWN_X;
    if (!np && !sp && !ep && !wp) return 3'd4;
    n = c[0] && ((np && !ep && !wp) || (np && ep && r[0]) || (np && wp && r[1]));
    e = c[1] && ((ep && !np && !sp) || (ep && np && r[2]) || (ep && sp && r[3]));
    s = c[2] && ((sp && !ep && !wp) || (sp && ep && r[4]) || (sp && wp && r[5]));
    w = c[3] && ((wp && !np && !sp) || (wp && np && r[6]) || (wp && sp && r[7]));
    if (e) return 3'd1;
    if (w) return 3'd3;
    if (n) return 3'd0;
    if (s) return 3'd2;
    return 3'd7;
  endfunction

  // First-hop port under tree routing, written from the routing rules
  function automatic logic [2:0] ref_tree_port(logic [5:0] n);
    logic [2:0] parent;
    logic [3:0] conn;
    parent = cfg_route[57:55];
    conn = cfg_route[18:15];
    if (n == cfg_route[63:58]) return 3'd4;
    for (int d = 0; d < 4; d++) begin
      if (n >= cfg_route[64+12*d+:6] && n <= cfg_route[70+12*d+:6]) return conn[d] ? 3'(d) : 3'd7;
    end
    if (parent < 4) return conn[parent[1:0]] ? parent : 3'd7;
    return 3'd7;
  endfunction

  function automatic flit_t make_ctrl(int cls, bit head, bit tail, int dx, int dy, int sx, int sy,
                                      bit bcast, logic [2:0] la);
    flit_t f;
    f = '0;
    f[`YNK_RF_CLS] = 3'(cls);
    f[`YNK_RF_HEAD] = head;
    f[`YNK_RF_TAIL] = tail;
    f[`YNK_RF_DST_X] = 3'(dx);
    f[`YNK_RF_DST_Y] = 3'(dy);
    f[`YNK_RF_SRC_X] = 3'(sx);
    f[`YNK_RF_SRC_Y] = 3'(sy);
    f[`YNK_RF_BCAST] = bcast;
    f[`YNK_RF_LA_PORT] = la;
    return f;
  endfunction

  function automatic logic [1:0] payload_beats(flit_t f);
    logic [FW-1:0] p;
    p = f[RF_W-1:CW];
    return p[`YNK_HC_BEATS];
  endfunction

  // Header payload, placed above the control fields
  function automatic flit_t with_header(flit_t f, logic [3:0] op, int nbeats, logic [15:0] tid,
                                        logic [15:0] tuser, logic [5:0] tdest, logic [31:0] k0,
                                        logic [31:0] k1, logic [15:0] stag);
    logic [FW-1:0] p;
    p = '0;
    p[`YNK_HC_OP] = op;
    p[`YNK_HC_BEATS] = 2'(nbeats);
    p[`YNK_HC_TID] = tid;
    p[`YNK_HC_TUSER] = tuser;
    p[`YNK_HC_TDEST] = tdest;
    p[`YNK_HC_KEEP0] = k0;
    p[`YNK_HC_KEEP1] = k1;
    p[`YNK_HC_SNP_TAG] = stag;
    f[RF_W-1:CW] = p;
    return f;
  endfunction

  // Scoreboards
  flit_t exp_inj[NVC][$];
  beat_t exp_out[3][$];
  beat_t exp_local[$];
  int exp_local_min_cycle[$];
  beat_t drv_q[3][$];
  flit_t ej_q[NVC][$];

  // Snoops seen on injection, by tag
  logic [15:0] snoop_tid[int];
  int snoop_seen_cycle[int];
  logic [11:0] snoop_tags[$];
  int last_gen[8];
  logic [15:0] snoop_pending_tid[$];

  // Tile stream drivers
  bit drv_active[3];
  int first_accept_cycle[3];

  always @(posedge clk) begin
    for (int i = 0; i < 3; i++) begin
      if (s_tvalid[i] && s_tready[i]) begin
        void'(drv_q[i].pop_front());
        drv_active[i] = 0;
        first_accept_cycle[i] = cycle;
      end
      if (!drv_active[i] && drv_q[i].size() > 0 && chance(p_valid)) drv_active[i] = 1;
      s_tvalid[i] <= drv_active[i];
      s_beat[i]   <= drv_active[i] ? drv_q[i][0] : '0;
    end
  end

  // Queue one message from the tile and predict what the NI does with it
  function automatic void tile_send(int st, int nbeats, bit hdr_only, logic [15:0] tid,
                                    logic [5:0] tdest, logic [15:0] tuser);
    beat_t b;
    logic [DW-1:0] data[8];
    logic [KW-1:0] keep[8];
    bit bad_len, bad_dest;
    int cls, dx, dy;
    logic [2:0] la;
    flit_t f;
    for (int i = 0; i < nbeats; i++) begin
      data[i] = DW'({$urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom});
      keep[i] = (hdr_only && i == 0) ? '0 : (chance(50) ? '1 : KW'($urandom | 1));
      if (hdr_only && i == 0) data[i] = '0;
      b.data  = data[i];
      b.keep  = keep[i];
      b.last  = (i == nbeats - 1);
      b.tid   = (i == 0) ? tid : 16'hdead;
      b.tdest = (i == 0) ? tdest : 6'h3f;
      b.tuser = (i == 0) ? tuser : 16'hbeef;
      drv_q[st].push_back(b);
    end

    cls = st;
    dx = tdest % MX;
    dy = tdest / MX;
    la = ref_port(cfg_route[29:15], dx, dy);
    bad_len = (nbeats > 2) || (hdr_only && nbeats == 2);
    bad_dest = (st != C_SNP) && (!cfg_member[tdest] || tdest == OWN_TILE || la == 3'd7);
    if (cfg_route[54]) begin
      la = ref_tree_port(ref_num[tdest]);
      bad_dest = (st != C_SNP) && (!cfg_member[tdest] || tdest == OWN_TILE);
    end
    if (bad_len || bad_dest) begin
      b = '0;
      b.last = 1;
      b.tid = tid;
      b.tdest = tdest;
      b.tuser = 16'h4000;
      exp_local.push_back(b);
      exp_local_min_cycle.push_back(0);
      return;
    end

    if (st == C_SNP) begin
      f = make_ctrl(cls, 1, hdr_only, OWN_X, OWN_Y, OWN_X, OWN_Y, 1, 3'd7);
      f = with_header(
          f,
          `YNK_OP_SNOOP,
          hdr_only ? 0 : nbeats,
          16'h0,
          tuser,
          tdest,
          keep[0],
          (nbeats == 2) ? keep[1] : '0,
          16'h0
      );
    end else begin
      f = make_ctrl(cls, 1, hdr_only, dx, dy, OWN_X, OWN_Y, 0, la);
      f = with_header(
          f,
          (st == C_RSP && tuser[15]) ? `YNK_OP_SNOOP_ACK : `YNK_OP_MSG,
          hdr_only ? 0 : nbeats,
          tid,
          tuser,
          tdest,
          hdr_only ? '0 : keep[0],
          (nbeats == 2) ? keep[1] : '0,
          16'h0
      );
    end
    if (st != C_SNP && cfg_route[54]) f[`YNK_RF_DST_NUM] = ref_num[tdest];
    exp_inj[cls].push_back(f);
    if (!hdr_only) begin
      for (int i = 0; i < nbeats; i++) begin
        f = make_ctrl(
            cls,
            0,
            i == nbeats - 1,
            (st == C_SNP) ? OWN_X : dx,
            (st == C_SNP) ? OWN_Y : dy,
            OWN_X,
            OWN_Y,
            st == C_SNP,
            (st == C_SNP) ? 3'd7 : la
        );
        f[CW+:DW] = data[i];
        if (st != C_SNP && cfg_route[54]) f[`YNK_RF_DST_NUM] = ref_num[tdest];
        exp_inj[cls].push_back(f);
      end
    end
    // The snoop's own TID is kept for the completion
    if (st == C_SNP) snoop_pending_tid.push_back(tid);
  endfunction

  // Router model, injection side
  flit_t rtr_vc[NVC][$];

  initial begin
    s_rtr_credit = '0;
    rtr_rx_empty = 1'b1;
  end

  always @(posedge clk) begin
    logic [NVC-1:0] credit;
    bit empty;
    flit_t f, e;
    int c;
    credit = '0;
    // The router masks the port with the NI reset, as the NI valid is not gated
    if (m_rtr_valid && !ni_reset) begin
      f = m_rtr_flit;
      if (m_rtr_req !== ni_bundle(f[`YNK_RF_CTRL_W-1:0])) fail("router request bundle does not match the flit");
      c = f[`YNK_RF_CLS];
      if (rtr_vc[c].size() >= VCD) fail($sformatf("router VC %0d overflow", c));
      rtr_vc[c].push_back(f);
      check_injected(c, f);
    end
    for (int v = 0; v < NVC; v++) begin
      if (rtr_vc[v].size() > 0 && !drain_hold && chance(p_drain)) begin
        void'(rtr_vc[v].pop_front());
        credit[v] = 1;
      end
    end
    empty = 1;
    for (int v = 0; v < NVC; v++) if (rtr_vc[v].size() > 0) empty = 0;
    s_rtr_credit <= credit;
    rtr_rx_empty <= empty;
  end

  function automatic void check_injected(int c, flit_t f);
    flit_t e, mask;
    logic [FW-1:0] p, pmask;
    logic [11:0] tag;
    if (exp_inj[c].size() == 0) begin
      fail($sformatf("unexpected class %0d flit %h", c, f[63:0]));
      return;
    end
    e = exp_inj[c].pop_front();
    mask = '1;
    if (c == C_SNP && f[`YNK_RF_HEAD]) begin
      p = f[RF_W-1:CW];
      pmask = '1;
      pmask[`YNK_HC_TID] = '0;
      pmask[`YNK_HC_SNP_TAG] = '0;
      mask[RF_W-1:CW] = pmask;
      tag = p[`YNK_HC_TID];
      if (p[`YNK_HC_TID] !== {4'd0, tag} || p[`YNK_HC_SNP_TAG] !== {4'd0, tag})
        fail("snoop tag fields differ");
      if (tag[11:8] !== cfg_epoch) fail("snoop tag epoch wrong");
      if (snoop_tid.exists(tag)) fail($sformatf("snoop tag %h reused while live", tag));
      if (last_gen[tag[2:0]] >= 0 && last_gen[tag[2:0]] == tag[7:3])
        fail("snoop slot reused with the same generation");
      last_gen[tag[2:0]] = tag[7:3];
      snoop_tid[tag] = snoop_pending_tid.pop_front();
      snoop_seen_cycle[tag] = cycle;
      snoop_tags.push_back(tag);
    end
    if (FW >= `YNK_STAMP_LSB + `YNK_STAMP_W && f[`YNK_RF_HEAD] &&
        (c == `YNK_CLS_C_REQ || c == `YNK_CLS_C_SNP || c == `YNK_CLS_C_RSP)) begin
      check_stamp(c, f);
      mask[CW+`YNK_STAMP_LSB+:`YNK_STAMP_W] = '0;
    end
    if ((f & mask) !== (e & mask))
      fail($sformatf("class %0d flit mismatch\n  got %h\n  exp %h", c, f, e));
  endfunction

  // Check the injection stamp of a coherence head
  // The head leaves the NI at most two cycles before the router model takes
  // it, so its stamp is the tick of now or of a cycle or two ago.
  function automatic void check_stamp(int c, flit_t f);
    logic [`YNK_STAMP_W-1:0] stamp = f[CW+`YNK_STAMP_LSB+:`YNK_STAMP_W];
    logic [`YNK_STAMP_W-1:0] now_tick = net_time[`YNK_NET_TIME_W-1:`YNK_TICK_SHIFT];
    logic [`YNK_STAMP_W-1:0] then_tick = (net_time - 2'd2) >> `YNK_TICK_SHIFT;
    if (stamp !== now_tick && stamp !== then_tick)
      fail($sformatf("class %0d head stamp %0d, expected tick %0d or %0d", c, stamp, then_tick,
                     now_tick));
  endfunction

  // Router model, ejection side
  int ej_credit [NVC];
  int ej_rr = 0;

  initial begin
    s_rtr_valid = 1'b0;
    s_rtr_flit  = '0;
  end

  always @(posedge clk) begin
    int pick;
    for (int v = 0; v < NVC; v++) begin
      if (m_rtr_credit[v]) ej_credit[v]++;
      if (ej_credit[v] > VCD) fail($sformatf("eject credit %0d above VC_DEPTH", v));
    end
    s_rtr_valid <= 1'b0;
    if (ni_reset) begin
      for (int v = 0; v < NVC; v++) ej_credit[v] = VCD;
    end else if (chance(p_eject)) begin
      pick = -1;
      for (int k = 0; k < NVC; k++) begin
        int v;
        v = (ej_rr + k) % NVC;
        if (pick < 0 && ej_q[v].size() > 0 && ej_credit[v] > 0) pick = v;
      end
      if (pick >= 0) begin
        s_rtr_valid <= 1'b1;
        s_rtr_flit  <= ej_q[pick].pop_front();
        ej_credit[pick]--;
        ej_rr = (pick + 1) % NVC;
      end
    end
  end

  // Queue one packet from the network and predict its delivery
  function automatic void net_send(int cls, int sx, int sy, int nbeats, logic [3:0] op,
                                   logic [15:0] tid, logic [15:0] tuser, bit err_tail);
    flit_t f;
    beat_t b;
    logic [KW-1:0] keep[2];
    logic [DW-1:0] data[2];
    int src;
    src = sy * MX + sx;
    for (int i = 0; i < 2; i++) begin
      keep[i] = KW'({$urandom});
      data[i] = DW'({$urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom});
    end
    f = make_ctrl(cls, 1, nbeats == 0, OWN_X, OWN_Y, sx, sy, cls == C_SNP, 3'd4);
    f = with_header(
        f,
        op,
        nbeats,
        tid,
        tuser,
        6'(OWN_TILE),
        nbeats > 0 ? keep[0] : '0,
        nbeats > 1 ? keep[1] : '0,
        tid
    );
    ej_q[cls].push_back(f);
    for (int i = 0; i < nbeats; i++) begin
      f = make_ctrl(cls, 0, i == nbeats - 1, OWN_X, OWN_Y, sx, sy, cls == C_SNP, 3'd4);
      f[CW+:DW] = data[i];
      if (err_tail && i == nbeats - 1) begin
        f[`YNK_RF_ERR] = 1;
        f[CW+:DW] = '0;
      end
      ej_q[cls].push_back(f);
    end
    if (cls == C_RSP && op == `YNK_OP_SNOOP_ACK) return;
    if (nbeats == 0) begin
      b = '0;
      b.last = 1;
      b.tid = tid;
      b.tdest = 6'(src);
      b.tuser = tuser;
      exp_out[cls].push_back(b);
    end
    for (int i = 0; i < nbeats; i++) begin
      b.data  = data[i];
      b.keep  = keep[i];
      b.last  = (i == nbeats - 1);
      b.tid   = tid;
      b.tdest = 6'(src);
      b.tuser = tuser;
      if (err_tail && i == nbeats - 1) begin
        b.data = '0;
        b.keep = '0;
        b.tuser[14] = 1'b1;
      end
      exp_out[cls].push_back(b);
    end
  endfunction

  // Head and first data flit of a two-beat message, whose tail drain exclude cuts off. With
  // held set the data flit is still buffered at the cut and becomes the error beat.
  function automatic void net_send_cut(int cls, int sx, int sy, logic [15:0] tid, bit held);
    flit_t f;
    beat_t b;
    logic [KW-1:0] keep0;
    logic [DW-1:0] data0;
    keep0 = KW'({$urandom});
    data0 = {$urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom};
    f = make_ctrl(cls, 1, 0, OWN_X, OWN_Y, sx, sy, cls == C_SNP, 3'd4);
    f = with_header(f, `YNK_OP_MSG, 2, tid, 16'h0021, 6'(OWN_TILE), keep0, KW'({$urandom}), tid);
    ej_q[cls].push_back(f);
    f = make_ctrl(cls, 0, 0, OWN_X, OWN_Y, sx, sy, cls == C_SNP, 3'd4);
    f[CW+:DW] = data0;
    ej_q[cls].push_back(f);
    b = '0;
    b.tid = tid;
    b.tdest = 6'(sy * MX + sx);
    b.tuser = 16'h0021;
    if (!held) begin
      b.data = data0;
      b.keep = keep0;
      exp_out[cls].push_back(b);
    end
    b.data = '0;
    b.keep = '0;
    b.last = 1;
    b.tuser[14] = 1'b1;
    exp_out[cls].push_back(b);
  endfunction

  // Snoop ack from another tile, as the network delivers it
  function automatic void net_ack(int src, logic [15:0] tag);
    net_send(C_RSP, src % MX, src / MX, 0, `YNK_OP_SNOOP_ACK, tag, 16'h8000, 0);
  endfunction

  // Tile stream monitors
  bit crsp_in_net;

  initial m_tready = '0;

  always @(posedge clk) begin
    beat_t b, e;
    int hit;
    for (int i = 0; i < 3; i++) begin
      if (m_tvalid[i] && m_tready[i]) begin
        b = m_beat[i];
        if (i == C_RSP && !crsp_in_net) begin
          // Local responses and network messages meet at message boundaries
          hit = -1;
          for (int k = 0; k < exp_local.size(); k++) if (hit < 0 && exp_local[k] === b) hit = k;
          if (hit >= 0) begin
            if (cycle < exp_local_min_cycle[hit])
              fail($sformatf("local response tid %h too early", b.tid));
            exp_local.delete(hit);
            exp_local_min_cycle.delete(hit);
            continue;
          end
          crsp_in_net = !b.last;
        end else if (i == C_RSP) begin
          crsp_in_net = !b.last;
        end
        if (exp_out[i].size() == 0) begin
          fail($sformatf("unexpected beat on stream %0d tid %h tuser %h", i, b.tid, b.tuser));
        end else begin
          e = exp_out[i].pop_front();
          if (b !== e)
            fail($sformatf(
                 "stream %0d beat mismatch: got tid %h tdest %h tuser %h keep %h last %b, exp tid %h tdest %h tuser %h keep %h last %b",
                 i,
                 b.tid,
                 b.tdest,
                 b.tuser,
                 b.keep,
                 b.last,
                 e.tid,
                 e.tdest,
                 e.tuser,
                 e.keep,
                 e.last
                 ));
        end
      end
    end
    for (int i = 0; i < 3; i++) m_tready[i] <= chance(p_tready);
  end

  // Test helpers
  function automatic bit all_done();
    for (int i = 0; i < 3; i++) if (drv_q[i].size() > 0 || exp_out[i].size() > 0) return 0;
    for (int v = 0; v < NVC; v++) if (exp_inj[v].size() > 0 || ej_q[v].size() > 0) return 0;
    if (exp_local.size() > 0) return 0;
    return 1;
  endfunction

  task automatic wait_done(int limit);
    int n;
    n = 0;
    while (!all_done() && n < limit) begin
      @(posedge clk);
      n++;
    end
    if (!all_done()) begin
      fail($sformatf("traffic did not finish in %0d cycles", limit));
      for (int i = 0; i < 3; i++)
      $display("  stream %0d: drive %0d expect %0d", i, drv_q[i].size(), exp_out[i].size());
      for (int v = 0; v < NVC; v++)
      $display("  class %0d: inject %0d eject %0d", v, exp_inj[v].size(), ej_q[v].size());
      $display("  local %0d", exp_local.size());
    end
    repeat (10) @(posedge clk);
  endtask

  task automatic flush_all();
    for (int i = 0; i < 3; i++) begin
      drv_q[i].delete();
      exp_out[i].delete();
      drv_active[i] = 0;
    end
    for (int v = 0; v < NVC; v++) begin
      exp_inj[v].delete();
      ej_q[v].delete();
    end
    exp_local.delete();
    exp_local_min_cycle.delete();
    snoop_pending_tid.delete();
    // Generations restart with the reset
    for (int i = 0; i < 8; i++) last_gen[i] = -1;
  endtask

  function automatic logic [5:0] rand_member();
    int t;
    do t = $urandom % NT; while (!cfg_member[t] || t == OWN_TILE);
    return 6'(t);
  endfunction

  function automatic logic [5:0] rand_outsider();
    int t;
    do t = $urandom % NT; while (cfg_member[t]);
    return 6'(t);
  endfunction

  // Send acks from every other member for one snoop tag
  function automatic void ack_all(logic [11:0] tag, int skip);
    int n;
    n = 0;
    for (int t = 0; t < NT; t++) begin
      if (cfg_member[t] && t != OWN_TILE) begin
        if (n >= skip) net_ack(t, {4'd0, tag});
        n++;
      end
    end
  endfunction

  function automatic void expect_completion(logic [11:0] tag, bit timeout, int min_cycle);
    beat_t b;
    b = '0;
    b.last = 1;
    b.tid = snoop_tid[tag];
    b.tdest = 6'(OWN_TILE);
    b.tuser = timeout ? 16'hc000 : 16'h8000;
    exp_local.push_back(b);
    exp_local_min_cycle.push_back(min_cycle);
  endfunction

  task automatic wait_snoops(int n, int limit);
    int k;
    k = 0;
    while (snoop_tags.size() < n && k < limit) begin
      @(posedge clk);
      k++;
    end
    if (snoop_tags.size() < n)
      fail($sformatf("only %0d of %0d snoops injected", snoop_tags.size(), n));
  endtask

  function automatic int member_count();
    int n;
    n = 0;
    for (int t = 0; t < NT; t++) if (cfg_member[t] && t != OWN_TILE) n++;
    return n;
  endfunction

  // Ack every new snoop while enabled
  bit auto_ack = 0;
  int auto_ack_idx = 0;

  always @(posedge clk) begin
    if (auto_ack) begin
      while (auto_ack_idx < snoop_tags.size()) begin
        ack_all(snoop_tags[auto_ack_idx], 0);
        expect_completion(snoop_tags[auto_ack_idx], 0, cycle);
        auto_ack_idx++;
      end
    end else begin
      auto_ack_idx = snoop_tags.size();
    end
  end

  // Tests
  `include "ynk_unit_results.svh"

  task automatic report(string name, int err_before);
    count_test(name, errors - err_before);
  endtask

  // Record the order of C_RSP messages while armed
  bit order_armed = 0;
  logic [15:0] order_tid[$];
  always @(posedge clk) begin
    if (order_armed && m_tvalid[C_RSP] && m_tready[C_RSP]) order_tid.push_back(m_beat[C_RSP].tid);
  end

  // First network and local messages that meet after reset
  task automatic t_local_order();
    int e;
    logic [5:0] src;
    flit_t f;
    e = errors;
    src = rand_member();
    order_tid.delete();
    order_armed = 1;

    // Hold the C_RSP egress inside a snoop ack that carries a data flit
    f = make_ctrl(C_RSP, 1, 0, OWN_X, OWN_Y, src % MX, src / MX, 0, 3'd4);
    f = with_header(f, `YNK_OP_SNOOP_ACK, 1, 16'h0fff, 16'h8000, 6'(OWN_TILE), '1, '0, 16'h0fff);
    ej_q[C_RSP].push_back(f);
    repeat (20) @(posedge clk);

    // Queue a rejection behind it
    tile_send(C_REQ, 1, 0, 16'h7101, rand_outsider(), 16'h0);
    repeat (40) @(posedge clk);

    // Close the ack and send a network message right behind it
    f = make_ctrl(C_RSP, 0, 1, OWN_X, OWN_Y, src % MX, src / MX, 0, 3'd4);
    ej_q[C_RSP].push_back(f);
    net_send(C_RSP, src % MX, src / MX, 0, `YNK_OP_MSG, 16'h7102, 16'h0, 0);
    wait_done(2000);
    order_armed = 0;
    if (order_tid.size() != 2 || order_tid[0] != 16'h7102)
      fail($sformatf("C_RSP order after reset: %0d messages, first tid %h, network 7102 expected",
                     order_tid.size(), order_tid.size() > 0 ? order_tid[0] : 16'h0));
    report("network message ahead of a local one after reset", e);
  endtask

  task automatic t_unicast();
    int e;
    e = errors;
    for (int n = 0; n < 400; n++) begin
      int st, kind;
      st   = chance(50) ? C_REQ : C_RSP;
      kind = $urandom % 3;
      tile_send(st, kind == 0 ? 1 : (kind == 1 ? 2 : 1), kind == 2, 16'(n), rand_member(),
                16'($urandom & 16'h3fff));
    end
    wait_done(4000);
    report("unicast one-beat, two-beat and header-only", e);
  endtask

  task automatic t_delivery();
    int e;
    e = errors;
    for (int n = 0; n < 400; n++) begin
      int cls, src;
      cls = $urandom % 3;
      src = rand_member();
      net_send(cls, src % MX, src / MX, $urandom % 3, cls == C_SNP ? `YNK_OP_SNOOP : `YNK_OP_MSG,
               16'($urandom), 16'($urandom & 16'h3fff), 0);
    end
    wait_done(4000);
    report("delivery to the tile", e);
  endtask

  task automatic t_reject();
    int lost;
    int e, rej;
    logic [5:0] outsider;
    e = errors;
    lost = lost_count;
    rej = evt_count[`YNK_EVT_MSG_REJECT];
    evt_log.delete();
    outsider = rand_outsider();
    tile_send(C_REQ, 1, 0, 16'h0101, outsider, 16'h0);
    tile_send(C_REQ, 3, 0, 16'h0102, 6'd5, 16'h0);
    tile_send(C_RSP, 2, 1, 16'h0103, rand_member(), 16'h0);
    tile_send(C_REQ, 1, 0, 16'h0104, 6'(OWN_TILE), 16'h0);
    tile_send(C_RSP, 4, 0, 16'h0105, rand_outsider(), 16'h0);
    tile_send(C_SNP, 3, 0, 16'h0106, 6'd0, 16'h0);
    tile_send(C_REQ, 2, 0, 16'h0107, rand_member(), 16'h0);
    wait_done(2000);
    if (evt_count[`YNK_EVT_MSG_REJECT] - rej + lost_count - lost < 6)
      fail($sformatf("%0d reject events, expected 6", evt_count[`YNK_EVT_MSG_REJECT] - rej));
    if (!find_event(`YNK_EVT_MSG_REJECT, C_REQ, OWN_TILE, outsider, 2))
      fail("destination reject event fields wrong");
    if (!find_event(`YNK_EVT_MSG_REJECT, C_REQ, OWN_TILE, 5, 1))
      fail("length reject event fields wrong");
    report("rejection of non-member, self, long and bad header-only messages", e);
  endtask

  // Messages of five to eight beats, past where the beat count stops
  task automatic t_reject_long();
    int e, rej;
    logic [5:0] dest[3];
    int beats[3];
    e = errors;
    beats = '{5, 6, 8};
    for (int st = 0; st < 3; st++) begin
      rej = evt_count[`YNK_EVT_MSG_REJECT];
      evt_log.delete();
      dest[st] = (st == C_SNP) ? 6'd0 : rand_member();
      tile_send(st, beats[st], 0, 16'h0200 + 16'(st), dest[st], 16'h0);
      if (st != C_SNP) tile_send(st, 2, 0, 16'h0210 + 16'(st), rand_member(), 16'h0);
      wait_done(2000);
      if (evt_count[`YNK_EVT_MSG_REJECT] - rej != 1)
        fail($sformatf("class %0d: %0d reject events for a %0d-beat message, expected 1", st,
                       evt_count[`YNK_EVT_MSG_REJECT] - rej, beats[st]));
      if (!find_event(`YNK_EVT_MSG_REJECT, st, OWN_TILE, dest[st], 1))
        fail($sformatf("class %0d: length reject event fields wrong", st));
    end
    report("rejection of five-, six- and eight-beat messages", e);
  endtask

  task automatic t_snoop();
    int e, base;
    e = errors;
    base = snoop_tags.size();
    for (int n = 0; n < 12; n++)
      tile_send(C_SNP, $urandom % 2 + 1, 0, 16'h2000 + 16'(n), 6'd0, 16'($urandom & 16'h3fff));
    // Slots run out at eight, so ack as tags appear
    for (int n = 0; n < 12; n++) begin
      logic [11:0] tag;
      wait_snoops(base + n + 1, 3000);
      if (snoop_tags.size() <= base + n) break;
      tag = snoop_tags[base+n];
      repeat ($urandom % 20) @(posedge clk);
      ack_all(tag, 0);
      expect_completion(tag, 0, cycle);
    end
    wait_done(6000);
    snoop_tid.delete();
    report("snoop broadcast and completion", e);
  endtask

  task automatic t_snoop_timeout();
    int lost;
    int e, base, stale;
    logic [11:0] tag;
    e = errors;
    lost = lost_count;
    base = snoop_tags.size();
    stale = evt_count[`YNK_EVT_STALE_ACK];
    cfg_timeouts[31:16] = 16'd6;
    tile_send(C_SNP, 1, 1, 16'h3001, 6'd0, 16'h0);
    wait_snoops(base + 1, 1000);
    tag = snoop_tags[base];
    repeat (4) @(posedge clk);
    if (idle[C_SNP]) fail("C_SNP idle with a snoop waiting for acks");
    ack_all(tag, 3);
    expect_completion(tag, 1, snoop_seen_cycle[tag] + 6 * 16 - 2);
    wait_done(2000);
    if (!idle[C_SNP]) fail("C_SNP not idle after the completion");
    // Acks after the timeout find no live snoop
    ack_all(tag, 0);
    ack_all(tag, member_count() - 3);
    wait_done(2000);
    if (evt_count[`YNK_EVT_STALE_ACK] - stale + lost_count - lost == 0)
      fail("late acks not logged");
    cfg_timeouts[31:16] = 16'd256;
    snoop_tid.delete();
    report("snoop timeout", e);
  endtask

  task automatic t_stale_ack();
    int e, base, stale;
    logic [11:0] tag, bad;
    e = errors;
    base = snoop_tags.size();
    stale = evt_count[`YNK_EVT_STALE_ACK];
    evt_log.delete();
    tile_send(C_SNP, 1, 1, 16'h4001, 6'd0, 16'h0);
    wait_snoops(base + 1, 1000);
    tag = snoop_tags[base];
    // Wrong generation, wrong epoch, then the real acks
    bad = tag;
    bad[7:3] = bad[7:3] + 5'd1;
    net_ack(9, {4'd0, bad});
    bad = tag;
    bad[11:8] = bad[11:8] + 4'd1;
    net_ack(rand_member(), {4'd0, bad});
    net_ack(rand_member(), {4'h1, tag});
    wait_done(500);
    if (evt_count[`YNK_EVT_STALE_ACK] - stale != 3)
      fail($sformatf("%0d stale ack events, expected 3", evt_count[`YNK_EVT_STALE_ACK] - stale));
    if (!find_event(`YNK_EVT_STALE_ACK, C_RSP, 9, OWN_TILE, tag[2:0]))
      fail("stale ack event fields wrong");
    ack_all(tag, 0);
    expect_completion(tag, 0, cycle);
    wait_done(2000);
    snoop_tid.delete();
    report("stale snoop acks dropped and logged", e);
  endtask

  task automatic t_truncated();
    int e, trunc;
    e = errors;
    trunc = evt_count[`YNK_EVT_TRUNCATED];
    evt_log.delete();
    net_send(C_REQ, 1, 1, 2, `YNK_OP_MSG, 16'h5001, 16'h0012, 1);
    net_send(C_RSP, 0, 0, 1, `YNK_OP_MSG, 16'h5002, 16'h0034, 1);
    net_send(C_REQ, 3, 2, 1, `YNK_OP_MSG, 16'h5003, 16'h0056, 0);
    wait_done(1000);
    if (evt_count[`YNK_EVT_TRUNCATED] - trunc != 2) fail("truncated packets not logged");
    if (!find_event(`YNK_EVT_TRUNCATED, C_REQ, 1 * MX + 1, OWN_TILE, 0))
      fail("truncated event fields wrong");
    report("truncated packets closed with the error flag", e);
  endtask

  task automatic t_backpressure();
    int e;
    e = errors;
    p_valid = 40;
    p_tready = 30;
    p_drain = 25;
    p_eject = 50;
    auto_ack = 1;
    for (int n = 0; n < 1500; n++) begin
      int kind, src;
      kind = $urandom % 6;
      case (kind)
        0: tile_send(C_REQ, $urandom % 2 + 1, 0, 16'(n), rand_member(), 16'(n & 16'h3fff));
        1: tile_send(C_RSP, 1, chance(50), 16'(n), rand_member(), 16'(n & 16'h3fff));
        2, 3: begin
          src = rand_member();
          net_send($urandom % 3, src % MX, src / MX, $urandom % 3, `YNK_OP_MSG, 16'(n),
                   16'(n & 16'h3fff), 0);
        end
        4: tile_send(C_SNP, $urandom % 2 + 1, chance(30), 16'(n), 6'd0, 16'(n & 16'h3fff));
        default: tile_send(C_REQ, 1, 1, 16'(n), rand_member(), 16'(n & 16'h3fff));
      endcase
      if (chance(2)) tile_send(C_REQ, 3, 0, 16'(n), rand_member(), 16'h0);
    end
    wait_done(60000);
    auto_ack = 0;
    snoop_tid.delete();
    p_valid  = 100;
    p_tready = 100;
    p_drain  = 100;
    p_eject  = 100;
    report("back-pressure on every stream and on credits", e);
  endtask

  task automatic t_event_lost();
    int e, lost, trunc;
    e = errors;
    lost = lost_count;
    trunc = evt_count[`YNK_EVT_TRUNCATED];
    // Truncate two classes in lockstep behind a stalled tile
    p_tready = 0;
    net_send(C_REQ, 1, 0, 0, `YNK_OP_MSG, 16'h5100, 16'h0, 0);
    net_send(C_SNP, 1, 0, 0, `YNK_OP_SNOOP, 16'h5100, 16'h0, 0);
    net_send(C_REQ, 1, 0, 1, `YNK_OP_MSG, 16'h5101, 16'h0, 1);
    net_send(C_SNP, 1, 0, 1, `YNK_OP_SNOOP, 16'h5102, 16'h0, 1);
    repeat (20) @(posedge clk);
    p_tready = 100;
    wait_done(500);
    if (lost_count == lost) fail("two events in one cycle did not raise evt_lost");
    if (evt_count[`YNK_EVT_TRUNCATED] - trunc != 1) fail("expected exactly one event kept");
    report("two events in one cycle raise evt_lost", e);
  endtask

  task automatic t_throughput();
    int e, first, last, flits;
    e = errors;
    for (int n = 0; n < 60; n++) tile_send(C_REQ, 2, 0, 16'(n), rand_member(), 16'(n));
    for (int n = 0; n < 60; n++) tile_send(C_RSP, 1, 1, 16'(n), rand_member(), 16'(n));
    first = -1;
    flits = 0;
    while (!all_done()) begin
      @(posedge clk);
      if (m_rtr_valid) begin
        if (first < 0) first = cycle;
        last = cycle;
        flits++;
      end
    end
    $display("  %0d flits in %0d cycles", flits, last - first + 1);
    if (last - first + 1 > flits + 4) fail("injection below one flit per cycle");
    repeat (10) @(posedge clk);
    report("injection at one flit per cycle", e);
  endtask

  task automatic t_block_reset();
    int e, start_cycle;
    e = errors;
    p_drain = 50;
    for (int n = 0; n < 30; n++) tile_send(C_REQ, 2, 0, 16'(n), rand_member(), 16'(n));
    for (int n = 0; n < 30; n++) begin
      int src;
      src = rand_member();
      net_send(C_REQ, src % MX, src / MX, 2, `YNK_OP_MSG, 16'(n), 16'(n), 0);
    end
    repeat (25) @(posedge clk);
    // Block reset clears the router model as well
    rst_n <= 1'b0;
    init_done <= 1'b0;
    @(posedge clk);
    flush_all();
    for (int v = 0; v < NVC; v++) rtr_vc[v].delete();
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    for (int k = 0; k < 10; k++) begin
      @(posedge clk);
      if (s_tready != 3'b000) fail("ready high before init_done");
    end
    // The beat waits during start-up and is taken in the first cycle after it
    p_valid = 100;
    tile_send(C_REQ, 1, 0, 16'h0d01, rand_member(), 16'h0);
    repeat (3) @(posedge clk);
    init_done <= 1'b1;
    start_cycle = cycle + 1;
    first_accept_cycle[0] = -1;
    repeat (2) @(posedge clk);
    if (first_accept_cycle[0] != start_cycle)
      fail($sformatf(
           "first beat accepted at cycle %0d, start-up ended at %0d",
           first_accept_cycle[0],
           start_cycle
           ));
    wait_done(2000);
    p_drain = 100;
    report("block reset in mid-traffic", e);
  endtask

  // Drain exclude cuts a packet with its last flit buffered, then one already read
  task automatic t_drain_exclude();
    int e, trunc;
    e = errors;
    trunc = evt_count[`YNK_EVT_TRUNCATED];
    p_tready = 0;
    net_send(C_REQ, 2, 1, 0, `YNK_OP_MSG, 16'h6000, 16'h0011, 0);
    net_send_cut(C_REQ, 1, 0, 16'h6001, 1);
    while (ej_q[C_REQ].size() > 0) @(posedge clk);
    repeat (4) @(posedge clk);
    drain_exclude <= 1'b1;
    repeat (6) @(posedge clk);
    drain_exclude <= 1'b0;
    p_tready = 100;
    wait_done(1000);

    net_send_cut(C_REQ, 0, 1, 16'h6002, 0);
    while (ej_q[C_REQ].size() > 0) @(posedge clk);
    repeat (8) @(posedge clk);
    drain_exclude <= 1'b1;
    repeat (6) @(posedge clk);
    drain_exclude <= 1'b0;
    wait_done(1000);

    net_send(C_REQ, 1, 1, 2, `YNK_OP_MSG, 16'h6003, 16'h0012, 0);
    wait_done(1000);
    if (evt_count[`YNK_EVT_TRUNCATED] - trunc != 2) fail("cut packets not logged as TRUNCATED");
    report("packets cut by drain exclude closed with the error flag", e);
  endtask

  task automatic t_eject_pressure();
    int e;
    e = errors;
    p_tready = 10;
    for (int n = 0; n < 60; n++) begin
      int src;
      src = rand_member();
      net_send($urandom % 3, src % MX, src / MX, $urandom % 3, `YNK_OP_MSG, 16'(n), 16'(n), 0);
    end
    wait_done(20000);
    p_tready = 100;
    report("eject buffers full behind a slow tile", e);
  endtask

  task automatic t_stop();
    int e, heads_after, k;
    bit open;
    e = errors;
    p_drain = 50;
    for (int n = 0; n < 40; n++)
      tile_send(C_REQ, $urandom % 2 + 1, 0, 16'h7000 + 16'(n), rand_member(), 16'(n));
    // Stop just after a three-flit C_REQ head leaves, so its tail must still follow
    k = 0;
    do begin
      @(posedge clk);
      k++;
    end while (!(m_rtr_valid && m_rtr_flit[`YNK_RF_CLS] == 3'(C_REQ) && m_rtr_flit[`YNK_RF_HEAD] &&
                 payload_beats(
        m_rtr_flit
    ) == 2'd2) && k < 1000);
    if (k >= 1000) fail("no three-flit C_REQ packet seen");
    cfg_stop[C_REQ] <= 1'b1;
    open = 1;
    heads_after = 0;
    for (k = 0; k < 100; k++) begin
      @(posedge clk);
      if (m_rtr_valid && m_rtr_flit[`YNK_RF_CLS] == 3'(C_REQ)) begin
        if (m_rtr_flit[`YNK_RF_HEAD] && k > 0) heads_after++;
        open = !m_rtr_flit[`YNK_RF_TAIL];
      end
    end
    if (heads_after != 0) fail($sformatf("%0d C_REQ packets started while stopped", heads_after));
    if (open) fail("C_REQ packet left open by the stop");
    if (!idle[C_REQ]) fail("C_REQ not idle while stopped with messages held");
    if (drv_q[C_REQ].size() == 0 && exp_inj[C_REQ].size() == 0) fail("stop held no message");
    cfg_stop[C_REQ] <= 1'b0;
    wait_done(4000);
    p_drain = 100;
    report("stop at packet boundaries", e);
  endtask

  task automatic t_stop_snoop();
    int e, base, heads;
    e = errors;
    base = snoop_tags.size();
    cfg_stop[C_SNP] <= 1'b1;
    cfg_stop[C_RSP] <= 1'b1;
    @(posedge clk);
    // Snoops and responses wait while their classes are stopped
    for (int n = 0; n < 3; n++) tile_send(C_SNP, 1, 0, 16'hf000 + 16'(n), 6'd0, 16'h0);
    for (int n = 0; n < 3; n++) tile_send(C_RSP, 2, 0, 16'hf100 + 16'(n), rand_member(), 16'h0);
    heads = 0;
    for (int k = 0; k < 60; k++) begin
      @(posedge clk);
      if (m_rtr_valid && m_rtr_flit[`YNK_RF_HEAD]) heads++;
    end
    if (heads != 0) fail($sformatf("%0d packets started on stopped classes", heads));
    if (!idle[C_SNP] || !idle[C_RSP]) fail("stopped classes not idle");
    auto_ack = 1;
    cfg_stop[C_SNP] <= 1'b0;
    cfg_stop[C_RSP] <= 1'b0;
    wait_done(2000);
    auto_ack = 0;
    snoop_tid.delete();
    report("stop of C_SNP and C_RSP", e);
  endtask

  task automatic t_tile_reset();
    int e, k, rst_cycle;
    bit early;
    e = errors;
    p_drain = 30;
    p_tready = 50;
    // Traffic of every kind, with snoops left waiting for acks
    for (int n = 0; n < 40; n++) begin
      int src;
      src = rand_member();
      tile_send(C_REQ, $urandom % 2 + 1, 0, 16'h8000 + 16'(n), rand_member(), 16'(n));
      net_send($urandom % 3, src % MX, src / MX, $urandom % 3, `YNK_OP_MSG, 16'(n), 16'(n), 0);
      if (n % 8 == 0) tile_send(C_SNP, 2, 0, 16'h8200 + 16'(n), 6'd0, 16'h0);
    end
    repeat (30) @(posedge clk);
    // Reset in mid-traffic, holding the router input so it drains late
    drain_hold = 1;
    repeat (10) @(posedge clk);
    tile_rst_n <= 1'b0;
    @(posedge clk);
    flush_all();
    for (k = 0; k < 8; k++) begin
      @(posedge clk);
      if (s_tready != 3'b000) fail("ready high during tile reset");
      if (!ni_reset) fail("ni_reset low during tile reset");
      // Offer a message during reset so it is taken in the first cycle after
      if (k == 4) begin
        p_valid = 100;
        tile_send(C_REQ, 1, 0, 16'h8100, rand_member(), 16'h0);
      end
    end
    tile_rst_n <= 1'b1;
    rst_cycle = cycle + 1;
    first_accept_cycle[0] = -1;
    @(posedge clk);
    @(posedge clk);
    if (first_accept_cycle[0] != rst_cycle)
      fail($sformatf(
           "first beat accepted at cycle %0d, reset ended at %0d", first_accept_cycle[0], rst_cycle
           ));
    // No injection until the router input is empty
    early = 0;
    for (k = 0; k < 30; k++) begin
      @(posedge clk);
      if (m_rtr_valid) early = 1;
    end
    if (early) fail("flit injected before the router input drained");
    drain_hold = 0;
    wait_done(4000);
    // Every part works again after the reset
    snoop_tid.delete();
    auto_ack = 1;
    for (int n = 0; n < 40; n++) begin
      int src;
      src = rand_member();
      tile_send(C_RSP, $urandom % 2 + 1, 0, 16'h8300 + 16'(n), rand_member(), 16'(n));
      net_send($urandom % 3, src % MX, src / MX, $urandom % 3, `YNK_OP_MSG, 16'(n), 16'(n), 0);
      if (n % 8 == 0) tile_send(C_SNP, 1, 0, 16'h8400 + 16'(n), 6'd0, 16'h0);
    end
    wait_done(4000);
    auto_ack = 0;
    snoop_tid.delete();
    p_drain  = 100;
    p_tready = 100;
    report("tile reset in mid-traffic and first-cycle access", e);
  endtask

  task automatic t_reset_snoop();
    int lost;
    int e, base, stale;
    logic [11:0] old_tag, new_tag;
    e = errors;
    lost = lost_count;
    // Start from a reset so both snoops get slot 0 generation 0
    tile_rst_n <= 1'b0;
    repeat (3) @(posedge clk);
    tile_rst_n <= 1'b1;
    repeat (3) @(posedge clk);
    flush_all();
    base = snoop_tags.size();
    tile_send(C_SNP, 1, 1, 16'he001, 6'd0, 16'h0);
    wait_snoops(base + 1, 1000);
    old_tag = snoop_tags[base];
    // Reset with the snoop outstanding, the node advances the epoch
    tile_rst_n <= 1'b0;
    @(posedge clk);
    flush_all();
    snoop_tid.delete();
    for (int i = 0; i < 8; i++) last_gen[i] = -1;
    cfg_epoch <= cfg_epoch + 4'd1;
    repeat (4) @(posedge clk);
    tile_rst_n <= 1'b1;
    repeat (3) @(posedge clk);
    tile_send(C_SNP, 1, 1, 16'he002, 6'd0, 16'h0);
    wait_snoops(base + 2, 1000);
    new_tag = snoop_tags[base+1];
    if (new_tag[7:0] != old_tag[7:0] || new_tag[11:8] == old_tag[11:8])
      fail("new snoop tag differs from the old one in more than its epoch");
    stale = evt_count[`YNK_EVT_STALE_ACK];
    ack_all(old_tag, 0);
    wait_done(1000);
    if (evt_count[`YNK_EVT_STALE_ACK] - stale + lost_count - lost < member_count())
      fail("acks from before the reset were not all dropped");
    ack_all(new_tag, 0);
    expect_completion(new_tag, 0, cycle);
    wait_done(1000);
    snoop_tid.delete();
    report("snoop acks from before a tile reset are stale", e);
  endtask

  task automatic t_credit_reload();
    int e, sent, k;
    e = errors;
    // Fill the router input, then reset with the credits still out
    drain_hold = 1;
    for (int n = 0; n < 2; n++) tile_send(C_REQ, 2, 0, 16'h9000 + 16'(n), rand_member(), 16'(n));
    repeat (30) @(posedge clk);
    tile_rst_n <= 1'b0;
    @(posedge clk);
    flush_all();
    repeat (4) @(posedge clk);
    tile_rst_n <= 1'b1;
    repeat (5) @(posedge clk);
    // Drain the old flits, their credits must be ignored
    drain_hold = 0;
    k = 0;
    while (!rtr_rx_empty && k < 100) begin
      @(posedge clk);
      k++;
    end
    drain_hold = 1;
    for (int n = 0; n < 4; n++) tile_send(C_REQ, 2, 0, 16'h9100 + 16'(n), rand_member(), 16'(n));
    sent = 0;
    for (k = 0; k < 60; k++) begin
      @(posedge clk);
      if (m_rtr_valid) sent++;
    end
    if (sent != VCD) fail($sformatf("%0d flits sent on a full reload, expected %0d", sent, VCD));
    drain_hold = 0;
    wait_done(2000);
    report("credit reload after reset", e);
  endtask

  task automatic t_fused();
    int e;
    e = errors;
    fuse = 1'b1;
    repeat (2) @(posedge clk);
    for (int k = 0; k < 5; k++) begin
      @(posedge clk);
      if (s_tready != 3'b000) fail("ready high while fused");
      if (!ni_reset) fail("ni_reset low while fused");
      if (idle != '1) fail("fused NI not idle");
    end
    fuse = 1'b0;
    repeat (5) @(posedge clk);
    tile_send(C_REQ, 1, 0, 16'ha001, rand_member(), 16'h0);
    wait_done(500);
    report("fused tile held in reset", e);
  endtask

  task automatic t_yx_route();
    int e;
    e = errors;
    cfg_route[29:15] = route_bundle(OWN_X, OWN_Y, 0);
    for (int n = 0; n < 20; n++) tile_send(C_REQ, 1, 0, 16'hb000 + 16'(n), rand_member(), 16'(n));
    wait_done(2000);
    cfg_route[29:15] = route_bundle(OWN_X, OWN_Y, 1);
    report("first-hop port from a second route bundle", e);
  endtask

  task automatic t_no_route();
    int e;
    e = errors;
    // Close the east link, east members become unroutable
    cfg_route[15+`YNK_DIR_E] = 1'b0;
    repeat (2) @(posedge clk);
    for (int n = 0; n < 20; n++) tile_send(C_REQ, 1, 0, 16'hb100 + 16'(n), rand_member(), 16'(n));
    tile_send(C_RSP, 1, 0, 16'hb1ff, 6'(OWN_Y * MX + OWN_X + 1), 16'h0);
    wait_done(2000);
    cfg_route[15+`YNK_DIR_E] = 1'b1;
    repeat (2) @(posedge clk);
    report("destination without a first-hop port rejected", e);
  endtask

  task automatic t_lonely_snoop();
    int e;
    logic [NT-1:0] saved;
    beat_t b;
    e = errors;
    saved = cfg_member;
    cfg_member = '0;
    cfg_member[OWN_TILE] = 1'b1;
    repeat (4) @(posedge clk);
    drv_q[C_SNP].push_back('{data: '0, keep: '0, last: 1, tid: 16'hc001, tdest: 6'd0,
                           tuser: 16'h0});
    b = '0;
    b.last = 1;
    b.tid = 16'hc001;
    b.tdest = 6'(OWN_TILE);
    b.tuser = 16'h8000;
    exp_local.push_back(b);
    exp_local_min_cycle.push_back(0);
    wait_done(500);
    cfg_member = saved;
    repeat (4) @(posedge clk);
    report("snoop in a one-tile partition completes at once", e);
  endtask

  // A link that fails while a message is half injected takes away the first-hop port of its
  // destination. The message must still leave whole, and later messages to that side are
  // rejected at their head.
  task automatic t_link_cut();
    int e, k;
    logic [5:0] east, west;
    e = errors;
    east = 6'(OWN_Y * MX + OWN_X + 1);
    west = 6'(OWN_Y * MX + OWN_X - 1);

    // Hold the credits so that the second message stops after its first data flit
    drain_hold = 1;
    tile_send(C_REQ, 2, 0, 16'hb401, east, 16'h1);
    tile_send(C_REQ, 2, 0, 16'hb402, east, 16'h2);
    k = 0;
    while (exp_inj[C_REQ].size() > 1 && k < 200) begin
      @(posedge clk);
      k++;
    end
    if (exp_inj[C_REQ].size() != 1) fail("second message not stopped before its tail");

    // Fail the east link, the tail then carries the first-hop port of the new bits
    cfg_route[15+`YNK_DIR_E] = 1'b0;
    exp_inj[C_REQ][0][`YNK_RF_LA_PORT] = ref_port(cfg_route[29:15], int'(east) % MX,
                                                  int'(east) / MX);
    repeat (10) @(posedge clk);
    tile_send(C_REQ, 1, 0, 16'hb403, east, 16'h3);
    tile_send(C_REQ, 1, 0, 16'hb404, west, 16'h4);
    repeat (10) @(posedge clk);
    drain_hold = 0;
    wait_done(2000);
    cfg_route[15+`YNK_DIR_E] = 1'b1;
    repeat (2) @(posedge clk);
    report("message half injected when its link fails leaves whole", e);
  endtask

  // Send acks for one snoop from the first count members of a mask, other than the own tile
  function automatic void ack_from(logic [NT-1:0] mask, logic [11:0] tag, int first, int count);
    int n;
    n = 0;
    for (int t = 0; t < NT; t++) begin
      if (mask[t] && t != OWN_TILE) begin
        if (n >= first && n < first + count) net_ack(t, {4'd0, tag});
        n++;
      end
    end
  endfunction

  // A snoop is counted against the member mask in force when its head is injected. One
  // injected before a repartition keeps its count after the mask shrinks, and one held by
  // the stop across the change is counted against the new mask when the stop is released.
  task automatic t_snoop_repartition();
    int e, base, old_count, new_count;
    logic [NT-1:0] saved, shrunk;
    logic [11:0] first, held;
    e = errors;
    base = snoop_tags.size();
    saved = cfg_member;
    shrunk = '0;
    for (int t = 0; t < NT; t++) if (saved[t] && (t / MX) < 2) shrunk[t] = 1'b1;
    old_count = member_count();

    // Inject one snoop under the old mask and ack it in part
    tile_send(C_SNP, 1, 0, 16'hb001, 6'd0, 16'h0);
    wait_snoops(base + 1, 1000);
    first = snoop_tags[base];
    ack_from(saved, first, 0, old_count - 2);

    // Hold a second one at the stop and shrink the partition under it
    cfg_stop[C_SNP] <= 1'b1;
    @(posedge clk);
    tile_send(C_SNP, 2, 0, 16'hb002, 6'd0, 16'h0);
    repeat (20) @(posedge clk);
    cfg_member = shrunk;
    new_count = member_count();
    $display("  snoop counts: %0d before the change, %0d after it", old_count, new_count);
    repeat (40) @(posedge clk);
    if (snoop_tags.size() != base + 1) fail("a snoop left while C_SNP was stopped");

    // The first snoop still waits for its own members, and completes with the last of them
    ack_from(saved, first, old_count - 2, 1);
    repeat (60) @(posedge clk);
    expect_completion(first, 0, cycle);
    ack_from(saved, first, old_count - 1, 1);

    // Release the stop, after which the held snoop takes the new count
    cfg_stop[C_SNP] <= 1'b0;
    wait_snoops(base + 2, 1000);
    held = snoop_tags[base+1];
    ack_from(shrunk, held, 0, new_count - 1);
    repeat (60) @(posedge clk);
    expect_completion(held, 0, cycle);
    ack_from(shrunk, held, new_count - 1, 1);
    wait_done(2000);
    cfg_member = saved;
    repeat (4) @(posedge clk);
    snoop_tid.delete();
    report("snoop counted against the mask at its injection", e);
  endtask

  // Tree routing from a router numbered 6 with its parent to the west. Members
  // 0 to 15 of the 4x4 get numbers 0 to 15 in a shuffled order, so every
  // range, the parent and an unreachable number are used.
  task automatic set_tree(input bit mode);
    cfg_route[54] = mode;
    cfg_route[57:55] = `YNK_PORT_W;
    cfg_route[63:58] = 6'd6;
    cfg_route[64+:12] = {6'd9, 6'd7};
    cfg_route[76+:12] = {6'd12, 6'd10};
    cfg_route[88+:12] = {6'd0, 6'd63};
    cfg_route[100+:12] = {6'd0, 6'd63};
  endtask

  task automatic t_tree_route();
    int e;
    e = errors;
    for (int t = 0; t < 64; t++) begin
      ref_num[t] = 6'((t * 5 + 3) % 16);
      dut_num[t] = ref_num[t];
    end
    set_tree(1'b1);
    repeat (2) @(posedge clk);
    for (int n = 0; n < 120; n++) begin
      tile_send(chance(50) ? C_REQ : C_RSP, $urandom % 2 + 1, chance(20), 16'hd000 + 16'(n),
                rand_member(), 16'($urandom & 16'h3fff));
    end
    wait_done(4000);
    report("tree number and first hop taken at injection", e);
  endtask

  // Messages held by a stop are renumbered before they leave; the head must
  // carry the number of the table that is active when it is injected.
  task automatic t_tree_renumber();
    int e;
    e = errors;
    for (int t = 0; t < 64; t++) ref_num[t] = 6'((t * 7 + 1) % 16);
    cfg_stop[C_REQ] <= 1'b1;
    cfg_stop[C_RSP] <= 1'b1;
    repeat (2) @(posedge clk);
    for (int n = 0; n < 12; n++) begin
      tile_send(n % 2 ? C_RSP : C_REQ, 1, 0, 16'he000 + 16'(n), rand_member(), 16'(n));
    end
    repeat (40) @(posedge clk);
    if (exp_inj[C_REQ].size() == 0) fail("no message held by the stop");
    for (int t = 0; t < 64; t++) dut_num[t] = ref_num[t];
    cfg_stop[C_REQ] <= 1'b0;
    cfg_stop[C_RSP] <= 1'b0;
    wait_done(4000);
    set_tree(1'b0);
    for (int t = 0; t < 64; t++) ref_num[t] = 6'd0;
    repeat (2) @(posedge clk);
    report("numbers looked up after a renumbering, not at acceptance", e);
  endtask

  // Main sequence
  initial begin
    void'($urandom(32'd20261220));
    $display("tile NI with %0d-bit flits and %0d-bit data", FW, DW);
    for (int i = 0; i < 8; i++) last_gen[i] = -1;
    rst_n = 1'b0;
    tile_rst_n = 1'b1;
    fuse = 1'b0;
    init_done = 1'b0;
    cfg_route = '0;
    cfg_route[14:0] = route_bundle(OWN_X, OWN_Y, 1);
    cfg_route[29:15] = route_bundle(OWN_X, OWN_Y, 1);
    cfg_route[34] = 1'b1;
    for (int t = 0; t < 64; t++) begin
      dut_num[t] = 6'd0;
      ref_num[t] = 6'd0;
    end
    cfg_member = '0;
    for (int t = 0; t < NT; t++) if ((t % MX) < 4 && (t / MX) < 4) cfg_member[t] = 1'b1;
    cfg_timeouts = {16'd256, 16'd1024};
    cfg_epoch = 4'd3;
    cfg_stop = '0;
    for (int v = 0; v < NVC; v++) ej_credit[v] = VCD;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    repeat (3) @(posedge clk);
    if (s_tready != 3'b000) fail("ready high before init_done");
    init_done <= 1'b1;
    repeat (3) @(posedge clk);

    $display("running tile NI tests");
    t_local_order();
    t_unicast();
    t_delivery();
    t_reject();
    t_reject_long();
    t_snoop();
    t_snoop_timeout();
    t_stale_ack();
    t_truncated();
    t_drain_exclude();
    t_event_lost();
    t_throughput();
    t_backpressure();
    t_eject_pressure();
    t_stop();
    t_stop_snoop();
    t_yx_route();
    t_no_route();
    t_link_cut();
    t_lonely_snoop();
    t_snoop_repartition();
    t_tree_route();
    t_tree_renumber();
    t_tile_reset();
    t_reset_snoop();
    t_credit_reload();
    t_fused();
    t_block_reset();

    $display("%0d cycles, %0d events lost", cycle, lost_count);
    print_totals();
    if (failed != 0) $fatal(1, "tile NI tests failed");
    $finish;
  end

  initial begin
    #2000000;
    $display("FAIL global time-out");
    print_totals(1'b1);
    $fatal(1, "tile NI tests timed out");
  end

endmodule
