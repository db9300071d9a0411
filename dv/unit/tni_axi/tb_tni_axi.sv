// Tile NI AXI side unit testbench
`include "ynk_defs.vh"

module tb_tni_axi;

`ifdef TB_ENTRIES
  localparam int TNI_ENTRIES = `TB_ENTRIES;
`else
  localparam int TNI_ENTRIES = 64;
`endif
`ifdef TB_DATA_WIDTH
  localparam int DATA_WIDTH = `TB_DATA_WIDTH;
  localparam int FLIT_WIDTH = `TB_FLIT_WIDTH;
`else
  localparam int DATA_WIDTH = 256;
  localparam int FLIT_WIDTH = 256;
`endif
  localparam int ADDR_WIDTH = 40;
  localparam int ID_W = 8;
  localparam int MESH_X = 8;
  localparam int MESH_Y = 8;
  localparam int NUM_CTRL = MESH_Y;
  localparam int RF_W = `YNK_RF_W(FLIT_WIDTH);
  localparam int STRB_W = DATA_WIDTH / 8;

  // A data flit carries one half line, and the line is two full-size beats
  localparam int HALF = STRB_W;
  localparam int LINE = 2 * HALF;
  localparam int LINE_LSB = $clog2(LINE);
  localparam int MAXS = $clog2(STRB_W);
  localparam int OWN_X = 2;
  localparam int OWN_Y = 3;
  localparam int OWN_PART = 3;
  localparam int LATENCY_BUDGET = 4;

  typedef logic [RF_W-1:0] flit_t;
  typedef longint unsigned addr_t;

  // Clock and reset
  logic clk = 1'b0;
  always #1 clk = ~clk;
  logic rst_n = 1'b0;
  logic init_done = 1'b0;
  longint unsigned edge_count = 0;
  always @(posedge clk) edge_count <= edge_count + 1;
  logic [`YNK_NET_TIME_W-1:0] net_time = '0;
  always @(posedge clk) net_time <= net_time + 1'b1;

  // Configuration
  logic [`YNK_RX_W-1:0] cfg_route;
  logic [3:0] cfg_part = 4'(OWN_PART);
  logic [ADDR_WIDTH-1:0] cfg_win_base = '0;
  logic [ADDR_WIDTH-1:0] cfg_win_limit = '1;
  logic [NUM_CTRL-1:0] cfg_ctrl_en = '1;
  logic [31:0] cfg_token = 32'd0;
  logic [31:0] cfg_timeouts = {16'd256, 16'd1024};
  logic [3:0] cfg_epoch = 4'd5;
  logic cfg_stop_mreq = 1'b0;

  // AXI and flit signals
  logic awvalid = 0, awready;
  logic [ID_W-1:0] awid;
  logic [ADDR_WIDTH-1:0] awaddr;
  logic [7:0] awlen;
  logic [2:0] awsize;
  logic [1:0] awburst;
  logic [3:0] awcache;
  logic wvalid = 0, wready;
  logic [DATA_WIDTH-1:0] wdata;
  logic [STRB_W-1:0] wstrb;
  logic wlast;
  logic bvalid, bready = 0;
  logic [ID_W-1:0] bid;
  logic [1:0] bresp;
  logic arvalid = 0, arready;
  logic [ID_W-1:0] arid;
  logic [ADDR_WIDTH-1:0] araddr;
  logic [7:0] arlen;
  logic [2:0] arsize;
  logic [1:0] arburst;
  logic [3:0] arcache;
  logic rvalid, rready = 0;
  logic [ID_W-1:0] rid;
  logic [DATA_WIDTH-1:0] rdata;
  logic [1:0] rresp;
  logic rlast;
  logic mreq_valid, mreq_ready = 0;
  flit_t mreq_flit;
  logic mrsp_valid = 0, mrsp_ready;
  flit_t mrsp_flit;
  logic idle_mreq, idle_mrsp, evt_valid;
  logic [`YNK_EVT_CODE_W-1:0] evt_code;
  logic [`YNK_EVT_DATA_W-1:0] evt_data;

  ynk_tni_axi #(
      .FLIT_WIDTH  (FLIT_WIDTH),
      .DATA_WIDTH  (DATA_WIDTH),
      .ADDR_WIDTH  (ADDR_WIDTH),
      .AXI_ID_WIDTH(ID_W),
      .TNI_ENTRIES (TNI_ENTRIES),
      .MESH_X      (MESH_X),
      .MESH_Y      (MESH_Y)
  ) dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .coord_x       (3'(OWN_X)),
      .coord_y       (3'(OWN_Y)),
      .init_done     (init_done),
      .cfg_route     (cfg_route),
      .cfg_part      (cfg_part),
      .cfg_win_base  (cfg_win_base),
      .cfg_win_limit (cfg_win_limit),
      .cfg_ctrl_en   (cfg_ctrl_en),
      .cfg_token     (cfg_token),
      .cfg_timeouts  (cfg_timeouts),
      .cfg_epoch     (cfg_epoch),
      .cfg_stop_mreq (cfg_stop_mreq),
      .net_tick      (net_time[`YNK_NET_TIME_W-1:`YNK_TICK_SHIFT]),
      .s_axi_awvalid (awvalid),
      .s_axi_awready (awready),
      .s_axi_awid    (awid),
      .s_axi_awaddr  (awaddr),
      .s_axi_awlen   (awlen),
      .s_axi_awsize  (awsize),
      .s_axi_awburst (awburst),
      .s_axi_awlock  (1'b0),
      .s_axi_awcache (awcache),
      .s_axi_awprot  (3'd2),
      .s_axi_awqos   (4'd1),
      .s_axi_awregion(4'd0),
      .s_axi_wvalid  (wvalid),
      .s_axi_wready  (wready),
      .s_axi_wdata   (wdata),
      .s_axi_wstrb   (wstrb),
      .s_axi_wlast   (wlast),
      .s_axi_bvalid  (bvalid),
      .s_axi_bready  (bready),
      .s_axi_bid     (bid),
      .s_axi_bresp   (bresp),
      .s_axi_arvalid (arvalid),
      .s_axi_arready (arready),
      .s_axi_arid    (arid),
      .s_axi_araddr  (araddr),
      .s_axi_arlen   (arlen),
      .s_axi_arsize  (arsize),
      .s_axi_arburst (arburst),
      .s_axi_arlock  (1'b0),
      .s_axi_arcache (arcache),
      .s_axi_arprot  (3'd2),
      .s_axi_arqos   (4'd1),
      .s_axi_arregion(4'd0),
      .s_axi_rvalid  (rvalid),
      .s_axi_rready  (rready),
      .s_axi_rid     (rid),
      .s_axi_rdata   (rdata),
      .s_axi_rresp   (rresp),
      .s_axi_rlast   (rlast),
      .m_mreq_valid  (mreq_valid),
      .m_mreq_ready  (mreq_ready),
      .m_mreq_flit   (mreq_flit),
      .s_mrsp_valid  (mrsp_valid),
      .s_mrsp_ready  (mrsp_ready),
      .s_mrsp_flit   (mrsp_flit),
      .s_mrsp_cut    (1'b0),
      .idle_mreq     (idle_mreq),
      .idle_mrsp     (idle_mrsp),
      .evt_valid     (evt_valid),
      .evt_code      (evt_code),
      .evt_data      (evt_data)
  );

  // Bookkeeping
  `include "ynk_unit_results.svh"
  int errors = 0;

  task automatic error(string msg);
    errors++;
    if (errors <= 20) $display("  ERROR @%0d: %s", edge_count, msg);
  endtask

  // Reference helpers, written from the interface rules
  function automatic byte unsigned init_byte(addr_t a);
    return byte'((a * 37) ^ (a >> 7) ^ 8'h5a);
  endfunction

  function automatic int ctrl_of(addr_t a);
    return int'((a >> 6) % NUM_CTRL);
  endfunction

  function automatic int ctrl_x(int k);
    return (k < NUM_CTRL / 2) ? 0 : MESH_X - 1;
  endfunction

  function automatic int ctrl_y(int k);
    return 2 * (k % (NUM_CTRL / 2)) + 1;
  endfunction

  function automatic int ctrl_from_xy(int x, int y);
    return (x == 0) ? (y - 1) / 2 : NUM_CTRL / 2 + (y - 1) / 2;
  endfunction

  // Memories: the master's reference and the controllers'
  byte unsigned ref_mem[addr_t];
  byte unsigned tgt_mem[addr_t];

  function automatic byte unsigned ref_rd(addr_t a);
    return ref_mem.exists(a) ? ref_mem[a] : init_byte(a);
  endfunction

  function automatic byte unsigned tgt_rd(addr_t a);
    return tgt_mem.exists(a) ? tgt_mem[a] : init_byte(a);
  endfunction

  // Lines that the controller model answers with SLVERR
  bit poison_en = 0;
  function automatic bit poisoned(addr_t a);
    addr_t line = a >> 6;
    return poison_en && ((line ^ (line >> 4)) % 11 == 3);
  endfunction

  // Beat addresses of a burst
  function automatic void beat_addrs(addr_t addr, int len, int size, int burst, ref addr_t a[$]);
    addr_t bytes = addr_t'(1) << size;
    addr_t total = bytes * addr_t'(len + 1);
    addr_t aligned = addr & ~(bytes - 1);
    addr_t lower = (total != 0) ? (addr / total) * total : addr;
    addr_t cur = addr;
    a.delete();
    for (int i = 0; i <= len; i++) begin
      a.push_back(cur);
      if (burst == 0) continue;
      cur = (i == 0 ? aligned : cur) + bytes;
      if (burst == 2 && cur >= lower + total) cur = lower;
    end
  endfunction

  // Expected response of a burst before the controllers see it
  function automatic bit [1:0] ref_check(addr_t addr, int len, int size, int burst);
    addr_t a[$];
    addr_t bytes = addr_t'(1) << size;
    if (size > MAXS || burst == 3) return `YNK_RESP_SLVERR;
    if (burst == 2 && (!(len inside {1, 3, 7, 15}) || (addr % bytes) != 0)) return `YNK_RESP_SLVERR;
    if (burst == 0 && len > 15) return `YNK_RESP_SLVERR;
    if (burst == 1 && ((addr & 12'hfff & ~(bytes - 1)) + bytes * addr_t'(len + 1) > 4096))
      return `YNK_RESP_SLVERR;
    beat_addrs(addr, len, size, burst, a);
    foreach (a[i]) begin
      addr_t lo = a[i];
      addr_t hi = (a[i] & ~(bytes - 1)) + bytes - 1;
      if (lo < addr_t'(cfg_win_base) || hi > addr_t'(cfg_win_limit)) return `YNK_RESP_DECERR;
      if (!cfg_ctrl_en[ctrl_of(lo)] || !cfg_ctrl_en[ctrl_of(hi)]) return `YNK_RESP_DECERR;
    end
    return `YNK_RESP_OKAY;
  endfunction

  // Expected R beats and B responses, queued per ID
  typedef struct {
    logic [DATA_WIDTH-1:0] data;
    logic [STRB_W-1:0] mask;
    logic [1:0] resp;
    bit last;
    int serial;
  } rbeat_t;

  typedef struct {
    logic [1:0] resp;
    int serial;
  } bexp_t;

  rbeat_t exp_r[256][$];
  bexp_t exp_b[256][$];
  int outstanding = 0;

  // Lines of bursts in flight, used to keep random traffic free of races
  typedef struct {
    int serial;
    addr_t lo;
    addr_t hi;
    bit write;
  } range_t;
  range_t busy_ranges[$];
  int serial_count = 0;

  function automatic bit range_conflict(addr_t lo, addr_t hi, bit write);
    foreach (busy_ranges[i])
      if (!(hi < busy_ranges[i].lo || lo > busy_ranges[i].hi) && (write || busy_ranges[i].write))
        return 1;
    return 0;
  endfunction

  function automatic void range_release(int serial);
    foreach (busy_ranges[i])
      if (busy_ranges[i].serial == serial) begin
        busy_ranges.delete(i);
        return;
      end
  endfunction

  // AXI master queues
  typedef struct {
    logic [ID_W-1:0] id;
    addr_t addr;
    int len;
    int size;
    int burst;
    logic [3:0] cache;
  } cmd_t;
  typedef struct {
    logic [DATA_WIDTH-1:0] data;
    logic [STRB_W-1:0] strb;
    bit last;
  } wbeat_t;
  cmd_t aw_q[$];
  cmd_t ar_q[$];
  wbeat_t w_q[$];

  // Issue a read and record what it must return
  task automatic axi_read(int id, addr_t addr, int len, int size, int burst, logic [3:0] cache = 4'h2);
    addr_t a[$];
    addr_t bytes = addr_t'(1) << size;
    bit [1:0] resp = ref_check(addr, len, size, burst);
    int serial = serial_count++;
    beat_addrs(addr, len, size, burst, a);
    foreach (a[i]) begin
      rbeat_t b;
      addr_t top = (a[i] & ~(bytes - 1)) + bytes - 1;
      b.data = '0;
      b.mask = '0;
      b.resp = resp;
      if (resp == `YNK_RESP_OKAY && poisoned(a[i])) b.resp = `YNK_RESP_SLVERR;
      if (b.resp == `YNK_RESP_OKAY)
        for (addr_t x = a[i]; x <= top; x++) begin
          b.data[(x%STRB_W)*8+:8] = ref_rd(x);
          b.mask[x%STRB_W] = 1'b1;
        end
      b.last = (i == len);
      b.serial = serial;
      exp_r[id].push_back(b);
    end
    busy_ranges.push_back('{serial, a.min()[0] >> 6, a.max()[0] >> 6, 1'b0});
    ar_q.push_back('{ID_W'(id), addr, len, size, burst, cache});
    outstanding++;
  endtask

  // Issue a write with random data and strobes
  task automatic axi_write(int id, addr_t addr, int len, int size, int burst, logic [3:0] cache = 4'h2,
                           bit full_strb = 0);
    addr_t a[$];
    addr_t bytes = addr_t'(1) << size;
    bit [1:0] resp = ref_check(addr, len, size, burst);
    bit [1:0] worst = resp;
    int serial = serial_count++;
    beat_addrs(addr, len, size, burst, a);
    foreach (a[i]) begin
      wbeat_t w;
      addr_t top = (a[i] & ~(bytes - 1)) + bytes - 1;
      for (int k = 0; k < DATA_WIDTH / 32; k++) w.data[k*32+:32] = $urandom;
      w.strb = '0;
      if (dirty_strb) w.strb = STRB_W'({$urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom});
      for (addr_t x = a[i]; x <= top; x++) w.strb[x%STRB_W] = full_strb ? 1'b1 : 1'($urandom % 4 != 0);
      w.last = (i == len);
      w_q.push_back(w);
      if (resp == `YNK_RESP_OKAY && poisoned(a[i])) worst = `YNK_RESP_SLVERR;
    end
    if (worst == `YNK_RESP_OKAY || resp == `YNK_RESP_OKAY)
      foreach (a[i]) begin
        addr_t top = (a[i] & ~(bytes - 1)) + bytes - 1;
        if (resp != `YNK_RESP_OKAY || poisoned(a[i])) continue;
        for (addr_t x = a[i]; x <= top; x++)
          if (w_q[w_q.size()-1-(len-i)].strb[x%STRB_W])
            ref_mem[x] = w_q[w_q.size()-1-(len-i)].data[(x%STRB_W)*8+:8];
      end
    exp_b[id].push_back('{worst, serial});
    busy_ranges.push_back('{serial, a.min()[0] >> 6, a.max()[0] >> 6, 1'b1});
    aw_q.push_back('{ID_W'(id), addr, len, size, burst, cache});
    outstanding++;
  endtask

  // Strobes set on lanes outside the beat, which the NI must ignore
  bit dirty_strb = 0;

  // Back-pressure and gap settings, percent of cycles
  int axi_gap = 0;
  int ready_stall = 0;
  int mreq_stall = 0;

  // Controller model state
  typedef struct {
    int ctrl;
    int tag;
    int gen;
    int epoch;
    bit write;
    addr_t addr;
    int len;
    int size;
    logic [63:0] strb;
    logic [511:0] data;
    bit granted;
    bit device;
    longint due;
    int kind;
  } req_t;
  localparam int KIND_ANSWER = 0;
  localparam int KIND_RETRY = 1;
  localparam int KIND_GRANT = 2;
  localparam int KIND_STALE_EPOCH = 3;
  localparam int KIND_TRUNCATED = 4;
  localparam int KIND_TRUNCATED_HEAD = 5;

  req_t sched_q[$];
  req_t dropped_q[$];
  flit_t rx_flits[$];
  flit_t tx_flits[$];
  int mreq_packets = 0;
  int mreq_granted = 0;
  int rsp_delay_min = 2;
  int rsp_delay_max = 12;
  int retry_pct = 0;
  int grant_delay = 20;
  bit drop_next = 0;
  bit stale_epoch_next = 0;
  bit truncate_next = 0;
  bit truncate_head_next = 0;
  int last_tag = -1;
  logic [`YNK_EVT_DATA_W-1:0] timeout_events[$];
  int mreq_heads = 0;
  longint first_head_edge = -1;
  longint last_head_edge = -1;
  bit line_busy[addr_t];
  int busy_by_ctrl_dev[int];
  bit device_check = 0;
  int evt_stale = 0;
  int evt_timeout = 0;
  int evt_trunc = 0;
  longint ar_edge = -1;
  longint aw_fire_edge = -1;
  longint ar_fire_edge = -1;
  longint head_edge = -1;

  function automatic int halves_of(addr_t addr, int len, int size);
    addr_t bytes = addr_t'(1) << size;
    addr_t first = (addr & (LINE - 1)) & ~(bytes - 1);
    addr_t last = first + bytes * addr_t'(len + 1) - 1;
    if (last > LINE - 1) return -1;
    return ((first < HALF) ? 1 : 2) | ((last >= HALF) ? 2 : 1);
  endfunction

  // A first send carries the tick at which it was loaded, at most 8 ticks ago
  // here, and a resend under a GRANT the tick half a stamp period back
  task automatic check_stamp(logic [`YNK_STAMP_W-1:0] stamp, bit granted);
    logic [`YNK_STAMP_W-1:0] age = net_time[`YNK_NET_TIME_W-1:`YNK_TICK_SHIFT] - stamp;
    int low = granted ? (1 << (`YNK_STAMP_W - 1)) : 0;
    if (int'(age) < low || int'(age) > low + 8)
      error($sformatf("stamp %0d is %0d ticks old, expected %0d to %0d (granted %0d)", stamp, age,
                      low, low + 8, granted));
  endtask

  // Check one M_REQ packet and decide the controller's answer
  task automatic take_packet();
    flit_t h = rx_flits[0];
    logic [FLIT_WIDTH-1:0] p = h[`YNK_RF_CTRL_W+:FLIT_WIDTH];
    req_t r;
    int halves;
    int nflits;
    int la_expect;
    r.write = p[`YNK_HM_WRITE];
    r.addr = addr_t'(p[`YNK_HM_ADDR]);
    r.len = int'(p[`YNK_HM_LEN]);
    r.size = int'(p[`YNK_HM_SIZE]);
    r.tag = int'(p[`YNK_HM_TAG]);
    r.gen = int'(p[`YNK_HM_GEN]);
    r.epoch = int'(p[`YNK_HM_EPOCH]);
    r.granted = p[`YNK_HM_GRANTED];
    r.device = p[`YNK_HM_DEVICE];
    r.strb = p[`YNK_HM_STRB];
    r.ctrl = ctrl_of(r.addr);
    r.data = '0;
    mreq_packets++;
    last_tag = r.tag;
    if (r.granted) mreq_granted++;
    halves = halves_of(r.addr, r.len, r.size);
    nflits = r.write ? 1 + ((halves == 3) ? 2 : 1) : 1;
    if (halves < 0) error($sformatf("packet leaves its line: addr %h len %0d size %0d", r.addr, r.len, r.size));
    if (rx_flits.size() != nflits) error($sformatf("packet of %0d flits, expected %0d", rx_flits.size(), nflits));
    if (p[`YNK_HM_OP] != (r.write ? `YNK_OP_WR : `YNK_OP_RD)) error("opcode does not match WRITE");
    if (r.epoch != cfg_epoch) error("request epoch differs from the NI epoch");
    check_stamp(p[`YNK_HM_STAMP], r.granted);
    if (r.addr < addr_t'(cfg_win_base) || r.addr > addr_t'(cfg_win_limit)) error("request outside the window");
    if (int'(h[`YNK_RF_DST_X]) != ctrl_x(r.ctrl) || int'(h[`YNK_RF_DST_Y]) != ctrl_y(r.ctrl) || !h[`YNK_RF_DST_M])
      error($sformatf("request for controller %0d routed to (%0d,%0d)", r.ctrl, h[`YNK_RF_DST_X], h[`YNK_RF_DST_Y]));
    if (int'(h[`YNK_RF_SRC_X]) != OWN_X || int'(h[`YNK_RF_SRC_Y]) != OWN_Y || int'(h[`YNK_RF_PART]) != OWN_PART)
      error("wrong source or partition");
    la_expect = (ctrl_x(r.ctrl) > OWN_X) ? `YNK_PORT_E : `YNK_PORT_W;
    if (int'(h[`YNK_RF_LA_PORT]) != la_expect) error("wrong lookahead port");
    foreach (rx_flits[i]) begin
      if (rx_flits[i][`YNK_RF_HEAD] != (i == 0) || rx_flits[i][`YNK_RF_TAIL] != (i == nflits - 1))
        error("head or tail flag misplaced");
      if (rx_flits[i][`YNK_RF_CTRL_W-1:6] != h[`YNK_RF_CTRL_W-1:6]) error("route fields differ within a packet");
    end
    if (r.write) begin
      int k = 1;
      addr_t bytes = addr_t'(1) << r.size;
      addr_t first = r.addr & (LINE - 1);
      addr_t last = ((r.addr & (LINE - 1)) & ~(bytes - 1)) + bytes * addr_t'(r.len + 1) - 1;
      for (int b = 0; b < 64; b++)
        if (r.strb[b] && (b < first || b > last)) error($sformatf("strobe outside the packet at byte %0d", b));
      if (halves & 1) r.data[0+:DATA_WIDTH] = rx_flits[k++][`YNK_RF_CTRL_W+:DATA_WIDTH];
      if (halves & 2) r.data[DATA_WIDTH+:DATA_WIDTH] = rx_flits[k++][`YNK_RF_CTRL_W+:DATA_WIDTH];
    end else if (r.strb != '0) error("read with strobes");

    // Lines and Device streams the NI must keep apart
    if (!r.granted) begin
      if (line_busy.exists(r.addr >> LINE_LSB)) error($sformatf("second request to busy line %h", r.addr));
      line_busy[r.addr>>LINE_LSB] = 1;
      if (device_check && r.device) begin
        if (device_busy.exists(r.ctrl)) error("Device request overtook an earlier one");
        device_busy[r.ctrl] = 1;
      end
    end

    r.due = edge_count + rsp_delay_min + $urandom % (rsp_delay_max - rsp_delay_min + 1);
    r.kind = KIND_ANSWER;
    if (!r.granted && ($urandom % 100) < retry_pct) r.kind = KIND_RETRY;
    if (drop_next && !r.granted && r.kind == KIND_ANSWER) begin
      drop_next = 0;
      dropped_q.push_back(r);
      return;
    end
    if (truncate_next && r.kind == KIND_ANSWER && !r.write) begin
      truncate_next = 0;
      r.kind = KIND_TRUNCATED;
    end
    if (truncate_head_next && r.kind == KIND_ANSWER) begin
      truncate_head_next = 0;
      r.kind = KIND_TRUNCATED_HEAD;
    end
    if (stale_epoch_next && r.kind == KIND_ANSWER) begin
      req_t s = r;
      stale_epoch_next = 0;
      s.kind = KIND_STALE_EPOCH;
      s.due = r.due;
      r.due = r.due + 10;
      sched_q.push_back(s);
    end
    sched_q.push_back(r);
  endtask

  // Build the flits of one response
  task automatic build_response(req_t r);
    flit_t f = '0;
    logic [FLIT_WIDTH-1:0] p = '0;
    int op;
    bit bad = poisoned(r.addr);
    int halves = halves_of(r.addr, r.len, r.size);
    f[`YNK_RF_CLS] = `YNK_CLS_M_RSP;
    f[`YNK_RF_DST_X] = 3'(OWN_X);
    f[`YNK_RF_DST_Y] = 3'(OWN_Y);
    f[`YNK_RF_SRC_X] = 3'(ctrl_x(r.ctrl));
    f[`YNK_RF_SRC_Y] = 3'(ctrl_y(r.ctrl));
    f[`YNK_RF_PART] = 4'(OWN_PART);
    f[`YNK_RF_LA_PORT] = `YNK_PORT_L;
    case (r.kind)
      KIND_RETRY: op = `YNK_OP_RETRY;
      KIND_GRANT: op = `YNK_OP_GRANT;
      default: op = r.write ? `YNK_OP_WACK : `YNK_OP_RDATA;
    endcase
    p[`YNK_HM_OP] = 4'(op);
    p[`YNK_HM_TAG] = (r.kind == KIND_GRANT) ? 6'd0 : 6'(r.tag);
    p[`YNK_HM_GEN] = 4'(r.gen);
    p[`YNK_HM_EPOCH] = (r.kind == KIND_STALE_EPOCH) ? 4'(r.epoch + 1) : 4'(r.epoch);
    p[`YNK_HM_RESP] = bad ? `YNK_RESP_SLVERR : `YNK_RESP_OKAY;
    if (r.kind == KIND_STALE_EPOCH) p[`YNK_HM_RESP] = `YNK_RESP_DECERR;
    p[`YNK_HM_WRITE] = r.write;
    f[`YNK_RF_HEAD] = 1'b1;
    tx_flits.push_back(f | (flit_t'(p) << `YNK_RF_CTRL_W));
    if (op == `YNK_OP_RDATA) begin
      logic [511:0] line = '0;
      for (int b = 0; b < LINE; b++) line[b*8+:8] = bad ? 8'h00 : tgt_rd((r.addr & ~addr_t'(LINE - 1)) + addr_t'(b));
      if (r.kind == KIND_STALE_EPOCH) line = ~line;
      f[`YNK_RF_HEAD] = 1'b0;
      if (halves & 1) tx_flits.push_back(f | (flit_t'(line[0+:DATA_WIDTH]) << `YNK_RF_CTRL_W));
      if (halves & 2) tx_flits.push_back(f | (flit_t'(line[DATA_WIDTH+:DATA_WIDTH]) << `YNK_RF_CTRL_W));
    end
    tx_flits[tx_flits.size()-1][`YNK_RF_TAIL] = 1'b1;

    // A router closes a cut packet with an error tail
    if (r.kind == KIND_TRUNCATED) begin
      f[`YNK_RF_HEAD] = 1'b0;
      f[`YNK_RF_TAIL] = 1'b1;
      f[`YNK_RF_ERR] = 1'b1;
      while (tx_flits.size() > 1) void'(tx_flits.pop_back());
      tx_flits[0][`YNK_RF_TAIL] = 1'b0;
      tx_flits.push_back(f);
    end

    // A router closes a packet cut after its head by marking the head itself
    if (r.kind == KIND_TRUNCATED_HEAD) begin
      while (tx_flits.size() > 1) void'(tx_flits.pop_back());
      tx_flits[0][`YNK_RF_TAIL] = 1'b1;
      tx_flits[0][`YNK_RF_ERR] = 1'b1;
    end
  endtask

  // Carry out the request at the controller when its answer is sent
  task automatic execute(req_t r);
    if (r.kind == KIND_ANSWER || r.kind == KIND_TRUNCATED || r.kind == KIND_TRUNCATED_HEAD) begin
      if (r.write && !poisoned(r.addr))
        for (int b = 0; b < LINE; b++)
          if (r.strb[b]) tgt_mem[(r.addr&~addr_t'(LINE-1))+addr_t'(b)] = r.data[b*8+:8];
      line_busy.delete(r.addr >> LINE_LSB);
      if (r.device) device_busy.delete(r.ctrl);
    end
    if (r.kind == KIND_RETRY) begin
      req_t g = r;
      g.kind = KIND_GRANT;
      g.due = edge_count + grant_delay;
      sched_q.push_back(g);
    end
  endtask

  // Controller side, one decision per falling edge
  bit mrsp_fire = 0;
  bit device_busy[int];

  task automatic controller_step();
    // Take M_REQ flits
    mreq_ready = ($urandom % 100) >= mreq_stall;
    if (mreq_valid && mreq_ready) begin
      if (mreq_flit[`YNK_RF_HEAD] && ar_edge >= 0 && head_edge < 0) head_edge = edge_count;
      if (mreq_flit[`YNK_RF_HEAD]) begin
        mreq_heads++;
        if (first_head_edge < 0) first_head_edge = edge_count;
        last_head_edge = edge_count;
      end
      rx_flits.push_back(mreq_flit);
      if (mreq_flit[`YNK_RF_TAIL]) begin
        take_packet();
        rx_flits.delete();
      end
    end

    // Send M_RSP flits, packets whole
    if (mrsp_fire) void'(tx_flits.pop_front());
    if (tx_flits.size() == 0) begin
      int pick = -1;
      int due_count = 0;
      foreach (sched_q[i]) if (sched_q[i].due <= edge_count) due_count++;
      if (due_count > 0) begin
        int n = $urandom % due_count;
        foreach (sched_q[i])
          if (sched_q[i].due <= edge_count) begin
            if (n == 0 && pick < 0) pick = i;
            n--;
          end
        build_response(sched_q[pick]);
        execute(sched_q[pick]);
        sched_q.delete(pick);
      end
    end
    if (mrsp_fire || !mrsp_valid) mrsp_valid = tx_flits.size() > 0 && ($urandom % 100) >= axi_gap;
    if (mrsp_valid) mrsp_flit = tx_flits[0];
    mrsp_fire = mrsp_valid && mrsp_ready;
  endtask

  // AXI master side, one decision per falling edge
  bit aw_fire, w_fire, ar_fire;

  // R beats of one ID kept for the test to judge instead of checked here
  bit collect_en = 0;
  int collect_id = 0;
  rbeat_t collected_r[$];

  task automatic master_step();
    cmd_t c;
    if (aw_fire) void'(aw_q.pop_front());
    if (w_fire) void'(w_q.pop_front());
    if (ar_fire) void'(ar_q.pop_front());

    if (aw_fire || !awvalid) awvalid = aw_q.size() > 0 && ($urandom % 100) >= axi_gap;
    if (awvalid) begin
      c = aw_q[0];
      awid = c.id;
      awaddr = ADDR_WIDTH'(c.addr);
      awlen = 8'(c.len);
      awsize = 3'(c.size);
      awburst = 2'(c.burst);
      awcache = c.cache;
    end
    if (w_fire || !wvalid) wvalid = w_q.size() > 0 && ($urandom % 100) >= axi_gap;
    if (wvalid) begin
      wdata = w_q[0].data;
      wstrb = w_q[0].strb;
      wlast = w_q[0].last;
    end
    if (ar_fire || !arvalid) arvalid = ar_q.size() > 0 && ($urandom % 100) >= axi_gap;
    if (arvalid) begin
      c = ar_q[0];
      arid = c.id;
      araddr = ADDR_WIDTH'(c.addr);
      arlen = 8'(c.len);
      arsize = 3'(c.size);
      arburst = 2'(c.burst);
      arcache = c.cache;
    end
    aw_fire = awvalid && awready;
    w_fire = wvalid && wready;
    ar_fire = arvalid && arready;
    if (ar_fire && ar_edge < 0) ar_edge = edge_count;
    if (aw_fire) aw_fire_edge = edge_count;
    if (ar_fire) ar_fire_edge = edge_count;

    // Check R beats and B responses against the expected queues
    rready = ($urandom % 100) >= ready_stall;
    if (rvalid && rready && collect_en && rid == collect_id) begin
      collected_r.push_back('{rdata, '0, rresp, rlast, -1});
      if (rlast) outstanding--;
    end else if (rvalid && rready) begin
      if (exp_r[rid].size() == 0) error($sformatf("unexpected R beat for ID %0d", rid));
      else begin
        rbeat_t e = exp_r[rid].pop_front();
        if (rresp != e.resp) error($sformatf("ID %0d R resp %0d, expected %0d", rid, rresp, e.resp));
        if (rlast != e.last) error($sformatf("ID %0d RLAST %0d, expected %0d", rid, rlast, e.last));
        for (int b = 0; b < STRB_W; b++)
          if (e.mask[b] && rdata[b*8+:8] !== e.data[b*8+:8]) begin
            error($sformatf("ID %0d R byte lane %0d is %h, expected %h", rid, b, rdata[b*8+:8], e.data[b*8+:8]));
            break;
          end
        if (e.last) begin
          range_release(e.serial);
          outstanding--;
        end
      end
    end
    bready = ($urandom % 100) >= ready_stall;
    if (bvalid && bready) begin
      if (exp_b[bid].size() == 0) error($sformatf("unexpected B for ID %0d", bid));
      else begin
        bexp_t e = exp_b[bid].pop_front();
        if (bresp != e.resp) error($sformatf("ID %0d B resp %0d, expected %0d", bid, bresp, e.resp));
        range_release(e.serial);
        outstanding--;
      end
    end
  endtask

  always @(negedge clk) begin
    if (rst_n) begin
      master_step();
      controller_step();
      if (evt_valid && evt_code == `YNK_EVT_STALE_RSP) evt_stale++;
      if (evt_valid && evt_code == `YNK_EVT_TRUNCATED) evt_trunc++;
      if (evt_valid && evt_code == `YNK_EVT_TNI_TIMEOUT) begin
        evt_timeout++;
        timeout_events.push_back(evt_data);
      end
    end
  end

  // RLAST is low in every reset cycle, from the first one on, like RVALID
  int rlast_in_reset = 0;
  always @(negedge clk) begin
    if (!rst_n && rlast !== 1'b0) begin
      rlast_in_reset++;
      error($sformatf("RLAST %b during reset", rlast));
    end
  end

  // RLAST is low while RVALID is low, also over a last beat left in the R queue by a reset
  always @(negedge clk) begin
    if (rst_n && rvalid === 1'b0 && rlast !== 1'b0) error($sformatf("RLAST %b without RVALID", rlast));
  end

  // Wait until every response is back
  task automatic drain(int limit = 20000);
    int waited = 0;
    while ((outstanding > 0 || aw_q.size() > 0 || ar_q.size() > 0 || w_q.size() > 0) && waited < limit) begin
      @(posedge clk);
      waited++;
    end
    if (outstanding > 0) error($sformatf("%0d bursts still outstanding after %0d cycles", outstanding, limit));
    repeat (4) @(posedge clk);
  endtask

  task automatic reset_models();
    aw_q.delete();
    ar_q.delete();
    w_q.delete();
    sched_q.delete();
    dropped_q.delete();
    rx_flits.delete();
    tx_flits.delete();
    line_busy.delete();
    busy_ranges.delete();
    foreach (exp_r[i]) exp_r[i].delete();
    foreach (exp_b[i]) exp_b[i].delete();
    outstanding = 0;
    awvalid = 0;
    wvalid = 0;
    arvalid = 0;
    mrsp_valid = 0;
    mrsp_fire = 0;
    device_busy.delete();
    aw_fire = 0;
    w_fire = 0;
    ar_fire = 0;
  endtask

  task automatic do_reset();
    rst_n = 0;
    init_done = 0;
    reset_models();
    repeat (4) @(posedge clk);
    rst_n = 1;
    repeat (`YNK_INIT_CYCLES) @(posedge clk);
    init_done = 1;
  endtask

  task automatic finish_test(string name);
    count_test(name, errors);
    errors = 0;
    axi_gap = 0;
    ready_stall = 0;
    mreq_stall = 0;
    retry_pct = 0;
    poison_en = 0;
    dirty_strb = 0;
  endtask

  `include "tb_tni_axi_tests.svh"

  initial begin
    int seed = 1;
    void'($value$plusargs("seed=%d", seed));
    void'($urandom(seed));
    cfg_route = '0;
    cfg_route[`YNK_RX_MEM] = {`YNK_PORT_NONE, 8'b1100_1100, 4'b1111};
    cfg_route[`YNK_RX_PART] = 4'(OWN_PART);
    $display("tile NI AXI side, %0d entries, %0d-bit data, seed %0d", TNI_ENTRIES, DATA_WIDTH, seed);
    do_reset();
    run_tests();
    print_totals();
    $finish;
  end

  // Global time-out
  initial begin
    #4000000;
    $display("FAIL global time-out");
    print_totals(1'b1);
    $finish;
  end

endmodule
