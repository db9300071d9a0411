// Single-router testbench
`include "ynk_defs.vh"

module tb_router;

  parameter int FW = `YNK_FLIT_WIDTH;
  parameter int VC_DEPTH = `YNK_VC_DEPTH;
  localparam int RETRY_DEPTH = `YNK_RETRY_DEPTH;
  localparam int NP = 6;
  localparam int NM = 4;
  localparam int NV = `YNK_NUM_VC;
  localparam int RF_W = `YNK_RF_W(FW);
  localparam int LF_W = `YNK_LF_W(FW);
  localparam int SB_W = `YNK_SB_W;
  localparam int RX_W = `YNK_RX_W;
  localparam int PL = 4;
  localparam int PM = 5;
  localparam bit [2:0] OWN_X = 3;
  localparam bit [2:0] OWN_Y = 3;

  typedef logic [RF_W-1:0] flit_t;

  // Clock and reset
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1 clk = !clk;
  int cycle = 0;
  always @(posedge clk) cycle <= cycle + 1;

  // Cycles since reset, for the stamps of M_REQ heads
  int net_cycles = 0;
  always @(posedge clk) net_cycles <= rst_n ? net_cycles + 1 : 0;

  // Configuration
  logic [RX_W-1:0] cfg_route;
  logic [`YNK_LC_W-1:0] cfg_link;
  logic cfg_drain_exclude = 1'b0;
  logic [NV-1:0] cfg_drain_prio = '0;
  logic [RX_W-1:0] rt_export;
  logic [NM*RX_W-1:0] nbr_export;
  logic [NM-1:0] link_present = 4'hf;

  // Links between the router and its neighbours' link endpoints
  logic [NM*LF_W-1:0] dut_m_link;
  logic [NM*SB_W-1:0] dut_s_sb;
  logic [NM*LF_W-1:0] dut_s_link;
  logic [NM*SB_W-1:0] dut_m_sb;
  logic [NM*LF_W-1:0] up_link;
  logic [NM*LF_W-1:0] in_error = '0;
  logic [NM*LF_W-1:0] out_error = '0;

  `include "ynk_ni_bundle.svh"

  // Local ports
  logic s_l_valid = 1'b0;
  flit_t s_l_flit = '0;
  logic [`YNK_NQ_W-1:0] s_l_req = '0;
  logic [NV-1:0] m_l_credit;
  logic m_l_valid;
  flit_t m_l_flit;
  logic [NV-1:0] s_l_credit;
  logic l_ni_reset = 1'b0;
  logic l_ni_rx_empty;
  logic [`YNK_STAMP_W-1:0] net_tick;
  logic s_mp_valid = 1'b0;
  flit_t s_mp_flit = '0;
  logic [`YNK_NQ_W-1:0] s_mp_req = '0;
  logic [NV-1:0] m_mp_credit;
  logic m_mp_valid;
  flit_t m_mp_flit;
  logic [NV-1:0] s_mp_credit;
  logic mp_ni_reset = 1'b0;
  logic mp_ni_rx_empty;

  logic [NV-1:0] idle;
  logic evt_valid;
  logic [`YNK_EVT_CODE_W-1:0] evt_code;
  logic [`YNK_EVT_DATA_W-1:0] evt_data;
  logic evt_lost;
  logic [NM-1:0] link_failed;

  ynk_router #(
      .FLIT_WIDTH (FW),
      .VC_DEPTH   (VC_DEPTH),
      .RETRY_DEPTH(RETRY_DEPTH),
      .HAS_M      (1)
  ) dut (
      .clk              (clk),
      .rst_n            (rst_n),
      .coord_x          (OWN_X),
      .coord_y          (OWN_Y),
      .cfg_route        (cfg_route),
      .cfg_link         (cfg_link),
      .cfg_drain_exclude(cfg_drain_exclude),
      .cfg_drain_prio   (cfg_drain_prio),
      .rt_export        (rt_export),
      .nbr_export       (nbr_export),
      .link_present     (link_present),
      .m_link_flit      (dut_m_link),
      .s_link_sb        (dut_s_sb),
      .s_link_flit      (dut_s_link),
      .m_link_sb        (dut_m_sb),
      .s_l_valid        (s_l_valid),
      .s_l_flit         (s_l_flit),
      .s_l_req          (s_l_req),
      .m_l_credit       (m_l_credit),
      .m_l_valid        (m_l_valid),
      .m_l_flit         (m_l_flit),
      .s_l_credit       (s_l_credit),
      .l_ni_reset       (l_ni_reset),
      .l_ni_rx_empty    (l_ni_rx_empty),
      .net_tick         (net_tick),
      .s_mp_valid       (s_mp_valid),
      .s_mp_flit        (s_mp_flit),
      .s_mp_req         (s_mp_req),
      .m_mp_credit      (m_mp_credit),
      .m_mp_valid       (m_mp_valid),
      .m_mp_flit        (m_mp_flit),
      .s_mp_credit      (s_mp_credit),
      .mp_ni_reset      (mp_ni_reset),
      .mp_ni_rx_empty   (mp_ni_rx_empty),
      .idle             (idle),
      .evt_valid        (evt_valid),
      .evt_ready        (1'b1),
      .evt_code         (evt_code),
      .evt_data         (evt_data),
      .evt_lost         (evt_lost),
      .link_failed      (link_failed)
  );

  // Neighbour link endpoints
  logic [NM-1:0] up_valid = '0;
  flit_t up_flit[NM];
  logic [NM*`YNK_SEQ_W-1:0] up_free;
  logic [NM*NV*3-1:0] up_credit_ret;
  logic [NM-1:0] dn_accept;
  flit_t dn_flit[NM];
  logic [NM-1:0] dn_credit_valid;
  logic [2:0] dn_credit_vc[NM];
  logic nbr_hbeat = 1'b0;
  logic [NM-1:0] nbr_fail = '0;
  int hb_count = 0;
  always @(posedge clk) begin
    hb_count <= hb_count + 1;
    if (hb_count % 32 == 31) nbr_hbeat <= !nbr_hbeat;
  end

  for (genvar d = 0; d < NM; d++) begin : g_nbr
    logic [NV-1:0] up_idle;
    logic up_failed;
    logic up_dead;
    logic [NV-1:0] dn_idle;
    logic dn_failed;
    logic dn_lt_valid;
    flit_t dn_lt_flit;

    ynk_link_tx #(
        .FLIT_WIDTH (FW),
        .RETRY_DEPTH(RETRY_DEPTH)
    ) u_up (
        .clk         (clk),
        .rst_n       (rst_n),
        .link_present(link_present[d]),
        .cfg_link    (cfg_link),
        .fail_in     (nbr_fail[d]),
        .s_valid     (up_valid[d]),
        .s_flit      (up_flit[d]),
        .tx_free     (up_free[d*`YNK_SEQ_W+:`YNK_SEQ_W]),
        .m_link      (up_link[d*LF_W+:LF_W]),
        .s_sb        (dut_m_sb[d*SB_W+:SB_W]),
        .credit_ret  (up_credit_ret[d*NV*3+:NV*3]),
        .idle        (up_idle),
        .link_failed (up_failed),
        .nbr_dead    (up_dead)
    );

    ynk_link_rx #(
        .FLIT_WIDTH(FW)
    ) u_dn (
        .clk         (clk),
        .rst_n       (rst_n),
        .link_present(link_present[d]),
        .cfg_link    (cfg_link),
        .fail_in     (nbr_fail[d]),
        .hbeat       (nbr_hbeat),
        .s_link      (dut_m_link[d*LF_W+:LF_W] ^ out_error[d*LF_W+:LF_W]),
        .m_sb        (dut_s_sb[d*SB_W+:SB_W]),
        .lt_valid    (dn_lt_valid),
        .lt_flit     (dn_lt_flit),
        .sa_flit     (dn_flit[d]),
        .sa_accept   (dn_accept[d]),
        .credit_valid(dn_credit_valid[d]),
        .credit_vc   (dn_credit_vc[d]),
        .idle        (dn_idle),
        .link_failed (dn_failed)
    );
  end
  assign dut_s_link = up_link ^ in_error;

  // ---------------------------------------------------------------------
  // Reference routing, written from the LBDR rules
  // ---------------------------------------------------------------------
  function automatic logic [3:0] ref_lbdr(input logic [2:0] cx, input logic [2:0] cy,
                                          input logic [2:0] dx, input logic [2:0] dy,
                                          input logic dm, input logic [14:0] bundle);
    logic [3:0] c;
    logic [7:0] r;
    logic [2:0] drt;
    logic n_, s_, e_, w_;
    logic pn, pe, ps, pw;
    c   = bundle[3:0];
    r   = bundle[11:4];
    drt = bundle[14:12];
    n_  = dy > cy;
    s_  = dy < cy;
    e_  = dx > cx;
    w_  = dx < cx;
    if (!n_ && !s_ && !e_ && !w_) return {1'b1, dm ? 3'd5 : 3'd4};
    pn = c[0] && ((n_ && !e_ && !w_) || (n_ && e_ && r[0]) || (n_ && w_ && r[1]));
    pe = c[1] && ((e_ && !n_ && !s_) || (e_ && n_ && r[2]) || (e_ && s_ && r[3]));
    ps = c[2] && ((s_ && !e_ && !w_) || (s_ && e_ && r[4]) || (s_ && w_ && r[5]));
    pw = c[3] && ((w_ && !n_ && !s_) || (w_ && n_ && r[6]) || (w_ && s_ && r[7]));
    if (pe) return {1'b1, 3'd1};
    if (pw) return {1'b1, 3'd3};
    if (pn) return {1'b1, 3'd0};
    if (ps) return {1'b1, 3'd2};
    if (drt < 4 && c[drt[1:0]]) return {1'b1, drt};
    return {1'b0, 3'd7};
  endfunction

  // Reference tree routing: eject at the own number, descend into a range, else climb
  function automatic logic [3:0] ref_tree(input logic [5:0] n, input logic [RX_W-1:0] rx,
                                          input logic [3:0] conn);
    logic [2:0] parent;
    logic [5:0] low, high;
    parent = rx[57:55];
    if (n == rx[63:58]) return {1'b1, 3'd4};
    for (int d = 0; d < NM; d++) begin
      low  = rx[64+12*d+:6];
      high = rx[70+12*d+:6];
      if (n >= low && n <= high) return conn[d] ? {1'b1, 3'(d)} : {1'b0, 3'd7};
    end
    if (parent < 4) return conn[parent[1:0]] ? {1'b1, parent} : {1'b0, 3'd7};
    return {1'b0, 3'd7};
  endfunction

  // Set the tree fields of an export word, ranges given as {low, high} per port N, E, S, W
  function automatic logic [RX_W-1:0] with_tree(input logic [RX_W-1:0] rx, input logic mode,
                                                input logic [2:0] parent, input logic [5:0] num,
                                                input logic [47:0] ranges);
    logic [RX_W-1:0] word;
    word = rx;
    word[54] = mode;
    word[57:55] = parent;
    word[63:58] = num;
    word[111:64] = ranges;
    return word;
  endfunction

  function automatic logic [11:0] span(input int low, input int high);
    return {6'(high), 6'(low)};
  endfunction

  localparam logic [11:0] NO_SPAN = {6'd0, 6'd63};

  function automatic logic [14:0] xy_bundle(input logic [3:0] conn);
    return {3'd7, 8'b1100_1100, conn};
  endfunction

  function automatic logic [14:0] yx_bundle(input logic [3:0] conn);
    return {3'd7, 8'b0011_0011, conn};
  endfunction

  function automatic logic [RX_W-1:0] make_export(input logic [3:0] part, input logic member,
                                                  input logic [3:0] tree, input logic [3:0] conn);
    return {xy_bundle(conn), tree, member, part, yx_bundle(conn), xy_bundle(conn)};
  endfunction

  function automatic logic [2:0] nbr_x(input int dir);
    return (dir == 1) ? OWN_X + 1 : (dir == 3) ? OWN_X - 1 : OWN_X;
  endfunction

  function automatic logic [2:0] nbr_y(input int dir);
    return (dir == 0) ? OWN_Y + 1 : (dir == 2) ? OWN_Y - 1 : OWN_Y;
  endfunction

  function automatic bit is_memory(input int cls);
    return cls == `YNK_CLS_M_REQ || cls == `YNK_CLS_M_RSP;
  endfunction

  function automatic logic [14:0] net_of(input logic [RX_W-1:0] bundle, input int cls);
    if (cls == `YNK_CLS_M_RSP) return bundle[`YNK_RX_MRSP];
    return is_memory(cls) ? bundle[14:0] : bundle[29:15];
  endfunction

  // ---------------------------------------------------------------------
  // Scoreboard
  // ---------------------------------------------------------------------
  flit_t src_q[NP][$];
  flit_t exp_q[NP][NV][NP][$];
  int exp_events[16];
  int exp_details[int];
  int got_details[int];
  bit check_details = 1'b0;
  int lost_events = 0;
  int test_start_errors = 0;
  int test_start_received = 0;
  int injected_errors = 0;
  int got_events[16];
  int errors = 0;
  int packet_id = 0;
  int head_log[NP][$];
  int owner_src[NP][NV];
  bit check_on = 1'b1;
  logic [NP-1:0] port_unchecked = '0;

  function automatic flit_t make_flit(
      input int src, input int cls, input bit head, input bit tail, input logic [2:0] dx,
      input logic [2:0] dy, input logic dm, input logic [2:0] sx, input logic [2:0] sy,
      input logic [3:0] part, input logic bcast, input logic [2:0] la, input int index);
    flit_t f;
    f = '0;
    f[`YNK_RF_CLS] = cls[2:0];
    f[`YNK_RF_HEAD] = head;
    f[`YNK_RF_TAIL] = tail;
    f[`YNK_RF_DST_X] = dx;
    f[`YNK_RF_DST_Y] = dy;
    f[`YNK_RF_DST_M] = dm;
    f[`YNK_RF_SRC_X] = sx;
    f[`YNK_RF_SRC_Y] = sy;
    f[`YNK_RF_PART] = part;
    f[`YNK_RF_BCAST] = bcast;
    f[`YNK_RF_LA_PORT] = la;
    f[`YNK_RF_CTRL_W+:32] = {src[3:0], 2'(index), 26'(packet_id)};
    f[`YNK_RF_CTRL_W+32+:32] = $urandom;
    return f;
  endfunction

  // Expect a PART_DROP or CONN_DROP event with detail reason x 8 + LA_PORT
  function automatic void expect_drop(input int code, input int reason, input logic [2:0] la);
    exp_events[code]++;
    exp_details[code*64+reason*8+int'(la)]++;
  endfunction

  // Queue one packet and record what must come out
  task automatic send_packet(
      input int src, input int cls, input int len, input logic [2:0] dx, input logic [2:0] dy,
      input logic dm, input logic [3:0] part, input logic bcast, input logic [2:0] la_in,
      input logic [2:0] sx = OWN_X, input logic [2:0] sy = OWN_Y, input bit expect_out = 1'b1,
      input logic [5:0] dnum = 6'd0, input int stamp = -1);
    flit_t f;
    logic [3:0] next;
    logic [RX_W-1:0] own;
    logic [RX_W-1:0] nb;
    int out;
    logic [NP-1:0] copies;
    logic [14:0] conn;
    int drop_code;
    own = cfg_route;
    packet_id++;
    drop_code = 0;
    copies = '0;
    out = la_in;
    next = {1'b0, la_in};

    if (bcast && cls == `YNK_CLS_C_SNP) begin
      // Each tree port left out is trimmed with reason 3 (C clear) or 4 (other
      // partition), and one event per snoop logs PART_DROP if any port has reason 4
      automatic bit trim_conn = 0;
      automatic bit trim_part = 0;
      for (int d = 0; d < NM; d++) begin
        nb = nbr_export[d*RX_W+:RX_W];
        if (own[35+d] && d != src) begin
          if (!(link_present[d] && own[15+d])) trim_conn = 1;
          else if (nb[33:30] != part) trim_part = 1;
          else copies[d] = 1;
        end
      end
      if (own[34] && !l_ni_reset && !(sx == OWN_X && sy == OWN_Y)) copies[PL] = 1;
      if (trim_part) expect_drop(`YNK_EVT_PART_DROP, 4, la_in);
      else if (trim_conn) expect_drop(`YNK_EVT_CONN_DROP, 3, la_in);
    end else if (la_in == 3'd6 || la_in == 3'd7) begin
      drop_code = `YNK_EVT_NOPORT_DROP;
    end else if (la_in < 4 && la_in == src) begin
      drop_code = `YNK_EVT_NOPORT_DROP;
    end else if (la_in < 4) begin
      nb = nbr_export[la_in*RX_W+:RX_W];
      if (!is_memory(cls) && nb[54]) begin
        logic [14:0] nb_net;
        nb_net = net_of(nb, cls);
        next = ref_tree(dnum, nb, nb_net[3:0]);
      end else begin
        next = ref_lbdr(nbr_x(la_in), nbr_y(la_in), dx, dy, dm, net_of(nb, cls));
      end
      conn = net_of(own, cls);
      if (!conn[la_in[1:0]] || !link_present[la_in[1:0]]) expect_drop(`YNK_EVT_CONN_DROP, 3, la_in);
      else if (!is_memory(cls) && nb[33:30] != part) expect_drop(`YNK_EVT_PART_DROP, 4, la_in);
      else if (!next[3]) drop_code = `YNK_EVT_NOPORT_DROP;
      else if (next[2:0] == (la_in ^ 2)) drop_code = `YNK_EVT_NOPORT_DROP;
      else copies[la_in] = 1;
    end else if (la_in == PL && !is_memory(cls) && own[54] && (dx != OWN_X || dy != OWN_Y)) begin
      drop_code = `YNK_EVT_DEST_DROP;
    end else begin
      copies[la_in] = 1;
    end
    if (drop_code != 0) exp_events[drop_code]++;

    for (int i = 0; i < len; i++) begin
      f = make_flit(src, cls, i == 0, i == len - 1, dx, dy, dm, sx, sy, part, bcast, la_in, i);
      f[`YNK_RF_DST_NUM] = dnum;
      if (i == 0 && stamp >= 0) f[`YNK_RF_CTRL_W+`YNK_STAMP_LSB+:`YNK_STAMP_W] = `YNK_STAMP_W'(stamp);
      src_q[src].push_back(f);
      if (!expect_out) continue;
      for (int o = 0; o < NP; o++) begin
        if (copies[o]) begin
          if (!(bcast && cls == `YNK_CLS_C_SNP) && o < 4) f[`YNK_RF_LA_PORT] = next[2:0];
          exp_q[o][cls][src].push_back(f);
        end
      end
    end
  endtask

  // Port that the upstream router would have chosen for this router
  function automatic logic [2:0] la_here(input int cls, input logic [2:0] dx, input logic [2:0] dy,
                                         input logic dm);
    logic [3:0] p;
    p = ref_lbdr(OWN_X, OWN_Y, dx, dy, dm, net_of(cfg_route, cls));
    return p[2:0];
  endfunction

  // Random legal unicast packet from one input
  task automatic random_packet(input int src);
    int cls;
    logic [2:0] dx, dy, la;
    logic dm;
    int   len;
    int   tries;
    tries = 0;
    do begin
      cls = $urandom_range(0, 4);
      if (cls == `YNK_CLS_C_SNP) cls = `YNK_CLS_C_REQ;
      dx = 3'($urandom_range(0, 7));
      dy = 3'($urandom_range(0, 7));
      dm = 1'($urandom_range(0, 1));
      la = la_here(cls, dx, dy, dm);
      tries++;
    end while ((la == src || (la >= 4 && src >= 4)) && tries < 20);
    len = $urandom_range(1, 3);
    send_packet(src, cls, len, dx, dy, dm, 4'd0, 1'b0, la);
  endtask

  // ---------------------------------------------------------------------
  // Upstream drivers: credits per VC, whole packets in order
  // ---------------------------------------------------------------------
  int credit[NP][NV];
  logic [NM-1:0] up_sent_last = '0;
  int inject_pct = 100;

  // Take the head flit of a source and spend its credit
  function automatic flit_t take_head(int src);
    flit_t head = src_q[src][0];
    credit[src][head[2:0]]--;
    void'(src_q[src].pop_front());
    return head;
  endfunction

  // Offer the head flit of a local source while its NI is out of reset and the VC has a credit
  function automatic bit local_go(int src, bit ni_reset);
    return !ni_reset && src_q[src].size() > 0 && credit[src][src_q[src][0][2:0]] > 0 &&
        $urandom_range(0, 99) < inject_pct;
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      for (int s = 0; s < NP; s++) for (int v = 0; v < NV; v++) credit[s][v] = VC_DEPTH;
      up_valid <= '0;
      s_l_valid <= 1'b0;
      s_mp_valid <= 1'b0;
      up_sent_last <= '0;
    end else begin
      // Credits returned by the router
      for (int d = 0; d < NM; d++)
      for (int v = 0; v < NV; v++) credit[d][v] += int'(up_credit_ret[(d*NV+v)*3+:3]);
      for (int v = 0; v < NV; v++) begin
        if (m_l_credit[v]) credit[PL][v]++;
        if (m_mp_credit[v]) credit[PM][v]++;
      end
      for (int s = 0; s < NP; s++)
      for (int v = 0; v < NV; v++)
      if (credit[s][v] > VC_DEPTH) begin
        $display("ERROR %0d: credit overflow source %0d vc %0d", cycle, s, v);
        errors++;
      end

      // Mesh inputs through the upstream transmitters
      for (int d = 0; d < NM; d++) begin
        automatic bit go = 0;
        if (src_q[d].size() > 0 && $urandom_range(0, 99) < inject_pct) begin
          automatic int v = src_q[d][0][2:0];
          automatic int room = int'(up_free[d*`YNK_SEQ_W+:`YNK_SEQ_W]) - int'(up_sent_last[d]);
          if (credit[d][v] > 0 && room > 0) go = 1;
        end
        up_valid[d] <= go;
        up_sent_last[d] <= go;
        if (go) up_flit[d] <= take_head(d);
      end

      // Local inputs, the NI output register
      begin
        automatic bit go_l;
        automatic bit go_m;
        automatic flit_t head;
        go_l = local_go(PL, l_ni_reset);
        s_l_valid <= go_l;
        if (go_l) begin
          head = take_head(PL);
          s_l_flit <= head;
          s_l_req  <= ni_bundle(head[`YNK_RF_CTRL_W-1:0]);
        end
        go_m = local_go(PM, mp_ni_reset);
        s_mp_valid <= go_m;
        if (go_m) begin
          head = take_head(PM);
          s_mp_flit <= head;
          s_mp_req  <= ni_bundle(head[`YNK_RF_CTRL_W-1:0]);
        end
      end
    end
  end

  // ---------------------------------------------------------------------
  // Downstream receivers: eject buffers drained at a set rate
  // ---------------------------------------------------------------------
  int buffered[NP][NV];
  int drain_pct = 100;
  logic [NP-1:0] drain_hold = '0;
  int received = 0;
  int last_rx_cycle[NP];

  task automatic check_flit(input int o, input flit_t f);
    int cls;
    int src;
    if (port_unchecked[o]) return;
    cls = f[2:0];
    src = f[`YNK_RF_CTRL_W+28+:4];
    if (f[`YNK_RF_ERR] && f[RF_W-1:`YNK_RF_CTRL_W] == '0) src = owner_src[o][cls];
    received++;
    last_rx_cycle[o] = cycle;

    // No interleaving within one output VC
    if (f[`YNK_RF_HEAD]) begin
      head_log[o].push_back(src);
      if (owner_src[o][cls] >= 0) begin
        $display("ERROR %0d: head at port %0d class %0d inside a packet", cycle, o, cls);
        errors++;
      end
      owner_src[o][cls] = f[`YNK_RF_TAIL] ? -1 : src;
    end else begin
      if (owner_src[o][cls] != src) begin
        $display("ERROR %0d: interleaved flit at port %0d class %0d", cycle, o, cls);
        errors++;
      end
      if (f[`YNK_RF_TAIL]) owner_src[o][cls] = -1;
    end

    // Expected flit from that source
    if (!check_on) return;
    if (src >= NP || exp_q[o][cls][src].size() == 0) begin
      $display("ERROR %0d: unexpected flit at port %0d class %0d from %0d: %h", cycle, o, cls, src,
               f[63:0]);
      errors++;
      return;
    end
    if (exp_q[o][cls][src][0] !== f) begin
      $display("ERROR %0d: port %0d class %0d from %0d: got %h expected %h", cycle, o, cls, src,
               f[63:0], exp_q[o][cls][src][0][63:0]);
      errors++;
    end
    void'(exp_q[o][cls][src].pop_front());
  endtask

  // A consumer frees the arriving flit at once when it may drain this cycle,
  // else one buffered flit, so the credit returns in the same cycle as a router would.
  logic [NP-1:0] drain_ok = '0;
  int buf_pick[NP];
  logic [NP-1:0] arrive_now;
  flit_t arrive_flit[NP];
  logic [NP-1:0] free_valid;
  int free_vc[NP];

  always_comb begin
    for (int d = 0; d < NM; d++) begin
      arrive_now[d]  = dn_accept[d];
      arrive_flit[d] = dn_flit[d];
    end
    arrive_now[PL]  = m_l_valid;
    arrive_flit[PL] = m_l_flit;
    arrive_now[PM]  = m_mp_valid;
    arrive_flit[PM] = m_mp_flit;
    for (int o = 0; o < NP; o++) begin
      free_valid[o] = drain_ok[o] && (arrive_now[o] || buf_pick[o] >= 0);
      free_vc[o] = arrive_now[o] ? int'(arrive_flit[o][2:0]) : (buf_pick[o] < 0 ? 0 : buf_pick[o]);
    end
    for (int d = 0; d < NM; d++) begin
      dn_credit_valid[d] = free_valid[d];
      dn_credit_vc[d] = 3'(free_vc[d]);
    end
    s_l_credit  = free_valid[PL] ? NV'(1) << free_vc[PL] : '0;
    s_mp_credit = free_valid[PM] ? NV'(1) << free_vc[PM] : '0;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      for (int o = 0; o < NP; o++) begin
        for (int v = 0; v < NV; v++) buffered[o][v] = 0;
        buf_pick[o] <= -1;
      end
      drain_ok <= '0;
    end else begin
      for (int o = 0; o < NP; o++) begin
        automatic int pick = -1;
        automatic int start = $urandom_range(0, NV - 1);
        if (arrive_now[o]) begin
          check_flit(o, arrive_flit[o]);
          if (!free_valid[o]) buffered[o][arrive_flit[o][2:0]]++;
        end else if (free_valid[o]) begin
          buffered[o][free_vc[o]]--;
        end
        for (int v = 0; v < NV; v++)
        if (buffered[o][v] > VC_DEPTH) begin
          $display("ERROR %0d: eject buffer overflow port %0d vc %0d", cycle, o, v);
          errors++;
          buffered[o][v] = VC_DEPTH;
        end
        for (int k = 0; k < NV; k++)
        if (pick < 0 && buffered[o][(start+k)%NV] > 0) pick = (start + k) % NV;
        buf_pick[o] <= pick;
        drain_ok[o] <= !drain_hold[o] && $urandom_range(0, 99) < drain_pct;
      end
    end
  end

  // Events
  always @(posedge clk) begin
    if (rst_n && evt_valid) got_events[evt_code]++;
    if (rst_n && evt_valid && evt_code == `YNK_EVT_DEST_DROP && evt_data[`YNK_ED_DETAIL] != 0) begin
      $display("ERROR %0d: DEST_DROP with detail %0d", cycle, evt_data[`YNK_ED_DETAIL]);
      errors++;
    end
    if (rst_n && evt_valid && evt_code inside {`YNK_EVT_PART_DROP, `YNK_EVT_CONN_DROP})
      got_details[int'(evt_code)*64+int'(evt_data[`YNK_ED_DETAIL])]++;
    if (rst_n && evt_lost) lost_events++;
  end

  // ---------------------------------------------------------------------
  // Test control
  // ---------------------------------------------------------------------
  `include "ynk_unit_results.svh"

  task automatic configure_default();
    cfg_route = make_export(4'd0, 1'b1, 4'b1111, 4'b1111);
    for (int d = 0; d < NM; d++)
      nbr_export[d*RX_W+:RX_W] = make_export(4'd0, 1'b1, 4'b1111, 4'b1111);
    cfg_link = '0;
    cfg_link[`YNK_LC_ERR_THRESH] = 8'd8;
    cfg_link[`YNK_LC_LEAK_PERIOD] = 8'd64;
    cfg_link[`YNK_LC_HB_TIMEOUT] = 8'd64;
    cfg_link[`YNK_LC_ACK_TIMEOUT] = 8'd32;
    cfg_link[`YNK_LC_AGE_LIMIT] = 8'd64;
    cfg_link[`YNK_LC_STARVE_LIMIT] = 8'd16;
    link_present = 4'hf;
    cfg_drain_exclude = 1'b0;
    cfg_drain_prio = '0;
  endtask

  task automatic reset_all();
    rst_n = 1'b0;
    l_ni_reset = 1'b0;
    mp_ni_reset = 1'b0;
    in_error = '0;
    out_error = '0;
    nbr_fail = '0;
    events_free = 1'b0;
    failed_port = -1;
    inject_pct = 100;
    drain_pct = 100;
    drain_hold = '0;
    check_on = 1'b1;
    port_unchecked = '0;
    for (int s = 0; s < NP; s++) src_q[s].delete();
    for (int o = 0; o < NP; o++) head_log[o].delete();
    for (int o = 0; o < NP; o++)
      for (int v = 0; v < NV; v++) begin
        owner_src[o][v] = -1;
        for (int s = 0; s < NP; s++) exp_q[o][v][s].delete();
      end
    for (int c = 0; c < 16; c++) begin
      exp_events[c] = 0;
      got_events[c] = 0;
    end
    exp_details.delete();
    got_details.delete();
    check_details = 1'b0;
    lost_events = 0;
    test_start_errors = errors;
    test_start_received = received;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    repeat (2) @(posedge clk);
  endtask

  function automatic int pending_flits();
    int n = 0;
    for (int s = 0; s < NP; s++) n += src_q[s].size();
    for (int o = 0; o < NP; o++)
    for (int v = 0; v < NV; v++) for (int s = 0; s < NP; s++) n += exp_q[o][v][s].size();
    return n;
  endfunction

  // Wait for the traffic to drain, then check the end state
  bit events_free = 1'b0;
  int failed_port = -1;

  task automatic finish_test(input string name, input int limit = 20000);
    int waited = 0;
    int start_errors;
    start_errors = test_start_errors;
    while (pending_flits() > 0 && waited < limit) begin
      @(posedge clk);
      waited++;
    end
    drain_pct = 100;
    repeat (60) @(posedge clk);
    if (pending_flits() > 0) begin
      $display("ERROR: %s left %0d flits undelivered", name, pending_flits());
      for (int o = 0; o < NP; o++)
      for (int v = 0; v < NV; v++)
      for (int s = 0; s < NP; s++)
      if (exp_q[o][v][s].size() > 0)
        $display("  port %0d class %0d from %0d: %0d left", o, v, s, exp_q[o][v][s].size());
      errors++;
    end
    for (int s = 0; s < NP; s++)
      for (int v = 0; v < NV; v++)
        if (credit[s][v] != VC_DEPTH && s != failed_port) begin
          $display("ERROR: %s source %0d vc %0d holds %0d credits", name, s, v, credit[s][v]);
          errors++;
        end
    // Events lost to a storm are counted by evt_lost
    begin
      automatic int exp_total = 0;
      automatic int got_total = 0;
      for (int c = 1; c < 16; c++) begin
        exp_total += exp_events[c];
        got_total += got_events[c];
        if (events_free) continue;
        if (got_events[c] > exp_events[c] || (lost_events == 0 && got_events[c] != exp_events[c])) begin
          $display("ERROR: %s event code %0d: %0d expected, %0d seen", name, c, exp_events[c],
                   got_events[c]);
          errors++;
        end
      end
      if (!events_free && exp_total != got_total + lost_events) begin
        $display("ERROR: %s %0d events expected, %0d seen and %0d counted lost", name, exp_total,
                 got_total, lost_events);
        errors++;
      end
    end

    // Compare the PART_DROP and CONN_DROP details where the test asks for it
    if (check_details && lost_events != 0) begin
      $display("ERROR: %s lost %0d events, so their details cannot be compared", name,
               lost_events);
      errors++;
    end else if (check_details && !events_free) begin
      foreach (exp_details[key]) begin
        if (!got_details.exists(key) || got_details[key] != exp_details[key]) begin
          $display("ERROR: %s event code %0d detail %0d: %0d expected, %0d seen", name, key / 64,
                   key % 64, exp_details[key], got_details.exists(key) ? got_details[key] : 0);
          errors++;
        end
      end
      foreach (got_details[key]) begin
        if (!exp_details.exists(key)) begin
          $display("ERROR: %s event code %0d detail %0d: none expected, %0d seen", name, key / 64,
                   key % 64, got_details[key]);
          errors++;
        end
      end
    end
    if (idle !== {NV{1'b1}}) begin
      $display("ERROR: %s router not idle at the end (%b)", name, idle);
      errors++;
    end
    count_test(name, errors - start_errors, $sformatf(
               " (%0d flits, %0d events, cycle %0d)", received - test_start_received,
               got_events.sum(), cycle));
  endtask

  `include "tb_router_tests.svh"

endmodule
