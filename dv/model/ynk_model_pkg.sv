// Yankton-NoC transaction-level reference model
`include "ynk_defs.vh"

package ynk_model_pkg;

  localparam int DataBytes = `YNK_DATA_WIDTH / 8;
  localparam int LineBytes = `YNK_LINE_BYTES;
  localparam int NumNodeRegs = 18;
  localparam int NumXniRegs = 21;

  typedef logic [7:0] byte_t;
  typedef bit [`YNK_DATA_WIDTH-1:0] beat_t;
  typedef bit [DataBytes-1:0] keep_t;

  // Message delivery kinds
  typedef enum int {
    MSG_DELIVER,
    MSG_SNOOP,
    MSG_ACK,
    MSG_REJECT
  } msg_kind_e;

  // Fill value of a byte no one has written
  function automatic byte_t init_byte(longint unsigned addr);
    bit [63:0] mixed;
    mixed = addr * 64'h9e3779b97f4a7c15;
    return mixed[47:40] ^ addr[7:0];
  endfunction

  // Worse of two AXI responses, DECERR above SLVERR above OKAY
  function automatic bit [1:0] worse_resp(bit [1:0] first, bit [1:0] second);
    if (first == `YNK_RESP_DECERR || second == `YNK_RESP_DECERR) return `YNK_RESP_DECERR;
    if (first == `YNK_RESP_SLVERR || second == `YNK_RESP_SLVERR) return `YNK_RESP_SLVERR;
    return `YNK_RESP_OKAY;
  endfunction

  // One AXI burst as the tile issues it
  class axi_burst;
    int tile;
    bit write;
    bit [`YNK_AXI_ID_WIDTH-1:0] id;
    longint unsigned addr;
    int len;
    int size;
    bit [1:0] burst;
    bit lock;
    bit [3:0] cache = 4'h3;
    bit [2:0] prot;
    bit [3:0] qos;
    bit [3:0] region;
    beat_t wdata[$];
    keep_t wstrb[$];

    // Observed at the tile port
    bit [1:0] bresp;
    bit [1:0] rresp[$];
    beat_t rdata[$];
    bit rlast_seen[$];
    longint addr_cycle;
    longint done_cycle;
    bit done;

    // Outcome allowed by the test when a reset may cut the burst
    bit may_fail;

    // Issued without waiting for bursts it overlaps, data checked by the test
    bit no_wait;
    bit no_model;

    function int beats();
      return len + 1;
    endfunction

    function int bytes_per_beat();
      return 1 << size;
    endfunction

    // Address of beat n, AXI rules
    function longint unsigned beat_addr(int n);
      longint unsigned nb = 1 << size;
      longint unsigned aligned = (addr / nb) * nb;
      longint unsigned span = nb * (len + 1);
      longint unsigned bound;
      longint unsigned result;
      if (burst == `YNK_BURST_FIXED) return addr;
      if (n == 0) return addr;
      result = aligned + n * nb;
      if (burst == `YNK_BURST_WRAP) begin
        bound = (addr / span) * span;
        if (result >= bound + span) result -= span;
      end
      return result;
    endfunction

    // Lowest and highest byte lane of beat n
    function void beat_lanes(int n, output int low, output int high);
      longint unsigned nb = 1 << size;
      longint unsigned this_addr = beat_addr(n);
      longint unsigned aligned = (this_addr / nb) * nb;
      longint unsigned bus_base = (this_addr / DataBytes) * DataBytes;
      low  = int'(this_addr - bus_base);
      high = int'(aligned + nb - 1 - bus_base);
      if (size > 5) begin
        low  = 0;
        high = DataBytes - 1;
      end
    endfunction

    // Byte address of lane of beat n
    function longint unsigned lane_addr(int n, int lane);
      return (beat_addr(n) / DataBytes) * DataBytes + lane;
    endfunction

    function string show();
      return $sformatf(
          "tile %0d %s id %0h addr %0h len %0d size %0d burst %0d cache %0h",
          tile,
          write ? "WR" : "RD",
          id,
          addr,
          len,
          size,
          burst,
          cache
      );
    endfunction
  endclass

  // One coherence stream message
  class axis_msg;
    int src;
    int dst;
    int cls;
    bit [`YNK_TID_W-1:0] tid;
    bit [`YNK_TUSER_W-1:0] tuser;
    bit [5:0] tdest;
    beat_t data[$];
    keep_t keep[$];
    longint send_cycle;
    longint recv_cycle;
    int serial;

    function bit header_only();
      return keep.size() > 0 && keep[0] == '0;
    endfunction

    function int flits();
      return header_only() ? 1 : 1 + data.size();
    endfunction

    function string show();
      return $sformatf(
          "cls %0d src %0d tdest %0d tid %0h tuser %0h beats %0d",
          cls,
          src,
          tdest,
          tid,
          tuser,
          data.size()
      );
    endfunction
  endclass

  class ref_model;
    int mesh_x;
    int mesh_y;
    int tiles;
    int ctrls;
    int ctrl_bits;
    int addr_width;
    bit [63:0] fuse;

    // Memory image, and the bytes a cut burst left unknown
    byte_t mem[longint unsigned];
    bit unknown[longint unsigned];

    // Lines the controller model answers with an error
    bit [1:0] err_line[longint unsigned];

    // Register images per node
    bit [31:0] shadow[int][int];
    bit [31:0] active[int][int];
    bit [31:0] glob[int];
    int config_epoch;
    int ni_epoch[int];

    function new(int mesh_x_in, int mesh_y_in, bit [63:0] fuse_in);
      mesh_x = mesh_x_in;
      mesh_y = mesh_y_in;
      tiles = mesh_x * mesh_y;
      ctrls = mesh_y;
      ctrl_bits = $clog2(ctrls);
      addr_width = `YNK_ADDR_WIDTH;
      fuse = fuse_in;
      reset_regs();
    endfunction

    // Topology helpers
    function int tile_x(int tile);
      return tile % mesh_x;
    endfunction

    function int tile_y(int tile);
      return tile / mesh_x;
    endfunction

    function int ctrl_x(int ctrl);
      return (ctrl < ctrls / 2) ? 0 : mesh_x - 1;
    endfunction

    function int ctrl_y(int ctrl);
      return (ctrl < ctrls / 2) ? 2 * ctrl + 1 : 2 * (ctrl - ctrls / 2) + 1;
    endfunction

    function int ctrl_of(longint unsigned addr);
      return int'((addr >> 6) & ((1 << ctrl_bits) - 1));
    endfunction

    function int hops(int tile, int ctrl);
      int dx = tile_x(tile) - ctrl_x(ctrl);
      int dy = tile_y(tile) - ctrl_y(ctrl);
      return (dx < 0 ? -dx : dx) + (dy < 0 ? -dy : dy);
    endfunction

    // Register reset values
    function bit [31:0] xy_route(int tile);
      bit [ 3:0] conn;
      bit [31:0] value;
      conn[`YNK_DIR_N] = tile_y(tile) < mesh_y - 1;
      conn[`YNK_DIR_E] = tile_x(tile) < mesh_x - 1;
      conn[`YNK_DIR_S] = tile_y(tile) > 0;
      conn[`YNK_DIR_W] = tile_x(tile) > 0;
      value = 0;
      value[`YNK_NR_C] = conn;
      value[4+`YNK_TURN_EN] = 1;
      value[4+`YNK_TURN_ES] = 1;
      value[4+`YNK_TURN_WN] = 1;
      value[4+`YNK_TURN_WS] = 1;
      value[`YNK_NR_DRT] = `YNK_PORT_NONE;
      return value;
    endfunction

    function bit [31:0] part_reset(int tile);
      bit [ 3:0] tree;
      bit [31:0] value;
      tree[`YNK_DIR_N] = tile_y(tile) < mesh_y - 1;
      tree[`YNK_DIR_S] = tile_y(tile) > 0;
      tree[`YNK_DIR_E] = tile_y(tile) == 0 && tile_x(tile) < mesh_x - 1;
      tree[`YNK_DIR_W] = tile_y(tile) == 0 && tile_x(tile) > 0;
      value = 0;
      value[4] = !fuse[tile];
      value[8:5] = tree;
      value[9] = fuse[tile];
      return value;
    endfunction

    function bit [63:0] tile_mask();
      return (tiles == 64) ? '1 : ((64'd1 << tiles) - 1);
    endfunction

    function void reset_regs();
      bit [63:0] members = ~fuse & tile_mask();
      shadow.delete();
      active.delete();
      glob.delete();
      ni_epoch.delete();
      config_epoch = 0;
      for (int node = 0; node < tiles; node++) begin
        shadow[node][`YNK_R_MEM_ROUTE] = xy_route(node);
        shadow[node][`YNK_R_DOM_ROUTE] = xy_route(node);
        shadow[node][`YNK_R_MRSP_ROUTE] = xy_route(node);
        shadow[node][`YNK_R_PART] = part_reset(node);
        shadow[node][`YNK_R_NODE_CTRL] = 0;
        shadow[node][`YNK_R_WIN_BASE_LO] = 0;
        shadow[node][`YNK_R_WIN_BASE_HI] = 0;
        shadow[node][`YNK_R_WIN_LIMIT_LO] = 32'hffff_ffff;
        shadow[node][`YNK_R_WIN_LIMIT_HI] = field_mask(node, `YNK_R_WIN_LIMIT_HI);
        shadow[node][`YNK_R_CTRL_EN] = field_mask(node, `YNK_R_CTRL_EN);
        shadow[node][`YNK_R_MEMBER_LO] = members[31:0];
        shadow[node][`YNK_R_MEMBER_HI] = members[63:32];
        shadow[node][`YNK_R_TOKEN] = 0;
        shadow[node][`YNK_R_LINK_CFG] = 32'h2040_4008;
        shadow[node][`YNK_R_ARB_CFG] = 32'h0000_1040;
        shadow[node][`YNK_R_TIMEOUTS] = 32'h0100_0400;
        shadow[node][`YNK_R_EVENT] = 0;
        shadow[node][`YNK_R_EVENT_LOST] = 0;
        shadow[node][`YNK_R_TREE_CTRL] = 0;
        shadow[node][`YNK_R_TREE_RANGE_NE] = 0;
        shadow[node][`YNK_R_TREE_RANGE_SW] = 0;
        for (int word = 0; word < `YNK_TREE_NUM_REGS; word++)
          shadow[node][`YNK_R_TREE_NUM0+word] = 0;
        active[node] = shadow[node];
        ni_epoch[node] = 0;
      end
      for (int ctrl = 0; ctrl < ctrls; ctrl++) begin
        int node = `YNK_NODE_XNI_BASE + ctrl;
        for (int part = 0; part < 16; part++) shadow[node][part] = `YNK_XNI_ENTRIES;
        shadow[node][`YNK_X_GRANT_TIMEOUT] = 256;
        shadow[node][`YNK_X_EVENT] = 0;
        shadow[node][`YNK_X_EVENT_LOST] = 0;
        shadow[node][`YNK_X_NODE_CTRL] = 0;
        active[node] = shadow[node];
      end
      glob[`YNK_G_ID] = `YNK_G_ID_VALUE;
      glob[`YNK_G_STATUS] = 1;
      glob[`YNK_G_DRAIN_TIMEOUT] = 1536;
      glob[`YNK_G_IRQ_STATUS] = 0;
      glob[`YNK_G_IRQ_MASK] = 0;
      glob[`YNK_G_LOG_COUNT] = 0;
      glob[`YNK_G_LOG_OVERFLOW] = 0;
      glob[`YNK_G_FUSE_LO] = fuse[31:0] & tile_mask();
      glob[`YNK_G_FUSE_HI] = fuse[63:32] & (tile_mask() >> 32);
    endfunction

    // Implemented bits of a node register, unused bits read as zero
    function bit [31:0] field_mask(int node, int index);
      if (node >= `YNK_NODE_XNI_BASE) begin
        if (index < 16) return 32'h0000_7f7f;
        if (index == `YNK_X_GRANT_TIMEOUT) return 32'h0000_ffff;
        if (index == `YNK_X_NODE_CTRL) return 32'h1;
        return 32'hffff_ffff;
      end
      case (index)
        `YNK_R_MEM_ROUTE, `YNK_R_DOM_ROUTE, `YNK_R_MRSP_ROUTE: return 32'h7fff;
        `YNK_R_PART: return 32'h3ff;
        `YNK_R_NODE_CTRL: return 32'h1;
        `YNK_R_WIN_BASE_HI, `YNK_R_WIN_LIMIT_HI: return (32'd1 << (addr_width - 32)) - 1;
        `YNK_R_CTRL_EN: return (32'd1 << ctrls) - 1;
        `YNK_R_MEMBER_LO: return tile_mask() & 64'hffff_ffff;
        `YNK_R_MEMBER_HI: return tile_mask() >> 32;
        `YNK_R_ARB_CFG, `YNK_R_EVENT_LOST: return 32'hffff;
        `YNK_R_TREE_CTRL: return 32'h3ff;
        `YNK_R_TREE_RANGE_NE, `YNK_R_TREE_RANGE_SW: return 32'h0fff_0fff;
        default: begin
          if (is_tree_num(index)) return tree_num_mask(index);
          return 32'hffff_ffff;
        end
      endcase
    endfunction

    // Tree number registers, one byte per tile, absent tiles read zero
    function bit is_tree_num(int index);
      return index >= `YNK_R_TREE_NUM0 && index < `YNK_R_TREE_NUM0 + `YNK_TREE_NUM_REGS;
    endfunction

    function bit [31:0] tree_num_mask(int index);
      bit [31:0] mask = 0;
      for (int lane = 0; lane < `YNK_TN_PER_REG; lane++) begin
        if ((index - `YNK_R_TREE_NUM0) * `YNK_TN_PER_REG + lane < tiles)
          mask[lane*`YNK_TN_STRIDE+:`YNK_TN_STRIDE] = 8'h3f;
      end
      return mask;
    endfunction

    function bit is_shadowed(int node, int index);
      if (node >= `YNK_NODE_XNI_BASE) return index < 16;
      return index inside {`YNK_R_MEM_ROUTE, `YNK_R_DOM_ROUTE, `YNK_R_PART, `YNK_R_WIN_BASE_LO,
                           `YNK_R_WIN_BASE_HI, `YNK_R_WIN_LIMIT_LO, `YNK_R_WIN_LIMIT_HI,
                           `YNK_R_CTRL_EN, `YNK_R_MEMBER_LO, `YNK_R_MEMBER_HI, `YNK_R_TOKEN,
                           `YNK_R_TIMEOUTS, `YNK_R_MRSP_ROUTE, `YNK_R_TREE_CTRL,
                           `YNK_R_TREE_RANGE_NE, `YNK_R_TREE_RANGE_SW} || is_tree_num(index);
    endfunction

    function bit is_writable(int node, int index);
      if (node >= `YNK_NODE_XNI_BASE)
        return index < 16 || index == `YNK_X_GRANT_TIMEOUT || index == `YNK_X_NODE_CTRL;
      return is_shadowed(
          node, index
      ) || index inside {`YNK_R_NODE_CTRL, `YNK_R_LINK_CFG, `YNK_R_ARB_CFG};
    endfunction

    function bit node_exists(int node);
      return (node < tiles) || (node >= `YNK_NODE_XNI_BASE && node < `YNK_NODE_XNI_BASE + ctrls);
    endfunction

    // Decode an APB address into a node register, -1 when it is global
    function void decode(bit [19:0] paddr, output int node, output int index, output bit use_active,
                         output bit mapped);
      node = -1;
      index = 0;
      use_active = 0;
      mapped = 0;
      if (paddr[1:0] != 0) return;
      if (paddr < `YNK_NODE_BASE) begin
        mapped = (paddr <= `YNK_G_TIMESTAMP);
        index  = int'(paddr);
        return;
      end
      node = int'((paddr - `YNK_NODE_BASE) / `YNK_NODE_STRIDE);
      index = int'(((paddr - `YNK_NODE_BASE) % `YNK_NODE_STRIDE) / 4);
      use_active = index[`YNK_REG_ACTIVE_BIT];
      index = index % (1 << `YNK_REG_ACTIVE_BIT);
      if (!node_exists(node) && node != 127) return;
      if (node >= `YNK_NODE_XNI_BASE && node != 127)
        mapped = (index <= `YNK_X_NODE_CTRL) && (!use_active || index < 16);
      else
        mapped = (index <= `YNK_R_TREE_RANGE_SW || is_tree_num(index)) &&
            (!use_active || is_shadowed(0, index));
    endfunction

    // Expected read value over APB, with the error flag
    function bit [31:0] apb_read(bit [19:0] paddr, output bit slverr);
      int node;
      int index;
      bit use_active;
      bit mapped;
      decode(paddr, node, index, use_active, mapped);
      slverr = !mapped || node == 127;
      if (slverr) return 0;
      if (node < 0) return glob.exists(index) ? glob[index] : 0;
      if (use_active) return active[node][index];
      if (node >= `YNK_NODE_XNI_BASE && index == `YNK_X_STATUS) return 32'h0000_07c0;
      if (node < tiles && index == `YNK_R_STATUS)
        return {17'd0, 4'(ni_epoch[node]), 5'h1f, 1'(fuse[node]), 1'(fuse[node]), 4'h0};
      return shadow[node].exists(index) ? shadow[node][index] : 0;
    endfunction

    // Apply an APB write, returns the expected error flag
    function bit apb_write(bit [19:0] paddr, bit [31:0] data, bit [3:0] strb);
      int node;
      int index;
      bit use_active;
      bit mapped;
      decode(paddr, node, index, use_active, mapped);
      if (!mapped || strb != 4'hf || use_active) return 1;
      if (node < 0) begin
        case (index)
          `YNK_G_DRAIN_TIMEOUT: glob[index] = data;
          `YNK_G_IRQ_MASK: glob[index] = data & 32'h7;
          `YNK_G_IRQ_STATUS: glob[index] &= ~(data & 32'h6);
          `YNK_G_RECONF_CMD, `YNK_G_LOG_POP: ;
          default: return 1;
        endcase
        return 0;
      end
      if (!is_writable(node == 127 ? 0 : node, index)) return 1;
      for (int each = 0; each < 128; each++) begin
        if (!(node == 127 ? each < tiles : each == node)) continue;
        shadow[each][index] = data & field_mask(each, index);
        if (!is_shadowed(each, index)) active[each][index] = shadow[each][index];
      end
      return 0;
    endfunction

    // Commit every shadow copy after a reconfiguration
    function void commit();
      foreach (shadow[node]) begin
        foreach (shadow[node][index]) begin
          if (is_shadowed(node, index)) active[node][index] = shadow[node][index];
        end
      end
      config_epoch = (config_epoch + 1) % 16;
      glob[`YNK_G_STATUS] = 1 | (config_epoch << 4);
    endfunction

    // Active configuration of a tile
    function int part_of(int tile);
      return int'(active[tile][`YNK_R_PART] & 32'hf);
    endfunction

    function bit [63:0] members_of(int tile);
      return {active[tile][`YNK_R_MEMBER_HI], active[tile][`YNK_R_MEMBER_LO]} & tile_mask();
    endfunction

    function longint unsigned win_base(int tile);
      return {active[tile][`YNK_R_WIN_BASE_HI], active[tile][`YNK_R_WIN_BASE_LO]};
    endfunction

    function longint unsigned win_limit(int tile);
      return {active[tile][`YNK_R_WIN_LIMIT_HI], active[tile][`YNK_R_WIN_LIMIT_LO]};
    endfunction

    function int snoop_timeout_cycles(int tile);
      return int'(active[tile][`YNK_R_TIMEOUTS][31:16]) * 16;
    endfunction

    function int entry_timeout_cycles(int tile);
      return int'(active[tile][`YNK_R_TIMEOUTS][15:0]) * 16;
    endfunction

    // Lowest and highest byte a burst touches
    function void burst_span(axi_burst req, output longint unsigned first,
                             output longint unsigned last);
      longint unsigned nb = 1 << req.size;
      longint unsigned aligned = (req.addr / nb) * nb;
      longint unsigned span = nb * (req.len + 1);
      case (req.burst)
        `YNK_BURST_FIXED: begin
          first = req.addr;
          last  = aligned + nb - 1;
        end
        `YNK_BURST_WRAP: begin
          first = (req.addr / span) * span;
          last  = first + span - 1;
        end
        default: begin
          first = req.addr;
          last  = aligned + span - 1;
        end
      endcase
    endfunction

    // Response the tile NI must give before anything reaches a controller
    function bit [1:0] check_burst(axi_burst req);
      longint unsigned first;
      longint unsigned last;
      longint unsigned nb = 1 << req.size;
      bit [63:0] enabled = active[req.tile][`YNK_R_CTRL_EN];
      if (req.burst == 2'b11) return `YNK_RESP_SLVERR;
      if (nb > DataBytes) return `YNK_RESP_SLVERR;
      if (req.burst == `YNK_BURST_WRAP && (!(req.len inside {1, 3, 7, 15}) || (req.addr % nb) != 0))
        return `YNK_RESP_SLVERR;
      if (req.burst == `YNK_BURST_FIXED && req.len > 15) return `YNK_RESP_SLVERR;
      burst_span(req, first, last);
      if (req.burst == `YNK_BURST_INCR && (first >> 12) != (last >> 12)) return `YNK_RESP_SLVERR;
      if (first < win_base(req.tile) || last > win_limit(req.tile)) return `YNK_RESP_DECERR;
      if (last >= (64'd1 << addr_width)) return `YNK_RESP_DECERR;
      for (longint unsigned line = first >> 6; line <= last >> 6; line++) begin
        if (!enabled[ctrl_of(line<<6)]) return `YNK_RESP_DECERR;
      end
      return `YNK_RESP_OKAY;
    endfunction

    // Expected response of beat n (reads) or of the whole burst (n < 0)
    function bit [1:0] expect_resp(axi_burst req, int n);
      bit [1:0] result = check_burst(req);
      if (result != `YNK_RESP_OKAY) return result;
      for (int beat = 0; beat <= req.len; beat++) begin
        longint unsigned line = req.beat_addr(beat) >> 6;
        if (n >= 0 && beat != n) continue;
        if (err_line.exists(line)) result = worse_resp(result, err_line[line]);
      end
      return result;
    endfunction

    // Memory image access
    function byte_t peek(longint unsigned addr);
      return mem.exists(addr) ? mem[addr] : init_byte(addr);
    endfunction

    // Record a completed write
    function void apply_write(axi_burst req);
      if (check_burst(req) != `YNK_RESP_OKAY) return;
      for (int beat = 0; beat <= req.len; beat++) begin
        int low;
        int high;
        longint unsigned line = req.beat_addr(beat) >> 6;
        if (err_line.exists(line)) continue;
        req.beat_lanes(beat, low, high);
        for (int lane = low; lane <= high; lane++) begin
          if (req.wstrb[beat][lane]) begin
            mem[req.lane_addr(beat, lane)] = req.wdata[beat][8*lane+:8];
            unknown.delete(req.lane_addr(beat, lane));
          end
        end
      end
    endfunction

    // Mark the bytes of a cut write as unknown
    function void forget_write(axi_burst req);
      if (check_burst(req) != `YNK_RESP_OKAY) return;
      for (int beat = 0; beat <= req.len; beat++) begin
        int low;
        int high;
        req.beat_lanes(beat, low, high);
        for (int lane = low; lane <= high; lane++) begin
          if (req.wstrb[beat][lane]) unknown[req.lane_addr(beat, lane)] = 1;
        end
      end
    endfunction

    // Compare one read beat, returns the number of wrong bytes
    function int check_read_beat(axi_burst req, int n, beat_t data, output string detail);
      int low;
      int high;
      int wrong = 0;
      detail = "";
      req.beat_lanes(n, low, high);
      for (int lane = low; lane <= high; lane++) begin
        byte_t expected = peek(req.lane_addr(n, lane));
        if (unknown.exists(req.lane_addr(n, lane))) continue;
        if (data[8*lane+:8] !== expected) begin
          if (wrong == 0)
            detail = $sformatf(
                "beat %0d lane %0d addr %0h expected %02h seen %02h",
                n,
                lane,
                req.lane_addr(
                    n, lane
                ),
                expected,
                data[8*lane+:8]
            );
          wrong++;
        end
      end
      return wrong;
    endfunction

    // Delivery of a coherence message the tile sends
    function msg_kind_e route_msg(axis_msg msg, output int receivers[$]);
      bit [63:0] members = members_of(msg.src);
      receivers.delete();
      if (msg.data.size() > 2 || msg.data.size() == 0) return MSG_REJECT;
      if (msg.header_only() && msg.data.size() != 1) return MSG_REJECT;

      // An ack passes the checks of any response, and the snooper drops its data
      if (msg.cls == `YNK_CLS_C_RSP && msg.tuser[`YNK_TUSER_ACK]) begin
        if (msg.tdest >= tiles || !members[msg.tdest] || msg.tdest == msg.src) return MSG_REJECT;
        return MSG_ACK;
      end
      if (msg.cls == `YNK_CLS_C_SNP) begin
        for (int tile = 0; tile < tiles; tile++) begin
          if (members[tile] && tile != msg.src) receivers.push_back(tile);
        end
        return MSG_SNOOP;
      end
      if (msg.tdest >= tiles || !members[msg.tdest] || msg.tdest == msg.src) return MSG_REJECT;
      receivers.push_back(msg.tdest);
      return MSG_DELIVER;
    endfunction

    // Acks a snoop waits for
    function int snoop_acks_needed(int src);
      bit [63:0] members = members_of(src);
      int count = 0;
      for (int tile = 0; tile < tiles; tile++) if (members[tile] && tile != src) count++;
      return count;
    endfunction
  endclass

endpackage
