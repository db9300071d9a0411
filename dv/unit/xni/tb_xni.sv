// Target NI unit testbench
`include "ynk_defs.vh"

module tb_xni #(
    parameter int XNI_ENTRIES = 64,
    parameter int VC_DEPTH = 5,
    parameter int DATA_WIDTH = 256,
    parameter int FLIT_WIDTH = 256
);

  // A data flit carries one half line, so the line is two AXI beats of full size
  localparam int HALF = DATA_WIDTH / 8;
  localparam int LINE = 2 * HALF;
  localparam int MAX_SIZE = $clog2(HALF);
  localparam int ADDR_WIDTH = 40;
  localparam int MAX_OUT = XNI_ENTRIES * 5 / 8;
  localparam bit FULL_SIZE = XNI_ENTRIES >= 64;
  localparam int MESH_X = 8;
  localparam int MESH_Y = 8;
  localparam int XID = $clog2(XNI_ENTRIES);
  localparam int RF_W = `YNK_RF_W(FLIT_WIDTH);
  localparam int PL = `YNK_RF_CTRL_W;
  localparam int VC = `YNK_NUM_VC;
  localparam int OWN_X = 0;
  localparam int OWN_Y = 1;

  typedef logic [RF_W-1:0] flit_t;

  // Clock and reset
  logic clk = 1'b0;
  always #1 clk = ~clk;
  int unsigned cycle = 0;
  always @(posedge clk) cycle <= cycle + 1;

  logic rst_n = 1'b0;
  logic ctrl_rst_n = 1'b1;
  logic init_done = 1'b0;
  logic [16*16-1:0] cfg_quota;
  logic [15:0] cfg_grant_timeout = 16'd256;
  logic [VC-1:0] cfg_stop = '0;
  logic drain_exclude = 1'b0;
  logic [`YNK_RX_W-1:0] cfg_route;

  // Router side
  logic s_rtr_valid = 1'b0;
  flit_t s_rtr_flit = '0;
  logic [VC-1:0] s_rtr_credit = '0;
  logic rtr_rx_empty = 1'b1;
  wire m_rtr_valid;
  wire [RF_W-1:0] m_rtr_flit;
  wire [VC-1:0] m_rtr_credit;
  wire ni_reset;

  // AXI
  wire awvalid, arvalid, wvalid, wlast, bready, rready;
  logic awready = 0, arready = 0, wready = 0;
  wire [XID-1:0] awid, arid;
  wire [ADDR_WIDTH-1:0] awaddr, araddr;
  wire [7:0] awlen, arlen;
  wire [2:0] awsize, arsize, awprot, arprot;
  wire [1:0] awburst, arburst;
  wire awlock, arlock;
  wire [3:0] awcache, arcache, awqos, arqos, awregion, arregion;
  wire [DATA_WIDTH-1:0] wdata;
  wire [DATA_WIDTH/8-1:0] wstrb;
  logic bvalid = 0, rvalid = 0, rlast = 0;
  logic [XID-1:0] bid = '0, rid = '0;
  logic [1:0] bresp = '0, rresp = '0;
  logic [DATA_WIDTH-1:0] rdata = '0;
  wire [VC-1:0] idle;
  wire evt_valid, evt_lost;
  wire [3:0] evt_code;
  wire [23:0] evt_data;

  ynk_target_ni #(
      .FLIT_WIDTH(FLIT_WIDTH),
      .DATA_WIDTH(DATA_WIDTH),
      .ADDR_WIDTH(ADDR_WIDTH),
      .XNI_ENTRIES(XNI_ENTRIES),
      .VC_DEPTH(VC_DEPTH),
      .MESH_X(MESH_X),
      .MESH_Y(MESH_Y),
      .CTRL_INDEX(0)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .ctrl_rst_n(ctrl_rst_n),
      .coord_x(3'(OWN_X)),
      .coord_y(3'(OWN_Y)),
      .init_done(init_done),
      .cfg_route(cfg_route),
      .cfg_quota(cfg_quota),
      .cfg_grant_timeout(cfg_grant_timeout),
      .cfg_stop(cfg_stop),
      .drain_exclude(drain_exclude),
      .m_rtr_valid(m_rtr_valid),
      .m_rtr_flit(m_rtr_flit),
      .s_rtr_credit(s_rtr_credit),
      .s_rtr_valid(s_rtr_valid),
      .s_rtr_flit(s_rtr_flit),
      .m_rtr_credit(m_rtr_credit),
      .ni_reset(ni_reset),
      .rtr_rx_empty(rtr_rx_empty),
      .m_axi_awvalid(awvalid),
      .m_axi_awready(awready),
      .m_axi_awid(awid),
      .m_axi_awaddr(awaddr),
      .m_axi_awlen(awlen),
      .m_axi_awsize(awsize),
      .m_axi_awburst(awburst),
      .m_axi_awlock(awlock),
      .m_axi_awcache(awcache),
      .m_axi_awprot(awprot),
      .m_axi_awqos(awqos),
      .m_axi_awregion(awregion),
      .m_axi_wvalid(wvalid),
      .m_axi_wready(wready),
      .m_axi_wdata(wdata),
      .m_axi_wstrb(wstrb),
      .m_axi_wlast(wlast),
      .m_axi_bvalid(bvalid),
      .m_axi_bready(bready),
      .m_axi_bid(bid),
      .m_axi_bresp(bresp),
      .m_axi_arvalid(arvalid),
      .m_axi_arready(arready),
      .m_axi_arid(arid),
      .m_axi_araddr(araddr),
      .m_axi_arlen(arlen),
      .m_axi_arsize(arsize),
      .m_axi_arburst(arburst),
      .m_axi_arlock(arlock),
      .m_axi_arcache(arcache),
      .m_axi_arprot(arprot),
      .m_axi_arqos(arqos),
      .m_axi_arregion(arregion),
      .m_axi_rvalid(rvalid),
      .m_axi_rready(rready),
      .m_axi_rid(rid),
      .m_axi_rdata(rdata),
      .m_axi_rresp(rresp),
      .m_axi_rlast(rlast),
      .idle(idle),
      .evt_valid(evt_valid),
      .evt_code(evt_code),
      .evt_data(evt_data),
      .evt_lost(evt_lost)
  );

  // Results
  `include "ynk_unit_results.svh"
  int errors = 0;

  function automatic void check(bit ok, string what);
    if (!ok) begin
      errors++;
      if (errors <= 20) $display("  error at cycle %0d: %s", cycle, what);
    end
  endfunction

  // Cycle in which each grant slot was last filled
  int slot_filled[XNI_ENTRIES];
  bit slot_was_valid[XNI_ENTRIES];
  always @(posedge clk) begin
    for (int slot = 0; slot < XNI_ENTRIES; slot++) begin
      if (dut.u_grant.slot_valid_reg[slot] && !slot_was_valid[slot]) slot_filled[slot] = cycle;
      slot_was_valid[slot] = dut.u_grant.slot_valid_reg[slot];
    end
  end

  // Check the grant lookup against a full search of the grant slots for the oldest live grant
  // of the header's tile. The match is taken when the header is registered and patched when a
  // grant fills a slot, so a missed patch shows here as a resend that finds no grant or the
  // wrong one.
  always @(posedge clk) begin
    if (rst_n && dut.rst_int_n && dut.decide) begin
      automatic int header_tile = int'(dut.hdr_src_y_reg) * MESH_X + int'(dut.hdr_src_x_reg);
      automatic bit expect_hit = 0;
      automatic int expect_slot = 0;
      for (int slot = 0; slot < XNI_ENTRIES; slot++) begin
        if (dut.u_grant.slot_valid_reg[slot] && int'(dut.u_grant.slot_tile_reg[slot]) == header_tile &&
            (!expect_hit || slot_filled[slot] < slot_filled[expect_slot])) begin
          expect_hit = 1;
          expect_slot = slot;
        end
      end
      check(dut.use_hit == expect_hit, $sformatf("grant lookup of tile %0d gave hit %0d, slots give %0d",
                                                 header_tile, dut.use_hit, expect_hit));
      if (expect_hit) begin
        check(int'(dut.u_grant.use_slot) == expect_slot, $sformatf(
              "grant lookup of tile %0d gave slot %0d, its oldest grant is in slot %0d", header_tile,
              dut.u_grant.use_slot, expect_slot));
        check(int'(dut.use_part) == int'(dut.u_grant.slot_part_reg[expect_slot]), $sformatf(
              "grant lookup of tile %0d gave partition %0d, slots give %0d", header_tile,
              dut.use_part, dut.u_grant.slot_part_reg[expect_slot]));
      end
    end
  end

  task automatic finish_test(string name);
    check_reclaims();
    count_test(name, errors);
    errors = 0;
  endtask

  // ---------------------------------------------------------------------------
  // Reference memory and burst geometry, from the memory packet rules
  // ---------------------------------------------------------------------------
  function automatic logic [7:0] init_byte(longint addr);
    return 8'((addr * 37) ^ (addr >> 8) ^ 8'h5a);
  endfunction

  logic [7:0] ref_mem[longint];
  logic [7:0] slv_mem[longint];

  function automatic logic [7:0] ref_read(longint addr);
    return ref_mem.exists(addr) ? ref_mem[addr] : init_byte(addr);
  endfunction

  function automatic logic [7:0] slv_read(longint addr);
    return slv_mem.exists(addr) ? slv_mem[addr] : init_byte(addr);
  endfunction

  // Bytes of the line that the beats of an INCR burst covered
  function automatic logic [63:0] burst_cover(int offset, int size, int len);
    logic [63:0] covered = '0;
    int addr = offset;
    int bytes = 1 << size;
    for (int beat = 0; beat <= len; beat++) begin
      int aligned = addr & ~(bytes - 1);
      for (int b = addr; b < aligned + bytes && b < LINE; b++) covered[b] = 1'b1;
      addr = aligned + bytes;
    end
    return covered;
  endfunction

  // Controller error regions
  function automatic logic [1:0] region_resp(longint addr);
    if (addr[20]) return `YNK_RESP_SLVERR;
    if (addr[21]) return `YNK_RESP_DECERR;
    return `YNK_RESP_OKAY;
  endfunction

  // ---------------------------------------------------------------------------
  // Tile-side requests
  // ---------------------------------------------------------------------------
  typedef struct {
    int tile;
    int part;
    int tag;
    int gen;
    int epoch;
    bit write;
    longint addr;
    int size;
    int len;
    logic [63:0] strb;
    logic [63:0] covered;
    logic [7:0] data[64];
    logic [7:0] expect_data[64];
    logic [1:0] expect_resp;
    bit truncate;
    int retries;
    bit done;
  } req_t;

  req_t reqs[int];
  int req_by_key[int];  // key = tile * 64 + tag
  int next_req_id = 0;
  int held[int][$];  // per tile, refused requests oldest first
  int tile_gen[int];
  int tile_part[int];
  int tile_epoch[int];
  bit ignore_grants = 0;
  int orphaned[int];  // per tile, held requests whose GRANT was ignored
  int outstanding = 0;
  int retry_seen = 0;
  int grant_seen = 0;
  int grant_seen_part[int];
  int grant_order[$];
  int reclaim_events = 0;
  int reclaim_tiles[$];

  // GRANTs per tile, received and reclaimed. A GRANT can be reclaimed while it still
  // waits behind a stop, so the counts are compared at the end of each test, where
  // every GRANT has arrived, and a tile with more reclaims than GRANTs lost one.
  int grant_rx_tile[int];
  int grant_reclaimed_tile[int];

  // Compare each tile's reclaimed GRANTs with those it received
  task automatic check_reclaims();
    foreach (grant_reclaimed_tile[tile]) begin
      int received;
      received = grant_rx_tile.exists(tile) ? grant_rx_tile[tile] : 0;
      check(received >= grant_reclaimed_tile[tile], $sformatf(
            "%0d GRANTs of tile %0d reclaimed, %0d received", grant_reclaimed_tile[tile], tile,
            received));
    end
  endtask

  // Resend delay per tile after its GRANT, and the wait of each request from its first send
  int resend_delay[int];
  int delayed_id[$];
  int delayed_due[$];
  int first_sent[int];
  int open_by_tile[int];
  int done_by_tile[int];
  int longest_wait = 0;
  int longest_wait_tile = -1;

  int rsp_heads = 0;
  int trunc_events = 0;
  int rsp_cut = 0;
  int rsp_lost = 0;

  flit_t tx_queue[$];

  function automatic int free_tag(int tile);
    for (int tag = 0; tag < 64; tag++) begin
      if (!req_by_key.exists(tile * 64 + tag)) return tag;
    end
    return -1;
  endfunction

  function automatic flit_t route_ctrl(int tile, int part, bit head, bit tail, bit err);
    flit_t flit = '0;
    flit[`YNK_RF_CLS] = `YNK_CLS_M_REQ;
    flit[`YNK_RF_HEAD] = head;
    flit[`YNK_RF_TAIL] = tail;
    flit[`YNK_RF_ERR] = err;
    flit[`YNK_RF_DST_X] = 3'(OWN_X);
    flit[`YNK_RF_DST_Y] = 3'(OWN_Y);
    flit[`YNK_RF_DST_M] = 1'b1;
    flit[`YNK_RF_SRC_X] = 3'(tile % MESH_X);
    flit[`YNK_RF_SRC_Y] = 3'(tile / MESH_X);
    flit[`YNK_RF_PART] = 4'(part);
    flit[`YNK_RF_LA_PORT] = `YNK_PORT_M;
    return flit;
  endfunction

  // Build the packet of one request, data flits only for the halves touched
  task automatic send_request(int id, bit granted);
    req_t r = reqs[id];
    flit_t head;
    int first_half = (r.addr % LINE) >= HALF;
    int last_half = 0;
    if (!first_sent.exists(id)) first_sent[id] = cycle;
    for (int b = 0; b < LINE; b++) if (r.covered[b]) last_half = b >= HALF;
    head = route_ctrl(r.tile, r.part, 1'b1, !r.write, 1'b0);
    head[PL+:4] = r.write ? `YNK_OP_WR : `YNK_OP_RD;
    head[PL+`YNK_HM_WRITE] = r.write;
    head[PL+6+:6] = 6'(r.tag);
    head[PL+12+:4] = 4'(r.gen);
    head[PL+16+:4] = 4'(r.epoch);
    head[PL+`YNK_HM_GRANTED] = granted;
    head[PL+24+:3] = 3'(r.size);
    head[PL+27+:2] = `YNK_BURST_INCR;
    head[PL+32+:8] = 8'(r.len);
    head[PL+40+:4] = 4'h3;
    head[PL+44+:3] = 3'h2;
    head[PL+64+:64] = 64'(r.addr);
    head[PL+128+:64] = r.write ? r.strb : 64'd0;
    tx_queue.push_back(head);
    if (r.write) begin
      for (int half = first_half; half <= last_half; half++) begin
        flit_t flit = route_ctrl(r.tile, r.part, 1'b0, half == last_half, 1'b0);
        for (int b = 0; b < HALF; b++) flit[PL+8*b+:8] = r.data[half*HALF+b];
        if (r.truncate && half == last_half) begin
          // Cut the packet short as a router does
          flit[`YNK_RF_ERR] = 1'b1;
          flit[`YNK_RF_TAIL] = 1'b1;
          tx_queue.push_back(flit);
          break;
        end
        tx_queue.push_back(flit);
      end
    end
  endtask

  // Create a request, update the reference in send order
  function automatic int new_request(int tile, bit write, longint addr, int size, int len);
    req_t r;
    int id = next_req_id++;
    longint line = addr & ~longint'(LINE - 1);
    r.tile = tile;
    r.part = tile_part.exists(tile) ? tile_part[tile] : 0;
    r.tag = free_tag(tile);
    if (!tile_gen.exists(tile)) tile_gen[tile] = 0;
    tile_gen[tile] = (tile_gen[tile] + 1) % 16;
    r.gen = tile_gen[tile];
    r.epoch = tile_epoch.exists(tile) ? tile_epoch[tile] : 0;
    r.write = write;
    r.addr = addr;
    r.size = size;
    r.len = len;
    r.covered = burst_cover(int'(addr % LINE), size, len);
    r.strb = '0;
    r.truncate = 0;
    r.retries = 0;
    r.done = 0;
    r.expect_resp = region_resp(addr);
    for (int b = 0; b < LINE; b++) begin
      r.data[b] = 8'($urandom);
      if (write && r.covered[b] && ($urandom % 4 != 0)) r.strb[b] = 1'b1;
      if (write && r.strb[b] && r.expect_resp == `YNK_RESP_OKAY) ref_mem[line+b] = r.data[b];
      r.expect_data[b] = ref_read(line + b);
    end
    reqs[id] = r;
    req_by_key[tile*64+r.tag] = id;
    outstanding++;
    open_by_tile[tile] = open_by_tile.exists(tile) ? open_by_tile[tile] + 1 : 1;
    return id;
  endfunction

  // Random request in one line
  function automatic int random_request(int tile, bit write, longint line);
    return sized_request(tile, write, line, $urandom % (MAX_SIZE + 1));
  endfunction

  // Random offset and length for a given beat size
  function automatic int sized_request(int tile, bit write, longint line, int size);
    int bytes = 1 << size;
    int offset = ($urandom % LINE) & ~(bytes - 1);
    int max_beats = (LINE - offset) / bytes;
    int len = $urandom % max_beats;
    if ($urandom % 4 == 0) offset = offset + ($urandom % bytes);
    return new_request(tile, write, line + offset, size, len);
  endfunction

  // Create a request and queue its packet without a grant
  task automatic issue_request(int tile, bit write, longint addr, int size, int len);
    send_request(new_request(tile, write, addr, size, len), 1'b0);
  endtask

  task automatic issue_random(int tile, bit write, longint line);
    send_request(random_request(tile, write, line), 1'b0);
  endtask

  task automatic issue_sized(int tile, bit write, longint line, int size);
    send_request(sized_request(tile, write, line, size), 1'b0);
  endtask

  // ---------------------------------------------------------------------------
  // Response checking at the router M port
  // ---------------------------------------------------------------------------
  flit_t rx_packet[$];
  int router_credit_used = 0;
  int credit_pending[$];

  bit rsp_yx = 1'b0;
  function automatic int expect_port(int dst_x, int dst_y);
    if (rsp_yx && dst_y > OWN_Y) return `YNK_PORT_N;
    if (rsp_yx && dst_y < OWN_Y) return `YNK_PORT_S;
    if (dst_x > OWN_X) return `YNK_PORT_E;
    if (dst_x < OWN_X) return `YNK_PORT_W;
    if (dst_y > OWN_Y) return `YNK_PORT_N;
    if (dst_y < OWN_Y) return `YNK_PORT_S;
    return `YNK_PORT_L;
  endfunction

  task automatic handle_response();
    flit_t head = rx_packet[0];
    logic [FLIT_WIDTH-1:0] payload = head[PL+:FLIT_WIDTH];
    int op = payload[3:0];
    int tag = payload[11:6];
    int gen = payload[15:12];
    int epoch = payload[19:16];
    int tile = int'(head[`YNK_RF_DST_Y]) * MESH_X + int'(head[`YNK_RF_DST_X]);
    check(head[`YNK_RF_CLS] == `YNK_CLS_M_RSP, "response class");
    check(head[`YNK_RF_SRC_X] == OWN_X && head[`YNK_RF_SRC_Y] == OWN_Y, "response source");
    check(!head[`YNK_RF_DST_M], "response to the L port");
    check(head[`YNK_RF_LA_PORT] == 3'(expect_port(head[`YNK_RF_DST_X], head[`YNK_RF_DST_Y])),
          "first hop of the response");
    if (op == `YNK_OP_GRANT) begin
      grant_seen++;
      check(rx_packet.size() == 1, "GRANT is header only");
      grant_seen_part[int'(head[`YNK_RF_PART])]++;
      grant_rx_tile[tile]++;
      grant_order.push_back(tile);
      if (!ignore_grants && held.exists(tile) && held[tile].size() > 0) begin
        int id = held[tile].pop_front();
        if (resend_delay.exists(tile)) begin
          delayed_id.push_back(id);
          delayed_due.push_back(cycle + resend_delay[tile]);
        end else begin
          send_request(id, 1'b1);
        end
      end else if (ignore_grants && held.exists(tile) && held[tile].size() > 0) begin
        orphaned[tile] = orphaned.exists(tile) ? orphaned[tile] + 1 : 1;
      end
      return;
    end
    if (!req_by_key.exists(tile * 64 + tag)) begin
      check(0, $sformatf("response for unknown tag %0d of tile %0d", tag, tile));
      return;
    end
    begin
      int id = req_by_key[tile*64+tag];
      req_t r = reqs[id];
      check(gen == r.gen && epoch == r.epoch, "response GEN and EPOCH");
      check(head[`YNK_RF_PART] == 4'(r.part), "response partition");
      if (op == `YNK_OP_RETRY) begin
        retry_seen++;
        check(rx_packet.size() == 1, "RETRY is header only");
        reqs[id].retries++;
        held[tile].push_back(id);
        return;
      end
      if (r.write) begin
        check(op == `YNK_OP_WACK, $sformatf("write answered with op %0d", op));
        check(rx_packet.size() == 1, "WACK is header only");
        check(payload[21:20] == (r.truncate ? `YNK_RESP_SLVERR : r.expect_resp), $sformatf(
              "WACK resp %0d for %h", payload[21:20], r.addr));
      end else begin
        int first_half = (r.addr % LINE) >= HALF;
        int last_half = 0;
        for (int b = 0; b < LINE; b++) if (r.covered[b]) last_half = b >= HALF;
        check(op == `YNK_OP_RDATA, $sformatf("read answered with op %0d", op));
        check(payload[21:20] == r.expect_resp, $sformatf("RDATA resp %0d for %h", payload[21:20],
                                                         r.addr));
        check(rx_packet.size() == 2 + last_half - first_half, $sformatf(
              "RDATA flits %0d for %h size %0d len %0d", rx_packet.size(), r.addr, r.size, r.len));
        if (r.expect_resp == `YNK_RESP_OKAY && rx_packet.size() == 2 + last_half - first_half) begin
          for (int half = first_half; half <= last_half; half++) begin
            flit_t flit = rx_packet[1+half-first_half];
            for (int b = 0; b < HALF; b++) begin
              if (r.covered[half*HALF+b]) begin
                check(flit[PL+8*b+:8] == r.expect_data[half*HALF+b], $sformatf(
                      "read byte %0d of %h: got %02h want %02h", half * HALF + b, r.addr,
                      flit[PL+8*b+:8], r.expect_data[half*HALF+b]));
              end
            end
          end
        end

        // Bytes that no beat touched read as zero, whatever the response
        if (rx_packet.size() == 2 + last_half - first_half) begin
          for (int half = first_half; half <= last_half; half++) begin
            flit_t flit = rx_packet[1+half-first_half];
            for (int b = 0; b < HALF; b++) begin
              if (!r.covered[half*HALF+b]) begin
                check(flit[PL+8*b+:8] == 8'd0, $sformatf(
                      "untouched byte %0d of %h size %0d len %0d: got %02h", half * HALF + b,
                      r.addr, r.size, r.len, flit[PL+8*b+:8]));
              end
            end
          end
        end
      end
      reqs[id].done = 1;
      req_by_key.delete(tile * 64 + tag);
      outstanding--;
      note_wait(id, tile);
    end
  endtask

  // Record the wait of a completed request and its tile's counts
  function automatic void note_wait(int id, int tile);
    int waited = first_sent.exists(id) ? int'(cycle) - first_sent[id] : 0;
    if (waited > longest_wait) begin
      longest_wait = waited;
      longest_wait_tile = tile;
    end
    if (open_by_tile.exists(tile)) open_by_tile[tile]--;
    done_by_tile[tile] = done_by_tile.exists(tile) ? done_by_tile[tile] + 1 : 1;
  endfunction

  // Send delayed resends when they fall due, in the order of their GRANTs
  always @(negedge clk) begin
    while (delayed_due.size() > 0 && int'(cycle) >= delayed_due[0]) begin
      void'(delayed_due.pop_front());
      send_request(delayed_id.pop_front(), 1'b1);
    end
  end

  // A response that an exclusion closed (cut) or whose header the router ignored (lost).
  // Its tile would complete the request with an error or by its own timeout.
  function automatic void retire_response(flit_t head, bit cut);
    logic [FLIT_WIDTH-1:0] payload = head[PL+:FLIT_WIDTH];
    int tile = int'(head[`YNK_RF_DST_Y]) * MESH_X + int'(head[`YNK_RF_DST_X]);
    int key = tile * 64 + int'(payload[11:6]);
    check(payload[3:0] == `YNK_OP_RDATA || payload[3:0] == `YNK_OP_WACK,
          $sformatf("exclusion hit a response with op %0d", payload[3:0]));
    if (!req_by_key.exists(key)) begin
      check(0, $sformatf("excluded response for unknown tag %0d of tile %0d", key % 64, tile));
      return;
    end
    reqs[req_by_key[key]].done = 1;
    req_by_key.delete(key);
    outstanding--;
    if (cut) rsp_cut++;
    else rsp_lost++;
  endfunction

  // ---------------------------------------------------------------------------
  // AXI slave with random latency and out-of-order completion
  // ---------------------------------------------------------------------------
  typedef struct {
    int id;
    bit write;
    longint addr;
    int size;
    int len;
    int beats_in;
    logic [7:0] data[64];
    logic [63:0] wmask;
    bit executed;
    int ready_at;
    int beat;
    logic [1:0] resp;
  } job_t;

  job_t jobs[int];  // by AXI ID
  int aw_order[$];
  int slv_busy_lines[longint];
  int slave_latency = 20;
  int slave_ready_pct = 70;
  bit slave_hold = 0;
  int slave_release = 0;
  int axi_issued = 0;
  longint issued_addr[$];
  int rbeat_owner = -1;
  bit r_interleave = 0;
  int r_offered = 0;
  int r_taken = 0;
  int r_same_id = 0;
  int r_same_id_gap = 0;
  int r_id_hist[2] = '{-1, -1};

  function automatic void accept_addr(bit write, int id, longint addr, int size, int len,
                                      int burst);
    job_t j;
    longint line = addr & ~longint'(LINE - 1);
    longint last_byte;
    check(!jobs.exists(id), $sformatf("AXI ID %0d reused while outstanding", id));
    check(burst == `YNK_BURST_INCR, "burst type is INCR");
    check(size <= MAX_SIZE, "size fits the bus");
    last_byte = (addr & ~((64'd1 << size) - 1)) + ((len + 1) << size) - 1;
    check(last_byte < line + LINE, $sformatf("burst %h size %0d len %0d leaves the line", addr, size,
                                           len));
    check(!slv_busy_lines.exists(line), $sformatf("line %h issued while an earlier one is open",
                                                  line));
    slv_busy_lines[line] = 1;
    j.id = id;
    j.write = write;
    j.addr = addr;
    j.size = size;
    j.len = len;
    j.beats_in = 0;
    j.wmask = '0;
    j.executed = 0;
    j.ready_at = cycle + 1 + ($urandom % (slave_latency + 1));
    j.beat = 0;
    j.resp = region_resp(addr);
    jobs[id] = j;
    axi_issued++;
    issued_addr.push_back(addr);
  endfunction

  // Beat address of beat n
  function automatic longint beat_addr(longint addr, int size, int n);
    longint aligned = addr & ~((64'd1 << size) - 1);
    return (n == 0) ? addr : aligned + (longint'(n) << size);
  endfunction

  // W beats may arrive ahead of their AW, so they wait here
  typedef struct {
    logic [DATA_WIDTH-1:0] data;
    logic [DATA_WIDTH/8-1:0] strb;
    bit last;
  } wbeat_t;
  wbeat_t w_beats[$];

  function automatic void apply_wbeats();
    int id;
    longint addr, line, aligned, byte_addr;
    bit in_beat;
    wbeat_t beat;
    while (aw_order.size() > 0 && w_beats.size() > 0) begin
      beat = w_beats.pop_front();
      id = aw_order[0];
      addr = beat_addr(jobs[id].addr, jobs[id].size, jobs[id].beats_in);
      aligned = addr & ~((64'd1 << jobs[id].size) - 1);
      line = jobs[id].addr & ~longint'(LINE - 1);
      for (int lane = 0; lane < HALF; lane++) begin
        byte_addr = (addr & ~longint'(HALF - 1)) + lane;
        in_beat = byte_addr >= addr && byte_addr < aligned + (64'd1 << jobs[id].size);
        if (beat.strb[lane]) begin
          check(in_beat, $sformatf("WSTRB lane %0d outside beat at %h", lane, addr));
          jobs[id].data[byte_addr-line] = beat.data[8*lane+:8];
          jobs[id].wmask[byte_addr-line] = 1'b1;
        end
      end
      check(beat.last == (jobs[id].beats_in == jobs[id].len), "WLAST on the last beat");
      jobs[id].beats_in++;
      if (jobs[id].beats_in > jobs[id].len) void'(aw_order.pop_front());
    end
  endfunction

  // Execute ready jobs in random order so same-line requests issued together would race
  function automatic void execute_jobs();
    foreach (jobs[id]) begin
      if (!jobs[id].executed && cycle >= jobs[id].ready_at &&
          (!jobs[id].write || jobs[id].beats_in > jobs[id].len) && ($urandom % 3 == 0)) begin
        longint line = jobs[id].addr & ~longint'(LINE - 1);
        jobs[id].executed = 1;
        if (jobs[id].write && jobs[id].resp == `YNK_RESP_OKAY) begin
          for (int b = 0; b < LINE; b++) if (jobs[id].wmask[b]) slv_mem[line+b] = jobs[id].data[b];
        end else if (!jobs[id].write) begin
          for (int b = 0; b < LINE; b++) jobs[id].data[b] = slv_read(line + b);
        end
        jobs[id].ready_at = cycle + ($urandom % (slave_latency + 1));
      end
    end
  endfunction

  // Pick a random executed job for the B or R channel
  function automatic int pick_job(bit write);
    int candidates[$];
    foreach (jobs[id]) begin
      if (jobs[id].executed && jobs[id].write == write && cycle >= jobs[id].ready_at) begin
        candidates.push_back(id);
      end
    end
    if (candidates.size() == 0) return -1;
    return candidates[$urandom%candidates.size()];
  endfunction

  function automatic void close_job(int id);
    slv_busy_lines.delete(jobs[id].addr & ~longint'(LINE - 1));
    jobs.delete(id);
  endfunction

  // ---------------------------------------------------------------------------
  // Cycle process, driven at the falling edge
  // ---------------------------------------------------------------------------
  int tx_credit = VC_DEPTH;
  bit rx_empty_model = 0;
  bit hold_requests = 0;
  int sent_at[int];  // cycle each request header went to the NI, by tile and tag
  // Drain exclude of the cycle before, since the router's M output register is loaded
  // under it
  logic exclude_seen = 1'b0;
  always @(posedge clk) exclude_seen <= drain_exclude;
  bit fast_credits = 0;
  int credit_delay = 0;
  bit hold_rsp_credits = 0;
  bit stream_check = 0;
  int b_job = -1;
  int r_job = -1;
  int tx_gap_pct = 10;
  bit in_packet = 0;
  int bogus_credits = 0;
  bit ni_reset_prev = 0;
  longint r_addr;
  longint r_line;

  always @(negedge clk) begin
    // The router closes an open response with an error tail and ignores the port while
    // the node is excluded
    if (drain_exclude && rx_packet.size() > 0) begin
      retire_response(rx_packet[0], 1'b1);
      rx_packet.delete();
    end
    if (m_rtr_valid && drain_exclude) begin
      check(!exclude_seen, "M_RSP flit sent inside a drain exclusion");
      if (m_rtr_flit[`YNK_RF_HEAD]) retire_response(m_rtr_flit, 1'b0);
    end

    // Ejected M_RSP flits and credits
    if (m_rtr_valid && !drain_exclude) begin
      if (m_rtr_flit[`YNK_RF_HEAD]) rsp_heads++;
      check(router_credit_used < VC_DEPTH, "M_RSP flit without a credit");
      router_credit_used++;
      if (credit_delay > 0) credit_pending.push_back(cycle + credit_delay);
      else if (fast_credits) credit_pending.push_back(cycle + 1);
      else credit_pending.push_back(cycle + 1 + ($urandom % 6));
      rx_packet.push_back(m_rtr_flit);
      check(rx_packet[0][`YNK_RF_HEAD] && (rx_packet.size() == 1 || !m_rtr_flit[`YNK_RF_HEAD]),
            "M_RSP packet framing");
      if (m_rtr_flit[`YNK_RF_TAIL]) begin
        handle_response();
        rx_packet.delete();
      end
    end
    if (stream_check && !m_rtr_valid && rx_packet.size() > 0) begin
      check(0, "gap inside an M_RSP packet");
    end
    s_rtr_credit = '0;
    if (!hold_rsp_credits && credit_pending.size() > 0 && credit_pending[0] <= cycle) begin
      void'(credit_pending.pop_front());
      router_credit_used--;
      s_rtr_credit[`YNK_CLS_M_RSP] = 1'b1;
    end
    if (rx_empty_model) rtr_rx_empty = credit_pending.size() == 0;
    if (bogus_credits > 0) begin
      bogus_credits--;
      s_rtr_credit[`YNK_CLS_M_RSP] = 1'b1;
    end
    // The router reloads its credits and ignores returns while the port is excluded
    if (drain_exclude) tx_credit = VC_DEPTH;
    else if (m_rtr_credit[`YNK_CLS_M_REQ]) tx_credit++;
    check(tx_credit <= VC_DEPTH, "M_REQ credits above the buffer depth");
    check((m_rtr_credit & ~(5'd1 << `YNK_CLS_M_REQ)) == 0, "credit for an unused class");
    if (evt_valid && evt_code == `YNK_EVT_GRANT_RECLAIM) begin
      reclaim_events++;
      reclaim_tiles.push_back(int'(evt_data[`YNK_ED_DST]));
      grant_reclaimed_tile[int'(evt_data[`YNK_ED_DST])]++;
      check(evt_data[`YNK_ED_SRC] == 0 && evt_data[`YNK_ED_DETAIL] == 0 &&
            evt_data[5:0] == 0, "GRANT_RECLAIM names only the tile");
    end
    if (evt_valid && evt_code == `YNK_EVT_TRUNCATED) trunc_events++;

    // Request flits toward the NI, on credits
    s_rtr_valid = 1'b0;
    if (!ni_reset && !drain_exclude && !exclude_seen && !hold_requests && tx_queue.size() > 0 &&
        tx_credit > 0 &&
        (in_packet || ($urandom % 100 >= tx_gap_pct))) begin
      s_rtr_valid = 1'b1;
      s_rtr_flit = tx_queue.pop_front();
      if (s_rtr_flit[`YNK_RF_HEAD]) begin
        sent_at[int'(s_rtr_flit[`YNK_RF_SRC_Y]) * MESH_X * 64 + int'(s_rtr_flit[`YNK_RF_SRC_X]) * 64 +
                int'(s_rtr_flit[PL+6+:6])] = cycle;
      end
      in_packet = !s_rtr_flit[`YNK_RF_TAIL];
      tx_credit--;
    end

    // Slave address and data, taken when they fire at the next edge
    execute_jobs();
    awready = $urandom % 100 < slave_ready_pct;
    arready = $urandom % 100 < slave_ready_pct;
    wready = $urandom % 100 < slave_ready_pct;
    if (awvalid && awready) begin
      accept_addr(1'b1, awid, awaddr, awsize, awlen, awburst);
      aw_order.push_back(awid);
    end
    if (arvalid && arready) accept_addr(1'b0, arid, araddr, arsize, arlen, arburst);
    if (wvalid && wready) begin
      wbeat_t beat;
      beat.data = wdata;
      beat.strb = wstrb;
      beat.last = wlast;
      w_beats.push_back(beat);
    end
    apply_wbeats();

    // Write responses
    if (b_job < 0 && !slave_hold) b_job = pick_job(1'b1);
    bvalid = b_job >= 0;
    if (bvalid) begin
      bid = XID'(b_job);
      bresp = jobs[b_job].resp;
      if (bready) begin
        close_job(b_job);
        b_job = -1;
      end
    end

    // Read data, switching bursts between beats at random
    if (r_job >= 0 && $urandom % 4 == 0) r_job = -1;

    // Switch more often, and return to the burst of two beats ago
    if (r_interleave) begin
      if (r_job >= 0 && $urandom % 2 == 0) r_job = -1;
      if (r_job < 0 && r_id_hist[1] >= 0 && jobs.exists(r_id_hist[1])) begin
        if ($urandom % 2 == 0) r_job = r_id_hist[1];
      end
    end
    if (r_job < 0 && (!slave_hold || slave_release > 0)) r_job = pick_job(1'b0);
    rvalid = r_job >= 0;

    // Count beats that follow one of their own ID one or two cycles later
    if (rvalid && rready) begin
      if (r_id_hist[0] == r_job) r_same_id++;
      else if (r_id_hist[1] == r_job) r_same_id_gap++;
    end
    r_id_hist[1] = r_id_hist[0];
    r_id_hist[0] = (rvalid && rready) ? r_job : -1;
    if (rvalid) begin
      r_offered++;
      if (rready) r_taken++;
    end
    if (rvalid) begin
      r_addr = beat_addr(jobs[r_job].addr, jobs[r_job].size, jobs[r_job].beat);
      r_line = jobs[r_job].addr & ~longint'(LINE - 1);
      rid = XID'(r_job);
      rresp = jobs[r_job].resp;
      rlast = jobs[r_job].beat == jobs[r_job].len;
      for (int lane = 0; lane < HALF; lane++) begin
        rdata[8*lane+:8] = jobs[r_job].data[(r_addr&~longint'(HALF-1))+lane-r_line];
      end
      if (rready) begin
        if (rlast) begin
          close_job(r_job);
          r_job = -1;
          if (slave_release > 0) slave_release--;
        end else begin
          jobs[r_job].beat++;
        end
      end
    end

    // Nothing moves while the NI is in reset
    if (ni_reset && ni_reset_prev) begin
      check(!awvalid && !arvalid && !wvalid && !m_rtr_valid && !rready && !bready &&
            m_rtr_credit == 0, "activity while in reset");
      check(!wlast, "WLAST high while in reset");
    end
    ni_reset_prev = ni_reset;
  end

  // ---------------------------------------------------------------------------
  // Test helpers
  // ---------------------------------------------------------------------------
  task automatic wait_cycles(int n);
    repeat (n) @(negedge clk);
  endtask

  task automatic wait_drain(int limit, string what);
    int start = cycle;
    while (outstanding > 0 && cycle - start < limit) @(negedge clk);
    check(outstanding == 0, $sformatf("%s: %0d requests unanswered", what, outstanding));
    wait_cycles(20);
  endtask

  function automatic void set_quota(int part, int quota, int reservation);
    cfg_quota[part*16+:16] = {1'b0, 7'(reservation), 1'b0, 7'(quota)};
  endfunction

  function automatic logic [14:0] xy_route(int x, int y);
    logic [3:0] conn = {x > 0, y > 0, x < MESH_X - 1, y < MESH_Y - 1};
    return {3'd7, 8'b1100_1100, conn};
  endfunction

  task automatic do_reset();
    rst_n = 1'b0;
    wait_cycles(5);
    rst_n = 1'b1;
    wait_cycles(2);
  endtask

  // ---------------------------------------------------------------------------
  // Tests
  // ---------------------------------------------------------------------------
  task automatic test_sizes();
    $display("test sizes: every size and offset inside a line, reads after writes");
    for (int size = 0; size <= MAX_SIZE; size++) begin
      for (int offset = 0; offset < LINE; offset += (1 << size) + (size == 0 ? 6 : 0)) begin
        int beats = (LINE - offset) >> size;
        int len = (size + offset) % beats;
        longint line = 64'h1000_0000 + longint'(size * 64 + offset) * 64;
        issue_request(1 + size, 1'b1, line + offset, size, len);
        issue_request(1 + size, 1'b0, line + offset, size, len);
        issue_request(9, 1'b0, line, MAX_SIZE, 1);
        while (outstanding >= MAX_OUT) @(negedge clk);
      end
    end
    wait_drain(20000, "sizes");
    check(retry_seen == 0, "no RETRY at full quota");
    finish_test("sizes");
  endtask

  task automatic test_same_line();
    int lines = 4;
    $display("test same_line: mixed traffic on four lines, controller out of order");
    slave_latency = 40;
    for (int n = 0; n < 600; n++) begin
      int tile = 10 + ($urandom % 6);
      longint line = 64'h2000_0000 + longint'($urandom % lines) * 64;
      if (free_tag(tile) < 0) begin
        wait_cycles(10);
        continue;
      end
      issue_random(tile, $urandom % 2, line);
      while (outstanding >= MAX_OUT) @(negedge clk);
    end
    wait_drain(50000, "same_line");
    slave_latency = 20;
    finish_test("same_line");
  endtask

  task automatic test_errors();
    int id;
    $display("test errors: controller SLVERR and DECERR passed back");
    for (int n = 0; n < 20; n++) begin
      longint base = (n % 2) ? 64'h10_0000 : 64'h20_0000;
      issue_random(20, n % 4 < 2, base + 64'h4000 + n * 64);
    end
    wait_drain(20000, "errors");
    finish_test("errors");
  endtask

  task automatic test_truncated();
    int issued_before;
    int start_trunc = trunc_events;
    $display("test truncated: error tail gets SLVERR and is never issued");
    issued_before = axi_issued;
    issued_addr.delete();
    for (int n = 0; n < 4; n++) begin
      int id = new_request(21, 1'b1, 64'h3000_0000 + n * 64, MAX_SIZE, 1);
      reqs[id].truncate = 1;
      // The reference must not see a write that never lands
      for (int b = 0; b < LINE; b++) ref_mem.delete(64'h3000_0000 + n * 64 + b);
      send_request(id, 1'b0);
    end
    issue_request(21, 1'b0, 64'h3000_0000, MAX_SIZE, 1);
    wait_drain(5000, "truncated");
    check(axi_issued - issued_before == 1, $sformatf("%0d bursts issued, only the read expected",
                                              axi_issued - issued_before));
    check(trunc_events - start_trunc == 4, "truncation logged");
    finish_test("truncated");
  endtask

  task automatic test_quota();
    int quota1 = FULL_SIZE ? 6 : 2;
    int quota2 = FULL_SIZE ? 16 : 4;
    $display("test quota: two partitions at one controller, RETRY then GRANT");
    // Partition 1 gets 6 entries with 2 reserved, partition 2 gets 16 with 8 reserved
    cfg_quota = {16{16'h0040}};
    set_quota(1, quota1, quota1 / 3);
    set_quota(2, quota2, quota2 / 2);
    for (int t = 0; t < 64; t++) tile_part[t] = 0;
    for (int t = 30; t < 34; t++) tile_part[t] = 1;
    for (int t = 40; t < 44; t++) tile_part[t] = 2;
    retry_seen = 0;
    grant_seen = 0;
    grant_seen_part.delete();
    slave_hold = 1;
    for (int n = 0; n < 40; n++) begin
      int tile = (n % 2) ? 30 + (n / 2) % 4 : 40 + (n / 2) % 4;
      issue_random(tile, n % 3 == 0, 64'h4000_0000 + n * 64);
    end
    wait_cycles(400);
    check(jobs.size() == quota1 + quota2, $sformatf("%0d bursts held at the controller, want %0d",
                                                    jobs.size(), quota1 + quota2));
    check(retry_seen == 40 - quota1 - quota2, $sformatf("%0d RETRY, want %0d", retry_seen,
                                                        40 - quota1 - quota2));
    slave_hold = 0;
    wait_drain(40000, "quota");
    check(grant_seen >= 40 - quota1 - quota2, $sformatf("%0d GRANT for %0d refused", grant_seen,
                                                        40 - quota1 - quota2));
    check(grant_seen_part.exists(1) && grant_seen_part.exists(2), "grants to both partitions");
    finish_test("quota");
  endtask

  task automatic test_reservation();
    int reserved3 = FULL_SIZE ? 4 : 2;
    $display("test reservation: shared pool exhausted, reservation still admits");
    // Partition 1 may fill the shared pool, partition 3 keeps its reserved entries
    cfg_quota = {16{16'h0040}};
    set_quota(1, 64, 0);
    set_quota(3, 2 * reserved3, reserved3);
    set_quota(0, 64, 0);
    for (int t = 50; t < 52; t++) tile_part[t] = 3;
    retry_seen = 0;
    slave_hold = 1;
    for (int n = 0; n < XNI_ENTRIES; n++) begin
      issue_random(30 + n % 4, 1'b0, 64'h5000_0000 + n * 64);
    end
    wait_cycles(600);
    check(jobs.size() == XNI_ENTRIES - reserved3, $sformatf(
          "%0d bursts from partition 1, want %0d", jobs.size(), XNI_ENTRIES - reserved3));
    for (int n = 0; n < reserved3 + 2; n++) begin
      issue_random(50 + n % 2, 1'b0, 64'h5100_0000 + n * 64);
    end
    wait_cycles(200);
    check(jobs.size() == XNI_ENTRIES, $sformatf("%0d bursts with the reservation, want %0d",
                                                jobs.size(), XNI_ENTRIES));
    slave_hold = 0;
    wait_drain(40000, "reservation");
    finish_test("reservation");
  endtask

  // Resend, without a grant, each held request whose GRANT was ignored
  task automatic resend_orphaned(int tiles[3]);
    foreach (tiles[n]) begin
      while (orphaned.exists(tiles[n]) && orphaned[tiles[n]] > 0) begin
        int id = held[tiles[n]].pop_front();
        orphaned[tiles[n]]--;
        send_request(id, 1'b0);
      end
    end
  endtask

  // Grants only for free entries that no live grant holds
  task automatic test_full_table();
    int tiles[3] = '{30, 31, 32};
    int start_reclaim = reclaim_events;
    $display("test full_table: no GRANT while every entry is taken, one per freed entry");
    cfg_quota = {16{16'h0040}};
    cfg_grant_timeout = 16'd2000;
    ignore_grants = 1;
    retry_seen = 0;
    grant_seen = 0;
    slave_hold = 1;
    slave_release = 0;
    for (int n = 0; n < XNI_ENTRIES; n++) begin
      issue_request(20 + n % 4, 1'b0, 64'h6800_0000 + n * 64, MAX_SIZE, 0);
    end
    wait_cycles(40 * XNI_ENTRIES);
    check(jobs.size() == XNI_ENTRIES, $sformatf("%0d bursts held, want %0d", jobs.size(),
                                                XNI_ENTRIES));
    check(retry_seen == 0, "RETRY before the table was full");

    // A new reservation lets partition 1 pass every rule but the free-entry one
    set_quota(1, XNI_ENTRIES, XNI_ENTRIES);
    foreach (tiles[n]) begin
      issue_request(tiles[n], 1'b0, 64'h6900_0000 + n * 64, MAX_SIZE, 0);
    end
    wait_cycles(300);
    check(retry_seen == 3, $sformatf("%0d RETRY for 3 refused", retry_seen));
    check(grant_seen == 0, $sformatf("%0d GRANT with no entry free", grant_seen));

    // Each freed entry gives exactly one grant
    for (int freed = 1; freed <= 2; freed++) begin
      slave_release = 1;
      wait_cycles(300);
      check(slave_release == 0, "held read not released");
      check(grant_seen == freed, $sformatf("%0d GRANT for %0d free entries", grant_seen, freed));
    end

    // Resend only the requests whose GRANT was ignored. A tile that is still
    // waiting must wait for its own GRANT, or the NI counts it twice.
    cfg_grant_timeout = 16'd256;
    ignore_grants = 0;
    slave_hold = 0;
    resend_orphaned(tiles);
    wait_drain(20000, "full_table");

    // Let the ignored grants lapse here, so their reclaims are not logged in the next test
    for (int waited = 0; waited < 2500 && reclaim_events - start_reclaim < 2; waited++)
      @(negedge clk);
    check(reclaim_events - start_reclaim == 2, $sformatf("%0d reclaims for 2 ignored grants",
                                                         reclaim_events - start_reclaim));
    cfg_quota = {16{16'h0040}};
    finish_test("full_table");
  endtask

  task automatic test_reclaim();
    int start_reclaim = reclaim_events;
    $display("test reclaim: an unused grant is reclaimed and logged");
    cfg_quota = {16{16'h0040}};
    set_quota(1, 1, 0);
    cfg_grant_timeout = 16'd30;
    ignore_grants = 1;
    retry_seen = 0;
    grant_seen = 0;
    slave_hold = 1;
    for (int n = 0; n < 3; n++) begin
      issue_random(30 + n, 1'b1, 64'h6000_0000 + n * 64);
    end
    wait_cycles(200);
    check(retry_seen == 2, "two refused");
    slave_hold = 0;
    wait_cycles(600);
    check(grant_seen >= 2, "grants sent to the refused tiles");
    check(reclaim_events - start_reclaim >= 2, $sformatf("%0d reclaims logged",
                                                         reclaim_events - start_reclaim));
    foreach (reclaim_tiles[n]) begin
      check(reclaim_tiles[n] == 31 || reclaim_tiles[n] == 32, $sformatf(
            "reclaim logged for tile %0d", reclaim_tiles[n]));
    end

    // The tiles now answer their grants
    ignore_grants = 0;
    resend_orphaned('{30, 31, 32});
    wait_drain(20000, "reclaim");
    cfg_grant_timeout = 16'd256;
    finish_test("reclaim");
  endtask

  // Raise a quota of one while refused requests fill the message queue
  task automatic grant_into_full_queue(int first_tile, longint base, string name);
    cfg_quota = {16{16'h0040}};
    set_quota(1, 1, 0);
    cfg_grant_timeout = 16'd2000;
    for (int t = first_tile; t < first_tile + 4; t++) tile_part[t] = 1;
    retry_seen = 0;
    grant_seen = 0;
    slave_hold = 1;

    // Fill the credits and the queue
    issue_random(first_tile, 1'b1, base);
    wait_cycles(100);
    hold_rsp_credits = 1;
    for (int n = 1; n < 12; n++) begin
      issue_random(first_tile + n % 4, 1'b1, base + n * 64);
    end
    wait_cycles(300);

    // Raise the quota and let every request complete
    set_quota(1, 16, 0);
    wait_cycles(300);
    hold_rsp_credits = 0;
    slave_hold = 0;
    wait_drain(40000, name);
    check(grant_seen > 0, "no GRANT after the quota was raised");
  endtask

  // A GRANT waits for room in the message queue and is never lost
  task automatic test_grant_queue_full();
    int start_reclaim = reclaim_events;
    $display("test grant_queue_full: GRANT offered while RETRY messages fill the queue");
    grant_into_full_queue(30, 64'h6800_0000, "grant_queue_full");
    check(reclaim_events == start_reclaim, $sformatf(
          "%0d grants reclaimed although every tile resends on its GRANT",
          reclaim_events - start_reclaim));
    cfg_grant_timeout = 16'd256;
    finish_test("grant_queue_full");
  endtask

  // The reclaims of each tile are checked against its GRANTs when the test finishes
  task automatic test_grant_queue_room();
    $display("test grant_queue_room: no GRANT is lost while RETRY messages fill the queue");
    grant_into_full_queue(40, 64'h6c00_0000, "grant_queue_room");
    cfg_grant_timeout = 16'd256;
    finish_test("grant_queue_room");
  endtask

  // Refused one-flit reads arrive back to back while freed entries are granted
  task automatic test_grant_flood();
    int flood = XNI_ENTRIES * 3;
    int gap_saved = tx_gap_pct;
    int start_reclaim = reclaim_events;
    int release_cycle;
    int waited;
    $display("test grant_flood: GRANT for a freed entry while refused reads keep arriving");
    cfg_quota = {16{16'h0040}};
    cfg_grant_timeout = 16'd4000;
    tx_gap_pct = 0;
    retry_seen = 0;
    grant_seen = 0;
    slave_hold = 1;

    // Fill the table with full-line reads held at the controller
    for (int n = 0; n < XNI_ENTRIES; n++) begin
      issue_request(20 + n % 4, 1'b0, 64'h6a00_0000 + n * 64, MAX_SIZE, 1);
    end
    while (jobs.size() < XNI_ENTRIES && tx_queue.size() > 0) @(negedge clk);
    wait_cycles(20);
    check(jobs.size() == XNI_ENTRIES, $sformatf("%0d reads held, want %0d", jobs.size(), XNI_ENTRIES));

    // Return M_RSP credits at one flit in three cycles, as from a busy router, so that RETRYs
    // leave more slowly than refused reads arrive, then release the held reads
    credit_delay = 3 * VC_DEPTH;
    for (int n = 0; n < flood; n++) begin
      issue_request(40 + n % 8, 1'b0, 64'h6b00_0000 + n * 64, MAX_SIZE, 1);
    end
    wait_cycles(100);
    check(retry_seen > 0, "no RETRY with the table full");
    release_cycle = cycle;
    slave_hold = 0;
    while (grant_seen == 0 && cycle - release_cycle < 4000) @(negedge clk);
    waited = cycle - release_cycle;
    $display("  first GRANT %0d cycles after the release, %0d refused reads still queued", waited,
             tx_queue.size());
    check(grant_seen > 0, "no GRANT after the release");
    check(waited <= 200, $sformatf("first GRANT %0d cycles after the release, limit 200", waited));

    credit_delay = 0;
    wait_drain(40000, "grant_flood");
    check(reclaim_events == start_reclaim, $sformatf("%0d grants reclaimed",
                                                     reclaim_events - start_reclaim));
    tx_gap_pct = gap_saved;
    cfg_grant_timeout = 16'd256;
    finish_test("grant_flood");
  endtask

  // Far tiles resend later than the grant timeout while near tiles keep the waiting list full.
  // Each far tile must still be served, and no request may wait longer than the bound of the
  // interface chapter, R x max(9, T / Q) + T, with R requests open, a round trip T of the
  // 600-cycle delay plus 100 cycles of queues, and the quota Q.
  task automatic test_late_grant();
    int near_tiles[4] = '{8, 9, 10, 11};
    int far_tiles[4] = '{12, 13, 14, 15};
    int window = 12000;
    int live_limit = FULL_SIZE ? 8 : 3;
    int quota = XNI_ENTRIES / 4;
    int round_trip = 700;
    int per_request = (round_trip / quota > 9) ? round_trip / quota : 9;
    int wait_limit = 8 * live_limit * per_request + round_trip;
    int start_reclaim = reclaim_events;
    int near_done = 0;
    int far_least = -1;
    $display("test late_grant: resends of four tiles arrive 600 cycles after their GRANT, with a 256-cycle grant timeout");
    cfg_quota = {16{16'h0040}};
    set_quota(0, quota, 0);
    cfg_grant_timeout = 16'd256;
    slave_latency = 40;
    retry_seen = 0;
    grant_seen = 0;
    longest_wait = 0;
    longest_wait_tile = -1;
    foreach (far_tiles[n]) resend_delay[far_tiles[n]] = 600;
    foreach (near_tiles[n]) done_by_tile[near_tiles[n]] = 0;
    foreach (far_tiles[n]) done_by_tile[far_tiles[n]] = 0;

    // Keep every tile at its limit of open requests for the window
    for (int step = 0; step < window; step++) begin
      for (int n = 0; n < 8; n++) begin
        int tile = (n < 4) ? near_tiles[n] : far_tiles[n-4];
        int open = open_by_tile.exists(tile) ? open_by_tile[tile] : 0;
        if (open < live_limit && tx_queue.size() < 8) begin
          issue_random(tile, $urandom % 2, 64'h7000_0000 + tile * 64'h10_0000 +
                       ($urandom % 256) * LINE);
        end
      end
      if (step % 4000 == 3999)
        $display("  %0d of %0d cycles, %0d refused, %0d GRANTs, %0d reclaimed", step + 1, window,
                 retry_seen, grant_seen, reclaim_events - start_reclaim);
      @(negedge clk);
    end
    foreach (near_tiles[n]) near_done += done_by_tile[near_tiles[n]];
    foreach (far_tiles[n]) begin
      if (far_least < 0 || done_by_tile[far_tiles[n]] < far_least) far_least = done_by_tile[far_tiles[n]];
    end
    $display("  in the window: near tiles completed %0d requests, the slowest far tile %0d",
             near_done, far_least);
    wait_drain(40000, "late_grant");
    $display("  longest wait %0d cycles at tile %0d, %0d refused, %0d GRANTs, %0d reclaimed",
             longest_wait, longest_wait_tile, retry_seen, grant_seen, reclaim_events - start_reclaim);
    check(retry_seen > 0, "no request refused");
    check(reclaim_events > start_reclaim, "no late resend met a reclaimed grant");
    check(far_least * 16 >= near_done, $sformatf(
          "a far tile completed %0d requests in the window, the four near tiles %0d", far_least,
          near_done));
    check(longest_wait <= wait_limit, $sformatf("a request of tile %0d waited %0d cycles, limit %0d",
                                               longest_wait_tile, longest_wait, wait_limit));
    resend_delay.delete();
    slave_latency = 20;
    finish_test("late_grant");
  endtask

  // Mixed traffic of tiles 12 to 15 on 16 lines
  task automatic ctrl_traffic(int count);
    for (int n = 0; n < count; n++) begin
      issue_random(12 + n % 4, n % 2, 64'h7000_0000 + (n % 16) * 64);
      while (outstanding >= MAX_OUT) @(negedge clk);
    end
  endtask

  task automatic test_ctrl_reset();
    int dropped;
    int gap_saved;
    $display("test ctrl_reset: controller reset in mid traffic, access in the first cycle after");
    cfg_quota = {16{16'h0040}};
    ctrl_traffic(80);
    wait_cycles(20);

    // Reset the NI and the controller model, drop what was lost
    ctrl_rst_n = 1'b0;
    rtr_rx_empty = 1'b0;
    wait_cycles(1);
    tx_queue.delete();
    in_packet = 0;
    tx_credit = VC_DEPTH;
    jobs.delete();
    aw_order.delete();
    w_beats.delete();
    slv_busy_lines.delete();
    b_job = -1;
    r_job = -1;
    rx_packet.delete();
    credit_pending.delete();
    router_credit_used = 0;
    dropped = outstanding;
    foreach (reqs[id]) begin
      if (!reqs[id].done) begin
        req_by_key.delete(reqs[id].tile * 64 + reqs[id].tag);
        reqs[id].done = 1;
      end
    end
    held.delete();
    orphaned.delete();
    outstanding = 0;
    ref_mem = slv_mem;
    wait_cycles(10);
    for (int t = 12; t < 16; t++) tile_epoch[t] = 1;

    // First cycle after reset: a request is already at the port. Turn the
    // random gaps off, or the first flit may wait a few cycles.
    issue_request(12, 1'b0, 64'h7000_0000, MAX_SIZE, 1);
    gap_saved = tx_gap_pct;
    tx_gap_pct = 0;
    @(posedge clk);
    ctrl_rst_n <= 1'b1;
    bogus_credits = 3;
    wait_cycles(6);
    rtr_rx_empty = 1'b1;
    wait_drain(5000, "first access after reset");
    tx_gap_pct = gap_saved;
    ctrl_traffic(60);
    wait_drain(20000, "ctrl_reset traffic");
    check(dropped > 0, "reset hit requests in flight");
    check(idle == 5'b11111, "idle after traffic");
    finish_test("ctrl_reset");
  endtask

  task automatic test_stop();
    int heads_at_stop;
    $display("test stop: M_RSP stop holds responses at a packet boundary");
    for (int n = 0; n < 40; n++) begin
      issue_random(16 + n % 4, n % 2, 64'h8000_0000 + n * 64);
    end
    wait_cycles(60);
    cfg_stop[`YNK_CLS_M_RSP] = 1'b1;
    wait_cycles(2);
    heads_at_stop = rsp_heads;
    wait_cycles(300);
    check(rsp_heads == heads_at_stop, $sformatf("%0d packets started while stopped",
                                                rsp_heads - heads_at_stop));
    check(rx_packet.size() == 0, "stopped inside a packet");
    check(idle[`YNK_CLS_M_RSP], "M_RSP idle while stopped");
    check(outstanding > 0, "responses held by the stop");
    cfg_stop[`YNK_CLS_M_RSP] = 1'b0;
    wait_drain(20000, "stop");
    finish_test("stop");
  endtask

  // Responses take their first hop from the M_RSP bundle. It holds YX here and the
  // memory bundle has no C bit, so a first hop from the wrong bundle shows.
  task automatic test_rsp_bundle();
    int tiles[6] = '{3, 5, 20, 22, 47, 63};
    logic [14:0] own_xy = xy_route(OWN_X, OWN_Y);
    $display("test rsp_bundle: first hop of responses on a YX M_RSP bundle");
    cfg_route[`YNK_RX_MEM] = {`YNK_PORT_NONE, 8'd0, 4'd0};
    cfg_route[`YNK_RX_MRSP] = {`YNK_PORT_NONE, 8'b0011_0011, own_xy[3:0]};
    rsp_yx = 1'b1;
    foreach (tiles[n]) begin
      issue_request(tiles[n], n % 2, 64'h7100_0000 + n * 64, MAX_SIZE, 1);
    end
    wait_drain(5000, "rsp_bundle");
    rsp_yx = 1'b0;
    cfg_route[`YNK_RX_MEM] = xy_route(OWN_X, OWN_Y);
    cfg_route[`YNK_RX_MRSP] = xy_route(OWN_X, OWN_Y);
    finish_test("rsp_bundle");
  endtask

  // Narrow beats fill only some byte lanes of a half. A merge that drops the bytes of
  // earlier beats, or writes lanes outside the beat, shows in the data or the zero check.
  task automatic test_narrow_reads();
    int offered_start = r_offered;
    int taken_start = r_taken;
    int same_start = r_same_id;
    int gap_start = r_same_id_gap;
    int start = cycle;
    int gap_saved = tx_gap_pct;
    $display("test narrow_reads: narrow and back-to-back reads, R beats of many IDs interleaved");
    cfg_quota = {16{16'h0040}};
    slave_latency = 2;
    r_interleave = 1;
    fast_credits = 1;
    tx_gap_pct = 0;
    stream_check = VC_DEPTH >= 4;
    // Offer at least 800 reads, and more until both back-to-back cases have been seen often
    for (int n = 0; n < 3000; n++) begin
      int tile = 24 + n % 8;
      longint line = 64'h9000_0000 + longint'($urandom % 48) * 64;
      int size = (n % 6 == 5) ? MAX_SIZE : $urandom % MAX_SIZE;
      if (n >= 800 && r_same_id - same_start >= 120 && r_same_id_gap - gap_start >= 120) break;
      if (free_tag(tile) < 0) begin
        wait_cycles(10);
        continue;
      end
      issue_sized(tile, n % 8 == 7, line, size);
      while (outstanding >= MAX_OUT) @(negedge clk);
    end
    wait_drain(50000, "narrow_reads");
    $display("  %0d R beats in %0d cycles, %0d right behind their own ID, %0d one beat later",
             r_taken - taken_start, cycle - start, r_same_id - same_start,
             r_same_id_gap - gap_start);
    check(r_taken - taken_start == r_offered - offered_start, "R beat offered and not taken");
    check(r_same_id - same_start >= 100, "too few beats right behind their own ID");
    check(r_same_id_gap - gap_start >= 100, "too few beats one beat behind their own ID");
    stream_check = 0;
    fast_credits = 0;
    r_interleave = 0;
    slave_latency = 20;
    tx_gap_pct = gap_saved;
    finish_test("narrow_reads");
  endtask

  // The router stops inside a write packet and the node is then excluded from the drain.
  // Each cut write must end without an AXI burst, be answered with SLVERR and logged, and
  // the intake must be idle again before the exclusion is cleared.
  task automatic test_drain_cut();
    int issued_before = axi_issued;
    int start_trunc = trunc_events;
    int cut_flits[3] = '{1, 2, 0};
    $display("test drain_cut: write packets cut at the M port by drain exclude");
    cfg_quota = {16{16'h0040}};
    foreach (cut_flits[n]) begin
      longint line = 64'h7200_0000 + n * 64;
      int id = new_request(36 + n, 1'b1, line, MAX_SIZE, 1);
      reqs[id].truncate = 1;
      for (int b = 0; b < LINE; b++) ref_mem.delete(line + b);
      send_request(id, 1'b0);

      // Keep the header and cut_flits[n] - 1 data flits, or stall the whole packet
      if (cut_flits[n] == 0) tx_queue.delete();
      else repeat (3 - cut_flits[n]) void'(tx_queue.pop_back());
      while (tx_queue.size() > 0) @(negedge clk);
      wait_cycles(30);
      if (cut_flits[n] > 0) begin
        check(!idle[`YNK_CLS_M_REQ], "partial request keeps M_REQ busy");
        check(outstanding == 1, "partial request not answered before the cut");
      end

      // Exclude the port, as the fault manager does for a dead router
      drain_exclude = 1'b1;
      in_packet = 0;
      wait_cycles(40);
      check(idle[`YNK_CLS_M_REQ], $sformatf("M_REQ idle after a cut at flit %0d", cut_flits[n]));
      drain_exclude = 1'b0;
      wait_cycles(5);
      if (cut_flits[n] == 0) begin
        // Nothing was open, so nothing is answered or logged
        check(trunc_events - start_trunc == n, "no truncation without an open request");
        req_by_key.delete(reqs[id].tile * 64 + reqs[id].tag);
        reqs[id].done = 1;
        outstanding--;
      end
      wait_drain(5000, "drain_cut");
    end
    check(trunc_events - start_trunc == 2, $sformatf("%0d truncations logged, 2 expected",
                                                    trunc_events - start_trunc));
    check(axi_issued == issued_before, "a cut write reached the controller");

    // Requests after the exclusion are served as before
    for (int n = 0; n < 20; n++) begin
      issue_random(36 + n % 3, n % 2, 64'h7200_0000 + (n % 3) * 64);
    end
    wait_drain(20000, "after drain_cut");
    check(idle == 5'b11111, "idle after traffic");
    finish_test("drain_cut");
  endtask

  // Run the exclusion tests on a fast controller with no request gaps, and let the router
  // model report its input empty
  task automatic begin_exclusions(int latency);
    cfg_quota = {16{16'h0040}};
    rsp_cut = 0;
    rsp_lost = 0;
    slave_latency = latency;
    tx_gap_pct = 0;
    rx_empty_model = 1;
  endtask

  task automatic end_exclusions(int gap_saved, string name);
    check(idle == 5'b11111, "idle after traffic");
    rx_empty_model = 0;
    rtr_rx_empty = 1'b1;
    slave_latency = 20;
    tx_gap_pct = gap_saved;
    finish_test(name);
  endtask

  // Response traffic with short drain exclusions at random points. The router ignores the
  // port and returns no credits while excluded, so the NI must hold its responses, drop
  // the rest of a cut packet and take its credits back only once the router input is empty.
  task automatic test_rsp_exclude();
    int exclusions = 0;
    int answered_start;
    int gap_saved = tx_gap_pct;
    bit done_sending = 0;
    $display("test rsp_exclude: response packets across drain exclusions of 1 to 4 cycles");
    begin_exclusions(4);
    retry_seen = 0;
    fork
      begin
        // Header-only reads, so no request packet is open at an exclusion
        for (int n = 0; n < 400; n++) begin
          int tile = 24 + n % 8;
          int size = (n % 3 == 0) ? MAX_SIZE : $urandom % (MAX_SIZE + 1);
          longint line = 64'ha000_0000 + longint'(n) * 64;
          if (free_tag(tile) < 0) begin
            wait_cycles(10);
            continue;
          end
          issue_sized(tile, 1'b0, line, size);
          while (outstanding >= MAX_OUT) @(negedge clk);
        end
        done_sending = 1;
      end
      begin
        while (!done_sending) begin
          wait_cycles(20 + $urandom % 40);

          // Let the NI take every request flit first, so the exclusion flushes none. The
          // bit changes just after a clock edge, so the router model sees the DUT's value.
          hold_requests = 1;
          while (tx_credit < VC_DEPTH) @(negedge clk);
          @(posedge clk);
          drain_exclude <= 1'b1;
          exclusions++;
          repeat (1 + $urandom % 4) @(posedge clk);
          drain_exclude <= 1'b0;
          hold_requests = 0;
        end
      end
    join
    answered_start = outstanding;
    wait_drain(20000, "rsp_exclude");
    $display("  %0d exclusions, %0d responses cut by the router, %0d headers ignored",
             exclusions, rsp_cut, rsp_lost);
    check(exclusions >= 10, "too few exclusions");
    check(rsp_cut + rsp_lost <= exclusions, $sformatf(
          "%0d responses hit by %0d exclusions", rsp_cut + rsp_lost, exclusions));
    check(rsp_cut > 0, "no exclusion met an open response packet");
    check(retry_seen == 0, "RETRY with open quotas");
    end_exclusions(gap_saved, "rsp_exclude");
  endtask

  // Header-only reads back to back, with exclusions of 1 to 3 cycles at random points while
  // the eject buffer holds flits. The router reloads its M_REQ credits at each exclusion,
  // so the NI must flush what it holds and return no credit for it, or the next flits
  // overflow the buffer. Only requests sent shortly before an exclusion may go unanswered.
  task automatic test_req_exclude();
    int starts[$];
    int gap_saved = tx_gap_pct;
    int flushed = 0;
    int last_progress;
    int last_outstanding;
    bit done_sending = 0;
    $display("test req_exclude: request flits in the eject buffer at drain exclusions");
    begin_exclusions(2);
    sent_at.delete();
    fork
      begin
        for (int n = 0; n < 400; n++) begin
          int tile = 40 + n % 8;
          if (free_tag(tile) < 0) begin
            wait_cycles(4);
            continue;
          end
          issue_request(tile, 1'b0, 64'hb000_0000 + longint'(n) * 64, 0, 0);
          while (tx_queue.size() > 2 * VC_DEPTH || outstanding >= XNI_ENTRIES) @(negedge clk);
        end
        done_sending = 1;
      end
      begin
        while (!done_sending) begin
          wait_cycles(15 + $urandom % 30);

          // Hold requests back, then release them back to back and start the exclusion
          // one to three cycles later, when a read waits behind the one being admitted
          hold_requests = 1;
          for (int waited = 0; waited < 200 && tx_queue.size() < 3; waited++) @(negedge clk);
          @(posedge clk);
          hold_requests <= 1'b0;
          repeat (1 + $urandom % 3) @(posedge clk);
          drain_exclude <= 1'b1;
          starts.push_back(cycle);
          repeat (1 + $urandom % 3) @(posedge clk);
          drain_exclude <= 1'b0;
        end
      end
    join

    // Wait until nothing moves, then account for the flushed requests
    last_progress = cycle;
    last_outstanding = outstanding;
    while (outstanding > 0 && cycle - last_progress < 2000) begin
      @(negedge clk);
      if (outstanding != last_outstanding) begin
        last_outstanding = outstanding;
        last_progress = cycle;
      end
    end
    foreach (reqs[id]) begin
      if (!reqs[id].done) begin
        int key = reqs[id].tile * 64 + reqs[id].tag;
        bit exposed = 0;
        foreach (starts[n]) begin
          if (sent_at.exists(key) && sent_at[key] <= starts[n] &&
              starts[n] - sent_at[key] <= 4 * VC_DEPTH + 8) begin
            exposed = 1;
          end
        end
        check(exposed, $sformatf("read of tile %0d tag %0d unanswered, not near an exclusion",
                                 reqs[id].tile, reqs[id].tag));
        reqs[id].done = 1;
        req_by_key.delete(key);
        outstanding--;
        flushed++;
      end
    end
    $display("  %0d exclusions, %0d requests flushed, %0d responses cut, %0d headers ignored",
             starts.size(), flushed, rsp_cut, rsp_lost);
    check(starts.size() >= 10, "too few exclusions");
    check(flushed > 0, "no exclusion met a request in the eject buffer");
    check(flushed <= starts.size() * VC_DEPTH, "more requests flushed than the buffer holds");
    end_exclusions(gap_saved, "req_exclude");
  endtask

  // Refuse reads of the given tiles in turn while one read of the holder keeps a quota of one,
  // then raise the quota so that the refused reads get GRANTs
  task automatic refuse_reads(int part, int holder, int tiles[$], int count, longint base);
    cfg_quota = {16{16'h0040}};
    set_quota(part, 1, 0);
    tile_part[holder] = part;
    foreach (tiles[n]) tile_part[tiles[n]] = part;
    retry_seen = 0;
    grant_seen = 0;
    grant_order.delete();
    slave_hold = 1;
    issue_request(holder, 1'b0, base, MAX_SIZE, 0);
    wait_cycles(100);
    for (int n = 0; n < count; n++) begin
      issue_request(tiles[n%tiles.size()], 1'b0, base + (n + 1) * LINE, MAX_SIZE, 0);
    end
    wait_cycles(300);
    check(retry_seen == count, $sformatf("%0d RETRY for %0d refused", retry_seen, count));
  endtask

  // Two tiles wait with three refused reads each, and six GRANTs leave as fast as the NI
  // gives them. Round robin over the waiting tiles must alternate.
  task automatic test_grant_order();
    int tiles[$] = '{48, 49};
    $display("test grant_order: GRANTs alternate between two waiting tiles");
    cfg_grant_timeout = 16'd2000;
    fast_credits = 1;
    resend_delay[48] = 200;
    resend_delay[49] = 200;
    refuse_reads(5, 47, tiles, 6, 64'h7800_0000);
    set_quota(5, 7, 0);
    wait_cycles(100);
    $display("  GRANTs to tiles %p", grant_order);
    check(grant_order.size() == 6, $sformatf("%0d GRANTs for 6 refused", grant_order.size()));
    for (int n = 1; n < grant_order.size(); n++) begin
      check(grant_order[n] != grant_order[n-1], $sformatf(
            "GRANTs %0d and %0d both to tile %0d while the other tile waited", n, n + 1,
            grant_order[n]));
    end
    slave_hold = 0;
    wait_drain(20000, "grant_order");
    resend_delay.delete();
    fast_credits = 0;
    cfg_grant_timeout = 16'd256;
    finish_test("grant_order");
  endtask

  // A tile holds an older grant in a higher slot than its younger one, and resends 200 cycles
  // after each GRANT with a 256-cycle grant timeout. Each resend must take the oldest grant,
  // or the older one expires before the second resend arrives.
  task automatic test_grant_oldest();
    int tiles[$] = '{52, 51};
    int start_reclaim = reclaim_events;
    $display("test grant_oldest: a resend takes the oldest live grant of its tile");
    cfg_grant_timeout = 16'd256;
    fast_credits = 1;
    resend_delay[52] = 200;
    refuse_reads(6, 50, tiles, 3, 64'h7900_0000);

    // Tile 51 takes the first grant slot and frees it at once, tile 52 its first grant
    set_quota(6, 3, 0);
    while (grant_seen < 2) @(negedge clk);
    check(grant_order[0] == 51 && grant_order[1] == 52, $sformatf("GRANTs to tiles %p", grant_order));

    // Free an entry 120 cycles later, whose grant reuses the lower slot
    wait_cycles(120);
    slave_release = 1;
    while (grant_seen < 3) @(negedge clk);
    slave_hold = 0;
    wait_drain(20000, "grant_oldest");
    check(!grant_reclaimed_tile.exists(52) || grant_reclaimed_tile[52] == 0, $sformatf(
          "%0d grants of tile 52 reclaimed", grant_reclaimed_tile[52]));
    check(reclaim_events == start_reclaim, $sformatf("%0d grants reclaimed",
                                                     reclaim_events - start_reclaim));
    resend_delay.delete();
    fast_credits = 0;
    finish_test("grant_oldest");
  endtask

  // Six GRANTs to one tile leave together at the lowest level, and the tile resends 3,000
  // cycles after each, below 16 times the 256-cycle grant timeout. It may lose at most four.
  task automatic test_grant_losses();
    int tiles[$] = '{53};
    int start_reclaim = reclaim_events;
    $display("test grant_losses: at most four grants lost with a round trip below 16 grant timeouts");
    cfg_grant_timeout = 16'd256;
    resend_delay[53] = 3000;
    refuse_reads(7, 54, tiles, 6, 64'h7a00_0000);
    set_quota(7, 7, 0);
    slave_hold = 0;
    wait_drain(40000, "grant_losses");
    $display("  %0d GRANTs, %0d reclaimed", grant_seen, reclaim_events - start_reclaim);
    check(reclaim_events - start_reclaim <= 4, $sformatf("%0d grants of tile 53 reclaimed, limit 4",
                                                        reclaim_events - start_reclaim));
    resend_delay.delete();
    finish_test("grant_losses");
  endtask

  // A write leaves WLAST of its last beat in the W register, whose payload is not reset.
  // WLAST must be low from the first edge of a controller reset and of a block reset on,
  // like WVALID.
  task automatic test_reset_last();
    int high;
    $display("test reset_last: WLAST low through a controller and a block reset after a write");
    for (int block = 0; block < 2; block++) begin
      issue_request(12, 1'b1, 64'h7100_0000 + 64 * block, MAX_SIZE, 1);
      wait_drain(2000, "write before the reset");
      check(wlast === 1'b1, "WLAST of the last beat is not left on the port, so the reset shows nothing");
      if (block != 0) rst_n = 1'b0;
      else ctrl_rst_n = 1'b0;
      high = 0;
      for (int k = 0; k < 4; k++) begin
        wait_cycles(1);
        if (wlast !== 1'b0) high++;
      end
      check(high == 0, $sformatf("WLAST high in %0d of the first 4 cycles of a %s reset", high,
                                 (block != 0) ? string'("block") : string'("controller")));
      rst_n = 1'b1;
      ctrl_rst_n = 1'b1;
      wait_cycles(5);
    end
    // The NI serves requests after both resets
    issue_request(12, 1'b0, 64'h7100_0000, MAX_SIZE, 1);
    wait_drain(2000, "read after the resets");
    finish_test("reset_last");
  endtask

  initial begin
    void'($urandom(32'h5eed_0001));
    $display("target NI with %0d entries, %0d-flit buffers and %0d-byte lines", XNI_ENTRIES,
             VC_DEPTH, LINE);
    cfg_quota = {16{16'h0040}};
    cfg_route = {xy_route(OWN_X, OWN_Y), 4'b0000, 1'b1, 4'd0, xy_route(OWN_X, OWN_Y),
                 xy_route(OWN_X, OWN_Y)};
    do_reset();
    init_done = 1'b1;
    test_sizes();
    test_same_line();
    test_errors();
    test_truncated();
    test_quota();
    test_reservation();
    test_reclaim();
    test_full_table();
    test_grant_queue_full();
    test_grant_queue_room();
    test_grant_flood();
    test_late_grant();
    test_stop();
    test_ctrl_reset();
    test_rsp_bundle();
    test_narrow_reads();
    test_drain_cut();
    test_rsp_exclude();
    test_req_exclude();
    test_grant_order();
    test_grant_oldest();
    test_grant_losses();
    test_reset_last();
    print_totals();
    $finish;
  end

  initial begin
    #2000000;
    $display("FAIL watchdog at cycle %0d", cycle);
    print_totals(1'b1);
    $finish;
  end

endmodule
