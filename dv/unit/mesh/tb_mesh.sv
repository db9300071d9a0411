// Mesh testbench with flit-level endpoints
`include "ynk_defs.vh"

module tb_mesh #(
    parameter int MESH_X = 8,
    parameter int MESH_Y = 8
);

  localparam int FLIT_WIDTH = 256;
  localparam int VC_DEPTH = 5;
  localparam int RETRY_DEPTH = 8;
  localparam int T = MESH_X * MESH_Y;
  localparam int K = MESH_Y;
  localparam int E = T + K;
  localparam int RF_W = `YNK_RF_W(FLIT_WIDTH);
  localparam int RX_W = `YNK_RX_W;
  localparam int LC_W = `YNK_LC_W;
  localparam int NUM_VC = `YNK_NUM_VC;
  localparam int PAYLOAD_LSB = `YNK_RF_CTRL_W;

  typedef logic [RF_W-1:0] rf_t;

  // Clock and reset
  logic clk = 1'b0;
  always #1 clk = ~clk;
  logic rst_n = 1'b0;
  longint unsigned cycle = 0;
  always @(posedge clk) cycle <= cycle + 1;

  // Mesh ports
  logic [T*RX_W-1:0] cfg_route;
  logic [T*LC_W-1:0] cfg_link;
  logic [T-1:0] cfg_drain_exclude = '0;
  logic [T*NUM_VC-1:0] cfg_drain_prio = '0;
  wire [T*RX_W-1:0] rt_export;
  logic [T-1:0] s_l_valid = '0;
  logic [T*RF_W-1:0] s_l_flit = '0;
  logic [T*`YNK_NQ_W-1:0] s_l_req = '0;
  wire [T*NUM_VC-1:0] m_l_credit;
  wire [T-1:0] m_l_valid;
  wire [T*RF_W-1:0] m_l_flit;
  logic [T*NUM_VC-1:0] s_l_credit = '0;
  logic [T-1:0] l_ni_reset = '0;
  wire [T-1:0] l_ni_rx_empty;
  logic [K-1:0] s_mp_valid = '0;
  logic [K*RF_W-1:0] s_mp_flit = '0;
  logic [K*`YNK_NQ_W-1:0] s_mp_req = '0;
  wire [K*NUM_VC-1:0] m_mp_credit;
  wire [K-1:0] m_mp_valid;
  wire [K*RF_W-1:0] m_mp_flit;
  logic [K*NUM_VC-1:0] s_mp_credit = '0;
  logic [K-1:0] mp_ni_reset = '0;
  wire [K-1:0] mp_ni_rx_empty;
  wire [T*NUM_VC-1:0] idle;
  wire [T-1:0] evt_valid;
  wire [T*`YNK_EVT_CODE_W-1:0] evt_code;
  wire [T*`YNK_EVT_DATA_W-1:0] evt_data;
  wire [T-1:0] evt_lost;
  wire [T*4-1:0] link_failed;

  ynk_mesh #(
      .MESH_X     (MESH_X),
      .MESH_Y     (MESH_Y),
      .FLIT_WIDTH (FLIT_WIDTH),
      .VC_DEPTH   (VC_DEPTH),
      .RETRY_DEPTH(RETRY_DEPTH)
  ) u_mesh (
      .clk              (clk),
      .rst_n            (rst_n),
      .cfg_route        (cfg_route),
      .cfg_link         (cfg_link),
      .cfg_drain_exclude(cfg_drain_exclude),
      .cfg_drain_prio   (cfg_drain_prio),
      .rt_export        (rt_export),
      .s_l_valid        (s_l_valid),
      .s_l_flit         (s_l_flit),
      .s_l_req          (s_l_req),
      .m_l_credit       (m_l_credit),
      .m_l_valid        (m_l_valid),
      .m_l_flit         (m_l_flit),
      .s_l_credit       (s_l_credit),
      .l_ni_reset       (l_ni_reset),
      .l_ni_rx_empty    (l_ni_rx_empty),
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
      .evt_code         (evt_code),
      .evt_data         (evt_data),
      .evt_lost         (evt_lost),
      .link_failed      (link_failed)
  );

  `include "ynk_ni_bundle.svh"

  // Endpoint positions, tiles first, then controllers
  function automatic int endpoint_x(int e);
    if (e < T) return e % MESH_X;
    return (e - T < K / 2) ? 0 : MESH_X - 1;
  endfunction

  function automatic int endpoint_y(int e);
    if (e < T) return e / MESH_X;
    return 2 * ((e - T) % (K / 2)) + 1;
  endfunction

  function automatic int tile_endpoint(int x, int y, bit m);
    if (!m) return y * MESH_X + x;
    return T + ((x == 0) ? (y - 1) / 2 : K / 2 + (y - 1) / 2);
  endfunction

  // Default configuration, written from the routing rules
  function automatic logic [`YNK_NR_W-1:0] xy_bundle(int x, int y);
    logic [`YNK_NR_W-1:0] bundle = '0;
    bundle[`YNK_DIR_N] = y < MESH_Y - 1;
    bundle[`YNK_DIR_E] = x < MESH_X - 1;
    bundle[`YNK_DIR_S] = y > 0;
    bundle[`YNK_DIR_W] = x > 0;
    bundle[4+`YNK_TURN_EN] = 1'b1;
    bundle[4+`YNK_TURN_ES] = 1'b1;
    bundle[4+`YNK_TURN_WN] = 1'b1;
    bundle[4+`YNK_TURN_WS] = 1'b1;
    bundle[`YNK_NR_DRT] = `YNK_PORT_NONE;
    return bundle;
  endfunction

  // Spanning tree of row 0 plus every column, over columns low to high
  function automatic logic [3:0] column_tree(int x, int y, int low, int high);
    return {y == 0 && x > low, y > 0, y == 0 && x < high, y < MESH_Y - 1};
  endfunction

  function automatic logic [RX_W-1:0] default_route(int x, int y);
    logic [RX_W-1:0] route = '0;
    route[`YNK_RX_MEM] = xy_bundle(x, y);
    route[`YNK_RX_DOM] = xy_bundle(x, y);
    route[`YNK_RX_MRSP] = xy_bundle(x, y);
    route[`YNK_RX_PART] = 4'd0;
    route[`YNK_RX_MEMBER] = 1'b1;
    route[`YNK_RX_TREE] = column_tree(x, y, 0, MESH_X - 1);
    return route;
  endfunction

  // XY first hop, independent of the RTL routing function
  function automatic logic [2:0] xy_port(int x, int y, int dx, int dy, bit m);
    if (dx > x) return `YNK_PORT_E;
    if (dx < x) return `YNK_PORT_W;
    if (dy > y) return `YNK_PORT_N;
    if (dy < y) return `YNK_PORT_S;
    return m ? `YNK_PORT_M : `YNK_PORT_L;
  endfunction

  function automatic int hops(int src, int dst);
    int dx = endpoint_x(src) - endpoint_x(dst);
    int dy = endpoint_y(src) - endpoint_y(dst);
    return (dx < 0 ? -dx : dx) + (dy < 0 ? -dy : dy);
  endfunction

  // Scoreboard, one ordered queue per destination, source and class
  int errors = 0;
  longint unsigned injected = 0;
  longint unsigned ejected = 0;
  longint unsigned expected_total = 0;
  rf_t expect_q[int][$];
  longint unsigned inject_cycle[longint unsigned];
  longint unsigned create_cycle[longint unsigned];
  int latency_sum[int];
  int latency_count[int];
  int latency_max[int];

  task automatic error(string text);
    errors++;
    if (errors < 20) $display("  ERROR at cycle %0d: %s", cycle, text);
  endtask

  function automatic int stream_key(int dst, int src, int cls);
    return (dst * 256 + src) * 8 + cls;
  endfunction

  function automatic rf_t compare_mask();
    rf_t mask = '1;
    mask[`YNK_RF_LA_PORT] = '0;
    return mask;
  endfunction

  // Endpoint state
  int credit[E][NUM_VC];
  rf_t packet_q[E][$];
  int free_pending[E][NUM_VC];
  longint unsigned flit_id = 0;
  real offer_rate = 0.0;
  real offer_credit[E];
  bit bcast_enable = 1'b0;
  int eject_stall_percent = 0;

  // Load window counters
  bit measuring = 1'b0;
  longint unsigned window_offered = 0;
  longint unsigned window_accepted = 0;
  longint unsigned window_delivered = 0;
  longint unsigned window_start = 0;
  longint unsigned window_end = 0;
  int window_latency[$];
  int window_source_latency[$];

  function automatic rf_t make_flit(int src, int dst, int cls, bit head, bit tail, bit bcast);
    rf_t flit = '0;
    int  sx = endpoint_x(src);
    int  sy = endpoint_y(src);
    int  dx = endpoint_x(dst);
    int  dy = endpoint_y(dst);
    bit  m = dst >= T;
    flit[`YNK_RF_CLS] = cls[2:0];
    flit[`YNK_RF_HEAD] = head;
    flit[`YNK_RF_TAIL] = tail;
    flit[`YNK_RF_DST_X] = dx[2:0];
    flit[`YNK_RF_DST_Y] = dy[2:0];
    flit[`YNK_RF_DST_M] = m;
    flit[`YNK_RF_SRC_X] = sx[2:0];
    flit[`YNK_RF_SRC_Y] = sy[2:0];
    flit[`YNK_RF_BCAST] = bcast;
    flit[`YNK_RF_LA_PORT] = bcast ? `YNK_PORT_NONE : xy_port(sx, sy, dx, dy, m);
    flit[PAYLOAD_LSB+:64] = flit_id;
    flit[PAYLOAD_LSB+64+:16] = 16'(src);
    flit[PAYLOAD_LSB+80+:16] = 16'(dst);
    flit[PAYLOAD_LSB+128+:32] = $urandom;
    flit[PAYLOAD_LSB+224+:32] = $urandom;
    flit_id++;
    return flit;
  endfunction

  // Queue a packet and register what every receiver expects
  function automatic void queue_packet(int src, int dst, int cls, int length, bit bcast);
    for (int i = 0; i < length; i++) begin
      rf_t flit = make_flit(src, dst, cls, i == 0, i == length - 1, bcast);
      packet_q[src].push_back(flit);
      inject_cycle[flit[PAYLOAD_LSB+:64]] = 0;
      create_cycle[flit[PAYLOAD_LSB+:64]] = cycle;
      if (bcast) begin
        for (int t = 0; t < T; t++) begin
          if (t != src) begin
            expect_q[stream_key(t, src, cls)].push_back(flit);
            expected_total++;
          end
        end
      end else begin
        expect_q[stream_key(dst, src, cls)].push_back(flit);
        expected_total++;
      end
    end
  endfunction

  // Random packet for one endpoint. Tiles send to other tiles on C_REQ and C_RSP, one
  // packet in 32 to a controller on M_REQ and one in 8T as a snoop, and controllers answer
  // on M_RSP. Memory and snoop shares are kept small, because every request ends at an
  // edge column and every snoop reaches every tile.
  function automatic int random_packet(int src);
    int cls;
    int dst;
    int length;
    bit bcast = 1'b0;
    if (src >= T) begin
      cls = `YNK_CLS_M_RSP;
      dst = int'($urandom % T);
    end else if (bcast_enable && ($urandom % (8 * T) == 0)) begin
      cls = `YNK_CLS_C_SNP;
      dst = src;
      bcast = 1'b1;
    end else if ($urandom % 32 == 0) begin
      cls = `YNK_CLS_M_REQ;
      dst = T + int'($urandom % K);
    end else begin
      cls = ($urandom % 2) ? `YNK_CLS_C_RSP : `YNK_CLS_C_REQ;
      dst = (src + 1 + int'($urandom % (T - 1))) % T;
    end
    length = 1 + int'($urandom % `YNK_MAX_PKT_FLITS);
    queue_packet(src, dst, cls, length, bcast);
    return length;
  endfunction

  // Injection, one flit per endpoint per cycle on consecutive credits
  always @(posedge clk) begin
    if (!rst_n) begin
      s_l_valid  <= '0;
      s_mp_valid <= '0;
      for (int e = 0; e < E; e++) for (int v = 0; v < NUM_VC; v++) credit[e][v] = VC_DEPTH;
    end else begin
      for (int e = 0; e < E; e++) begin
        for (int v = 0; v < NUM_VC; v++) begin
          if (e < T ? m_l_credit[e*NUM_VC+v] : m_mp_credit[(e-T)*NUM_VC+v]) credit[e][v]++;
          if (credit[e][v] > VC_DEPTH)
            error($sformatf("endpoint %0d VC %0d credit overflow", e, v));
        end
        // Offer packets open loop, whatever the source queue holds
        if (offer_rate > 0.0) begin
          offer_credit[e] += offer_rate;
          while (offer_credit[e] > 0.0) begin
            int length;
            length = random_packet(e);
            offer_credit[e] -= length;
            if (measuring) window_offered += length;
          end
        end
        if (e < T) s_l_valid[e] <= 1'b0;
        else s_mp_valid[e-T] <= 1'b0;
        if (packet_q[e].size() > 0) begin
          int v;
          v = int'(packet_q[e][0][`YNK_RF_CLS]);
          if (credit[e][v] > 0) begin
            rf_t flit;
            flit = packet_q[e].pop_front();
            credit[e][v]--;
            inject_cycle[flit[PAYLOAD_LSB+:64]] = cycle + 1;
            injected++;
            if (measuring) window_accepted++;
            if (e < T) begin
              s_l_valid[e] <= 1'b1;
              s_l_flit[e*RF_W+:RF_W] <= flit;
              s_l_req[e*`YNK_NQ_W+:`YNK_NQ_W] <= ni_bundle(flit[`YNK_RF_CTRL_W-1:0]);
            end else begin
              s_mp_valid[e-T] <= 1'b1;
              s_mp_flit[(e-T)*RF_W+:RF_W] <= flit;
              s_mp_req[(e-T)*`YNK_NQ_W+:`YNK_NQ_W] <= ni_bundle(flit[`YNK_RF_CTRL_W-1:0]);
            end
          end
        end
      end
    end
  end

  // Ejection, checked against the scoreboard, credits freed after a random stall
  always @(posedge clk) begin
    if (!rst_n) begin
      s_l_credit  <= '0;
      s_mp_credit <= '0;
      for (int e = 0; e < E; e++) for (int v = 0; v < NUM_VC; v++) free_pending[e][v] = 0;
    end else begin
      for (int e = 0; e < E; e++) begin
        bit  valid;
        rf_t flit;
        valid = (e < T) ? m_l_valid[e] : m_mp_valid[e-T];
        flit  = (e < T) ? m_l_flit[e*RF_W+:RF_W] : m_mp_flit[(e-T)*RF_W+:RF_W];
        if (valid) begin
          int src;
          int cls;
          int key;
          longint unsigned id;
          src = int'(flit[PAYLOAD_LSB+64+:16]);
          cls = int'(flit[`YNK_RF_CLS]);
          key = stream_key(e, src, cls);
          id  = flit[PAYLOAD_LSB+:64];
          ejected++;
          if (cls < NUM_VC) free_pending[e][cls]++;
          if (!expect_q.exists(key) || expect_q[key].size() == 0)
            error($sformatf(
                  "endpoint %0d got unexpected flit %0d from %0d class %0d", e, id, src, cls));
          else if ((expect_q[key][0] & compare_mask()) !== (flit & compare_mask()))
            error($sformatf(
                  "endpoint %0d got flit %0d from %0d class %0d, expected %0d",
                  e,
                  id,
                  src,
                  cls,
                  expect_q[key][0][PAYLOAD_LSB+:64]
                  ));
          else begin
            int distance;
            int latency;
            void'(expect_q[key].pop_front());
            distance = hops(src, e);
            latency  = int'(cycle - inject_cycle[id]);
            if (!latency_sum.exists(distance)) begin
              latency_sum[distance]   = 0;
              latency_count[distance] = 0;
              latency_max[distance]   = 0;
            end
            latency_sum[distance] += latency;
            latency_count[distance]++;
            if (latency > latency_max[distance]) latency_max[distance] = latency;
            if (measuring) window_delivered++;
            if (create_cycle[id] >= window_start && create_cycle[id] < window_end) begin
              window_latency.push_back(latency);
              window_source_latency.push_back(int'(cycle - create_cycle[id]));
            end
          end
        end
        for (int v = 0; v < NUM_VC; v++) begin
          bit pulse;
          pulse = free_pending[e][v] > 0 && ($urandom % 100) >= eject_stall_percent;
          if (pulse) free_pending[e][v]--;
          if (e < T) s_l_credit[e*NUM_VC+v] <= pulse;
          else s_mp_credit[(e-T)*NUM_VC+v] <= pulse;
        end
      end
    end
  end

  // Logged events, kept while a test expects them
  typedef struct {
    int router;
    int code;
    logic [`YNK_EVT_DATA_W-1:0] data;
  } seen_event_t;

  bit events_expected = 1'b0;
  seen_event_t seen_events[$];
  int lost_events[T];

  // Faults and events are errors in a healthy mesh
  always @(posedge clk) begin
    if (rst_n && link_failed != '0) error("a link failed");
    for (int t = 0; t < T; t++) begin
      if (rst_n && evt_valid[t] && events_expected)
        seen_events.push_back('{t, int'(evt_code[t*`YNK_EVT_CODE_W+:`YNK_EVT_CODE_W]),
                                evt_data[t*`YNK_EVT_DATA_W+:`YNK_EVT_DATA_W]});
      else if (rst_n && evt_valid[t])
        error($sformatf("router %0d logged event %0d", t,
                        evt_code[t*`YNK_EVT_CODE_W+:`YNK_EVT_CODE_W]));
      if (rst_n && evt_lost[t] && events_expected) lost_events[t]++;
    end
  end

  // Helpers
  function automatic int outstanding();
    int count = 0;
    foreach (expect_q[key]) count += expect_q[key].size();
    for (int e = 0; e < E; e++) count += packet_q[e].size();
    return count;
  endfunction

  task automatic restart();
    rst_n = 1'b0;
    offer_rate = 0.0;
    for (int e = 0; e < E; e++) offer_credit[e] = 0.0;
    measuring = 1'b0;
    window_start = 0;
    window_end = 0;
    bcast_enable = 1'b0;
    eject_stall_percent = 0;
    events_expected = 1'b0;
    seen_events.delete();
    for (int t = 0; t < T; t++) lost_events[t] = 0;
    expect_q.delete();
    for (int e = 0; e < E; e++) packet_q[e].delete();
    latency_sum.delete();
    latency_count.delete();
    latency_max.delete();
    window_latency.delete();
    window_source_latency.delete();
    repeat (4) @(posedge clk);
    rst_n = 1'b1;
    repeat (2) @(posedge clk);
  endtask

  task automatic wait_delivered(int limit);
    int waited = 0;
    while (outstanding() > 0 && waited < limit) begin
      @(posedge clk);
      waited++;
    end
    if (outstanding() > 0) error($sformatf("%0d flits not delivered", outstanding()));
  endtask

  `include "ynk_unit_results.svh"

  task automatic finish_test(string name, int errors_before);
    count_test(name, errors - errors_before);
  endtask

  // Zero-load latency, one head flit at a time along every distance
  task automatic test_zero_load();
    int start = errors;
    $display("test zero_load: single flits, latency from NI output register to NI input register");
    restart();
    for (int h = 1; h <= (MESH_X - 1) + (MESH_Y - 1); h++) begin
      int dx = (h < MESH_X) ? h : MESH_X - 1;
      int dy = h - dx;
      queue_packet(0, tile_endpoint(dx, dy, 0), `YNK_CLS_C_REQ, 1, 0);
      wait_delivered(500);
      repeat (5) @(posedge clk);
    end
    for (int h = 1; h <= (MESH_X - 1) + (MESH_Y - 1); h++) begin
      if (!latency_count.exists(h)) error($sformatf("no flit measured at %0d hops", h));
      else begin
        $display("  %0d hops: %0d cycles", h, latency_sum[h]);
        if (latency_sum[h] != 3 * h + 2)
          error($sformatf("%0d hops took %0d cycles, %0d expected", h, latency_sum[h], 3 * h + 2));
      end
    end
    if (latency_count.exists(MESH_X + MESH_Y - 2) && latency_count.exists(1))
      $display(
          "  zero-load latency %0d cycles per hop, corner to corner %0d cycles",
          (latency_sum[MESH_X+MESH_Y-2] - latency_sum[1]) / (MESH_X + MESH_Y - 3),
          latency_sum[MESH_X+MESH_Y-2]
      );
    finish_test("zero_load", start);
  endtask

  // One VC streaming over one hop
  task automatic test_stream();
    int start = errors;
    longint unsigned first;
    longint unsigned last;
    int count = 400;
    $display("test stream: one VC, %0d flits over one hop, five credits", count);
    restart();
    for (int i = 0; i < count; i++) queue_packet(0, 1, `YNK_CLS_M_RSP, 1, 0);
    first = cycle;
    wait_delivered(5000);
    last = cycle;
    $display("  %0d flits in %0d cycles", count, last - first);
    if (last - first > count + 10) error("stream slower than one flit per cycle");
    finish_test("stream", start);
  endtask

  // Two two-flit snoops crossing on the default tree
  task automatic test_broadcast_cross();
    int start = errors;
    $display("test broadcast_cross: two-flit snoops from (0,0) and (%0d,0) at once", MESH_X - 1);
    restart();
    queue_packet(0, 0, `YNK_CLS_C_SNP, 2, 1);
    queue_packet(MESH_X - 1, MESH_X - 1, `YNK_CLS_C_SNP, 2, 1);
    wait_delivered(2000);
    repeat (4) begin
      queue_packet(0, 0, `YNK_CLS_C_SNP, 2, 1);
      queue_packet(MESH_X - 1, MESH_X - 1, `YNK_CLS_C_SNP, 2, 1);
      queue_packet(tile_endpoint(MESH_X / 2, 0, 0), 0, `YNK_CLS_C_SNP, 2, 1);
    end
    wait_delivered(4000);
    finish_test("broadcast_cross", start);
  endtask

  // Every tile floods the default tree with snoops at once
  task automatic test_snoop_flood();
    int start = errors;
    int count = 16;
    longint unsigned first;
    $display("test snoop_flood: %0d snoops of one or two flits from every tile at once", count);
    restart();
    for (int k = 0; k < count; k++)
      for (int t = 0; t < T; t++) queue_packet(t, t, `YNK_CLS_C_SNP, 1 + (k + t) % 2, 1);
    first = cycle;
    wait_delivered(20000);
    $display("  every copy delivered %0d cycles after the snoops were queued", cycle - first);
    finish_test("snoop_flood", start);
  endtask

  // Two partitions split at MESH_X/2. Each is spanned by its part of row 0 and every one of its
  // columns, a BFS tree from its corner on row 0.
  localparam int SPLIT = MESH_X / 2;

  typedef struct {
    int router;
    int code;
    int port;
    int src;
    int reason;
    int la_port;
  } trim_event_t;

  int model_copies[T];
  trim_event_t model_trims[$];
  int trim_expected[T];
  int trim_logged[T];
  int trim_unexpected[T];
  int trim_lost[T];
  string trim_first[T];

  function automatic string place(int t);
    return $sformatf("(%0d,%0d)", t % MESH_X, t / MESH_X);
  endfunction

  function automatic logic [RX_W-1:0] split_route(int x, int y);
    logic [RX_W-1:0] route = default_route(x, y);
    int low = (x < SPLIT) ? 0 : SPLIT;
    int high = (x < SPLIT) ? SPLIT - 1 : MESH_X - 1;
    route[`YNK_RX_PART] = (x < SPLIT) ? 4'd0 : 4'd1;
    route[`YNK_RX_TREE] = column_tree(x, y, low, high);
    return route;
  endfunction

  task automatic load_routes(bit split);
    for (int y = 0; y < MESH_Y; y++)
    for (int x = 0; x < MESH_X; x++)
    cfg_route[tile_endpoint(x, y, 0)*RX_W+:RX_W] = split ? split_route(x, y) : default_route(x, y);
  endtask

  function automatic logic [RX_W-1:0] route_of(int t);
    return cfg_route[t*RX_W+:RX_W];
  endfunction

  // Replace one router's tree bits and clear some of its DOM C bits
  task automatic set_tree(int x, int y, logic [3:0] tree, logic [3:0] conn_clear);
    logic [RX_W-1:0] route = route_of(tile_endpoint(x, y, 0));
    logic [`YNK_NR_W-1:0] dom = route[`YNK_RX_DOM];
    dom[`YNK_NR_C] = dom[`YNK_NR_C] & ~conn_clear;
    route[`YNK_RX_DOM] = dom;
    route[`YNK_RX_TREE] = tree;
    cfg_route[tile_endpoint(x, y, 0)*RX_W+:RX_W] = route;
  endtask

  task automatic set_member(int x, int y, bit member);
    logic [RX_W-1:0] route = route_of(tile_endpoint(x, y, 0));
    route[`YNK_RX_MEMBER] = member;
    cfg_route[tile_endpoint(x, y, 0)*RX_W+:RX_W] = route;
  endtask

  function automatic int neighbour(int t, int port);
    int x = t % MESH_X;
    int y = t / MESH_X;
    case (port)
      `YNK_PORT_N: y++;
      `YNK_PORT_E: x++;
      `YNK_PORT_S: y--;
      default: x--;
    endcase
    if (x < 0 || x >= MESH_X || y < 0 || y >= MESH_Y) return -1;
    return tile_endpoint(x, y, 0);
  endfunction

  // Tile field of event data, {y, x} with three bits each
  function automatic int tile_field(int t);
    return (t / MESH_X) * 8 + t % MESH_X;
  endfunction

  // Follow one snoop along the configured tree bits, as the broadcast rules replicate it. A head
  // that loses ports logs one event, reason 4 when the partition check removed one and reason 3
  // when only clear DOM C bits did. Only a snoop from the tile NI has a known LA_PORT (NONE),
  // so the LA_PORT of a forwarded copy is not checked.
  task automatic snoop_model(int src);
    int router_q[$];
    int port_q[$];
    int steps = 0;
    logic [3:0] part = route_of(src)[`YNK_RX_PART];
    for (int t = 0; t < T; t++) model_copies[t] = 0;
    router_q.push_back(src);
    port_q.push_back(`YNK_PORT_L);
    while (router_q.size() > 0 && steps <= 4 * T) begin
      int router = router_q.pop_front();
      int arrived = port_q.pop_front();
      logic [RX_W-1:0] route = route_of(router);
      logic [`YNK_NR_W-1:0] dom = route[`YNK_RX_DOM];
      logic [3:0] set = route[`YNK_RX_TREE];
      int reason = 0;
      steps++;
      if (arrived < 4) set[arrived] = 1'b0;
      if (route[`YNK_RX_MEMBER] && router != src) model_copies[router]++;
      for (int q = 0; q < 4; q++) begin
        if (set[q]) begin
          int next = neighbour(router, q);
          int cause = 0;
          if (!dom[q] || next < 0) cause = 3;
          else if (route_of(next)[`YNK_RX_PART] != part) cause = 4;
          if (cause == 0) begin
            router_q.push_back(next);
            port_q.push_back((q + 2) % 4);
          end else if (reason != 4) reason = cause;
        end
      end
      if (reason != 0)
        model_trims.push_back('{router, reason == 3 ? int'(`YNK_EVT_CONN_DROP) :
                                int'(`YNK_EVT_PART_DROP), arrived, src, reason,
                                arrived == `YNK_PORT_L ? int'(`YNK_PORT_NONE) : -1});
    end
    if (steps > 4 * T) error($sformatf("model: the snoop from %s loops", place(src)));
    for (int t = 0; t < T; t++) begin
      if (model_copies[t] > 1)
        error($sformatf("model: tile %s gets %0d copies", place(t), model_copies[t]));
      if (model_copies[t] > 0 && route_of(t)[`YNK_RX_PART] != part)
        error($sformatf("model: tile %s is outside the partition of %s", place(t), place(src)));
    end
  endtask

  // Queue a one-flit snoop and expect the copies that the model found
  function automatic int queue_snoop(int src);
    rf_t flit = make_flit(src, src, `YNK_CLS_C_SNP, 1'b1, 1'b1, 1'b1);
    int copies = 0;
    flit[`YNK_RF_PART] = route_of(src)[`YNK_RX_PART];
    packet_q[src].push_back(flit);
    inject_cycle[flit[PAYLOAD_LSB+:64]] = 0;
    create_cycle[flit[PAYLOAD_LSB+:64]] = cycle;
    for (int t = 0; t < T; t++) begin
      for (int c = 0; c < model_copies[t]; c++) begin
        expect_q[stream_key(t, src, `YNK_CLS_C_SNP)].push_back(flit);
        expected_total++;
        copies++;
      end
    end
    return copies;
  endfunction

  // Wait for every copy and for idle routers, then check that every L slot was freed
  task automatic settle(int limit);
    int waited = 0;
    wait_delivered(limit);
    repeat (4) @(posedge clk);
    while (idle != '1 && waited < 500) begin
      @(posedge clk);
      waited++;
    end
    if (idle != '1) error($sformatf("routers not idle %0d cycles after the last copy", waited));
    repeat (16) @(posedge clk);
    for (int e = 0; e < T; e++)
    for (int v = 0; v < NUM_VC; v++)
    if (credit[e][v] != VC_DEPTH)
      error($sformatf("tile %s holds %0d of %0d credits on VC %0d", place(e), credit[e][v],
                      VC_DEPTH, v));
  endtask

  function automatic bit trim_matches(trim_event_t trim, seen_event_t seen);
    logic [5:0] detail = seen.data[`YNK_ED_DETAIL];
    return seen.router == trim.router && seen.code == trim.code &&
        seen.data[`YNK_ED_CLS] == `YNK_CLS_C_SNP && int'(seen.data[`YNK_ED_PORT]) == trim.port &&
        int'(seen.data[`YNK_ED_SRC]) == tile_field(trim.src) &&
        int'(seen.data[`YNK_ED_DST]) == tile_field(trim.src) &&
        int'(detail[5:3]) == trim.reason && (trim.la_port < 0 || int'(detail[2:0]) == trim.la_port);
  endfunction

  // Match the logged events one to one against the model's trims
  task automatic check_events(bit allow_lost);
    int missing[T];
    for (int t = 0; t < T; t++) missing[t] = 0;
    foreach (model_trims[k]) trim_expected[model_trims[k].router]++;
    foreach (seen_events[i]) begin
      int found = -1;
      for (int k = 0; k < model_trims.size() && found < 0; k++)
      if (trim_matches(model_trims[k], seen_events[i])) found = k;
      if (found >= 0) begin
        model_trims.delete(found);
        trim_logged[seen_events[i].router]++;
      end else begin
        string text;
        text = $sformatf(
            "event %0d, class %0d, port %0d, source %0d, destination %0d, detail %0d",
            seen_events[i].code,
            seen_events[i].data[`YNK_ED_CLS],
            seen_events[i].data[`YNK_ED_PORT],
            seen_events[i].data[`YNK_ED_SRC],
            seen_events[i].data[`YNK_ED_DST],
            seen_events[i].data[`YNK_ED_DETAIL]
        );
        if (trim_unexpected[seen_events[i].router] == 0) trim_first[seen_events[i].router] = text;
        trim_unexpected[seen_events[i].router]++;
        error($sformatf("router %s logged %s", place(seen_events[i].router), text));
      end
    end
    foreach (model_trims[k]) begin
      missing[model_trims[k].router]++;
      if (!allow_lost)
        error($sformatf(
              "router %s logged no event %0d for the snoop from %s on port %0d (detail %0d)",
              place(model_trims[k].router),
              model_trims[k].code,
              place(model_trims[k].src),
              model_trims[k].port,
              model_trims[k].la_port < 0 ? model_trims[k].reason * 8 :
                  model_trims[k].reason * 8 + model_trims[k].la_port
              ));
    end
    for (int t = 0; t < T; t++) begin
      trim_lost[t] += lost_events[t];
      if (!allow_lost && lost_events[t] != 0)
        error($sformatf("router %s lost %0d events", place(t), lost_events[t]));
      if (allow_lost && missing[t] != lost_events[t])
        error($sformatf("router %s missed %0d expected events and counted %0d lost", place(t),
                        missing[t], lost_events[t]));
      lost_events[t] = 0;
    end
    model_trims.delete();
    seen_events.delete();
  endtask

  // Send one snoop from every member tile one at a time, then from all at once
  task automatic run_trim_case(string label);
    int snoops = 0;
    int copies = 0;
    int trims = 0;
    restart();
    events_expected = 1'b1;
    for (int t = 0; t < T; t++) begin
      trim_expected[t] = 0;
      trim_logged[t] = 0;
      trim_unexpected[t] = 0;
      trim_lost[t] = 0;
      trim_first[t] = "";
    end

    // Check each snoop's events on their own
    for (int t = 0; t < T; t++) begin
      if (route_of(t)[`YNK_RX_MEMBER]) begin
        snoop_model(t);
        trims += model_trims.size();
        copies += queue_snoop(t);
        snoops++;
        settle(2000);
        check_events(1'b0);
      end
    end
    $display("  %s: %0d snoops one at a time, %0d copies and %0d trim events expected", label,
             snoops, copies, trims);

    // Send them all at once, counting lost events as logged
    copies = 0;
    trims  = 0;
    for (int t = 0; t < T; t++) begin
      if (route_of(t)[`YNK_RX_MEMBER]) begin
        snoop_model(t);
        copies += queue_snoop(t);
      end
    end
    trims = model_trims.size();
    settle(5000);
    check_events(1'b1);
    $display("  %s: %0d snoops at once, %0d copies and %0d trim events expected", label, snoops,
             copies, trims);
    for (int t = 0; t < T; t++) begin
      if (trim_expected[t] + trim_unexpected[t] > 0)
        $display("  %s: router %s expected %0d events, matched %0d, %0d lost, %0d unexpected",
                 label, place(t), trim_expected[t], trim_logged[t], trim_lost[t],
                 trim_unexpected[t]);
      if (trim_unexpected[t] > 0) $display("    first unexpected: %s", trim_first[t]);
    end
  endtask

  // Snoop sets trimmed at the partition boundary, and a set empty from the start
  task automatic test_snoop_trim();
    int start = errors;
    int top = MESH_Y - 1;
    logic [3:0] tree;
    $display("test snoop_trim: two partitions split at x = %0d, snoops from every member tile",
             SPLIT);

    // Add a tree port across the boundary on each side, with its C bit set on the left
    load_routes(1'b1);
    tree = route_of(tile_endpoint(SPLIT - 1, top, 0))[`YNK_RX_TREE];
    set_tree(SPLIT - 1, top, tree | 4'b0010, 4'b0000);
    tree = route_of(tile_endpoint(SPLIT, 0, 0))[`YNK_RX_TREE];
    set_tree(SPLIT, 0, tree | 4'b1000, 4'b1000);
    run_trim_case("extra tree ports");

    // Leave each boundary leaf only its tree port across the boundary
    load_routes(1'b1);
    set_tree(SPLIT - 1, top, 4'b0010, 4'b0000);
    set_tree(SPLIT, top, 4'b1000, 4'b1000);
    run_trim_case("boundary ports only");

    // Trim two ports of one head, one by its C bit and one by the partition check
    load_routes(1'b1);
    tree = route_of(tile_endpoint(SPLIT - 1, top, 0))[`YNK_RX_TREE];
    set_tree(SPLIT - 1, top, tree | 4'b1010, 4'b1000);
    run_trim_case("two ports at one router");

    // Take a leaf out of its partition's members, so its set is empty
    load_routes(1'b1);
    set_member(0, top, 1'b0);
    run_trim_case("leaf not a member");

    load_routes(1'b0);
    finish_test("snoop_trim", start);
  endtask

  // Mean and 99th percentile of a latency sample
  function automatic string latency_text(int samples[$]);
    real sum = 0.0;
    int sorted[$];
    if (samples.size() == 0) return "no samples";
    sorted = samples;
    sorted.sort();
    foreach (sorted[i]) sum += sorted[i];
    return $sformatf("mean %.1f, 99th percentile %0d, largest %0d cycles", sum / sorted.size(),
                     sorted[(sorted.size()*99)/100], sorted[$]);
  endfunction

  // Largest source queue, in flits
  function automatic int backlog_max(output int endpoint);
    int largest = 0;
    endpoint = 0;
    for (int e = 0; e < E; e++)
      if (packet_q[e].size() > largest) begin
        largest  = packet_q[e].size();
        endpoint = e;
      end
    return largest;
  endfunction

  // Uniform random load offered open loop, with link noise when the plusargs set it.
  // The load is accepted in full when every source queue holds at most BACKLOG_LIMIT
  // flits at the end of the window, as in the top-level load tests.
  localparam int BACKLOG_LIMIT = 16;

  // Fraction of a link that the busiest channel may carry at the offered load
  localparam int LINK_MARGIN_PER_MILLE = 500;

  task automatic test_random(string name, int cycles, bit with_bcast, bit need_noise);
    int start = errors;
    int warmup = 1000;
    int target = 300;
    int per_mille;
    int peak = 0;
    int cap;
    string peak_at = "unnamed";
    int sampled_max = 0;
    int backlog;
    int endpoint;
    real offered;
    real accepted;
    real delivered;
    void'($value$plusargs("load_rate=%d", target));
    void'($value$plusargs("load_window=%d", cycles));
    void'($value$plusargs("peak_at=%s", peak_at));

    // Cap the load by the busiest channel that the configuration checker found
    if (!$value$plusargs("peak_link=%d", peak) || peak <= 0) begin
      error("no +peak_link from the configuration checker (dv/config/ynk_cfgcheck.py --mesh-bench)");
      finish_test(name, start);
      return;
    end
    cap = (LINK_MARGIN_PER_MILLE * 1000) / peak;
    per_mille = (target < cap) ? target : cap;
    $display("test %s: busiest channel %s carries %0d.%03d flits per cycle per flit offered, so %0d.%03d of a link allows %0d.%03d",
             name, peak_at, peak / 1000, peak % 1000, LINK_MARGIN_PER_MILLE / 1000,
             LINK_MARGIN_PER_MILLE % 1000, cap / 1000, cap % 1000);
    $display("test %s: %0d.%03d flits per endpoint per cycle offered open loop, %0d endpoints,",
             name, per_mille / 1000, per_mille % 1000, E);
    $display("  %0d cycles of warm-up and %0d measured, snoops %0d", warmup, cycles, with_bcast);
    restart();
    eject_stall_percent = 10;
    bcast_enable = with_bcast;
    offer_rate = per_mille / 1000.0;

    // Warm up, then count offered, accepted and delivered flits over the window
    repeat (warmup) @(posedge clk);
    window_start = cycle;
    window_end = cycle + cycles;
    measuring = 1'b1;
    for (int c = 0; c < cycles; c++) begin
      @(posedge clk);
      if (c % 256 == 0) begin
        backlog = backlog_max(endpoint);
        if (backlog > sampled_max) sampled_max = backlog;
      end
      if (c % 1000 == 999)
        $display("  %0d of %0d cycles measured, %0d flits accepted, largest queue %0d flits",
                 c + 1, cycles, window_accepted, sampled_max);
    end
    measuring = 1'b0;
    offer_rate = 0.0;
    backlog = backlog_max(endpoint);

    // Report the window
    offered = real'(window_offered) / (E * cycles);
    accepted = real'(window_accepted) / (E * cycles);
    delivered = real'(window_delivered) / (E * cycles);
    $display("  offered %.4f, accepted %.4f, delivered %.4f flits per endpoint per cycle", offered,
             accepted, delivered);
    $display("  source queues at the end %0d flits at most (endpoint %0d), %0d sampled, limit %0d",
             backlog, endpoint, sampled_max, BACKLOG_LIMIT);
    if (offered < per_mille / 1000.0 - 3.0 / cycles)
      error($sformatf("offered load %.4f below %0d.%03d", offered, per_mille / 1000,
                      per_mille % 1000));
    if (window_accepted + E * BACKLOG_LIMIT < window_offered)
      error($sformatf("%0d flits accepted of %0d offered", window_accepted, window_offered));
    if (backlog > BACKLOG_LIMIT)
      error($sformatf("endpoint %0d still holds %0d offered flits, limit %0d", endpoint, backlog,
                      BACKLOG_LIMIT));

    // Drain, then report latency of the flits offered in the window
    wait_delivered(20000);
    $display("  %0d flits injected, %0d delivered, %0d expected", injected, ejected,
             expected_total);
    $display("  latency of %0d flits from injection: %s", window_latency.size(),
             latency_text(window_latency));
    $display("  latency from the offer, source queue included: %s",
             latency_text(window_source_latency));
    $display("  %0d of %0d flits and %0d of %0d sideband words damaged",
             ynk_channel_stats_pkg::flit_flips, ynk_channel_stats_pkg::flit_words,
             ynk_channel_stats_pkg::sb_flips, ynk_channel_stats_pkg::sb_words);
    if (need_noise && (ynk_channel_stats_pkg::flit_flips == 0 ||
                       ynk_channel_stats_pkg::sb_flips == 0))
      error("no bit errors were injected, set +ynk_flit_err and +ynk_sb_err");
    finish_test(name, start);
  endtask

  initial begin
    string name;
    for (int y = 0; y < MESH_Y; y++)
    for (int x = 0; x < MESH_X; x++) begin
      cfg_route[(y*MESH_X+x)*RX_W+:RX_W] = default_route(x, y);
      cfg_link[(y*MESH_X+x)*LC_W+:LC_W]  = {8'd16, 8'd64, 8'd32, 8'd64, 8'd64, 8'd8};
    end
    if (!$value$plusargs("test=%s", name)) name = "all";
    if (name == "all" || name == "zero_load") test_zero_load();
    if (name == "all" || name == "stream") test_stream();
    if (name == "all" || name == "broadcast_cross") test_broadcast_cross();
    if (name == "all" || name == "snoop_flood") test_snoop_flood();
    if (name == "all" || name == "random") test_random("random", 3000, 1'b1, 1'b0);
    if (name == "noise") test_random("noise", 10000, 1'b1, 1'b1);
    if (name == "snoop_trim") test_snoop_trim();
    print_totals();
    $finish;
  end

  initial begin
    #10000000;
    $display("ERROR: simulation time-out");
    print_totals(1'b1);
    $finish;
  end

endmodule
