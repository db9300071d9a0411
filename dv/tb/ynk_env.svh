// Testbench environment and helpers

class env;
  int mesh_x;
  int mesh_y;
  int tiles;
  int ctrls;
  ref_model model;
  scoreboard sb;
  axi_master master[64];
  axi_memory memory[8];
  axis_master stream_tx[64][3];
  axis_slave stream_rx[64][3];
  apb_master apb;
  virtual ynk_ctl_if ctl;
  longint release_cycle;
  longint first_accept_cycle = -1;
  int next_tid;
  bit tile_reset_seen[64];

  // Data of a tile's bursts and messages comes from the simulator's generator while its
  // stream is 0
  longint unsigned data_state[64];

  function new(int mesh_x_in, int mesh_y_in);
    mesh_x = mesh_x_in;
    mesh_y = mesh_y_in;
    tiles = mesh_x * mesh_y;
    ctrls = mesh_y;
    ctl = ynk_ctl_vif;
    model = new(mesh_x, mesh_y, '0);
    sb = new(model);
    apb = new(ynk_apb_vif);
    for (int tile = 0; tile < tiles; tile++) begin
      master[tile] = new(tile, ynk_tile_axi_vif[tile], sb);
      for (int cls = 0; cls < 3; cls++) begin
        stream_tx[tile][cls] = new(tile, cls, ynk_tile_tx_vif[tile*3+cls], sb);
        stream_rx[tile][cls] = new(tile, cls, ynk_tile_rx_vif[tile*3+cls], sb);
      end
      sb.ack_port[tile] = stream_tx[tile][`YNK_CLS_C_RSP];
    end
    for (int ctrl = 0; ctrl < ctrls; ctrl++) memory[ctrl] = new(ctrl, ynk_ctrl_axi_vif[ctrl], sb);

    // Drive every bus idle before the first edge
    for (int tile = 0; tile < tiles; tile++) begin
      master[tile].idle();
      for (int cls = 0; cls < 3; cls++) begin
        stream_tx[tile][cls].idle();
        stream_rx[tile][cls].idle();
      end
    end
    for (int ctrl = 0; ctrl < ctrls; ctrl++) memory[ctrl].idle();
  endfunction

  // Per-cycle step of every model
  task clock_loop();
    forever begin
      @(posedge ctl.clk);
      ynk_tb_cycle++;
      tick();
    end
  endtask

  task tick();
    bit global_hold;
    if (!ctl.rst_n) release_cycle = ynk_tb_cycle + 1;
    global_hold = !ctl.rst_n || (ynk_tb_cycle - release_cycle) < `YNK_INIT_CYCLES;
    if (global_hold && apb.vif.psel && apb.vif.penable && apb.vif.pready)
      sb.error("APB access completed before the member masks were broadcast");
    for (int tile = 0; tile < tiles; tile++) begin
      // The NI registers its reset pin, so it is in reset from the edge after the pin
      bit hold = global_hold || tile_reset_seen[tile] || ctl.fuse_disable[tile];
      tile_reset_seen[tile] = !ctl.tile_rst_n[tile];
      master[tile].step(hold);
      for (int cls = 0; cls < 3; cls++) begin
        stream_tx[tile][cls].step(hold);
        stream_rx[tile][cls].step(hold);
      end
    end
    for (int ctrl = 0; ctrl < ctrls; ctrl++) memory[ctrl].step(!ctl.rst_n || !ctl.ctrl_rst_n[ctrl]);
  endtask

  task cycles(int count);
    repeat (count) @(posedge ctl.clk);
  endtask

  // Reset sequences, changed at the falling edge
  task reset_all(int length);
    @(negedge ctl.clk);
    ctl.rst_n = 1'b0;
    ctl.tile_rst_n = '1;
    ctl.ctrl_rst_n = '1;
    repeat (length) @(negedge ctl.clk);
    ctl.rst_n = 1'b1;
  endtask

  task wait_init();
    while (!ctl.rst_n || (ynk_tb_cycle - release_cycle) < `YNK_INIT_CYCLES) @(posedge ctl.clk);
  endtask

  // Traffic knobs for every port
  function void knobs(int valid_gap, int ready_gap, int latency_min, int latency_max);
    for (int tile = 0; tile < tiles; tile++) begin
      master[tile].valid_gap = valid_gap;
      master[tile].ready_gap = ready_gap;
      for (int cls = 0; cls < 3; cls++) begin
        stream_tx[tile][cls].valid_gap = valid_gap;
        stream_rx[tile][cls].ready_gap = ready_gap;
      end
    end
    for (int ctrl = 0; ctrl < ctrls; ctrl++) begin
      memory[ctrl].valid_gap   = valid_gap;
      memory[ctrl].ready_gap   = ready_gap;
      memory[ctrl].latency_min = latency_min;
      memory[ctrl].latency_max = latency_max;
    end
  endfunction

  // Give every tile and controller its own stream, so that what one source draws does not
  // move what another draws
  function void own_streams(int seed);
    longint unsigned base = 64'h6a09_e667_f3bc_c909 ^ (longint'(seed) * 64'h9e37_79b9_7f4a_7c15);
    for (int tile = 0; tile < 64; tile++) begin
      data_state[tile] = base ^ ((longint'(tile) + 1) * 64'hbf58_476d_1ce4_e5b9);
      if (data_state[tile] == 0) data_state[tile] = 1;
    end
    for (int ctrl = 0; ctrl < ctrls; ctrl++) begin
      memory[ctrl].own_state = base ^ ((longint'(ctrl) + 65) * 64'hbf58_476d_1ce4_e5b9);
      if (memory[ctrl].own_state == 0) memory[ctrl].own_state = 1;
    end
  endfunction

  function bit [31:0] data_word(int tile);
    if (data_state[tile] == 0) return $urandom();
    data_state[tile] ^= data_state[tile] << 13;
    data_state[tile] ^= data_state[tile] >> 7;
    data_state[tile] ^= data_state[tile] << 17;
    return data_state[tile][31:0];
  endfunction

  function int data_below(int tile, int range);
    if (data_state[tile] == 0) return $urandom_range(range - 1);
    return int'({32'd0, data_word(tile)} % longint'(range));
  endfunction

  // Build an AXI burst with random data
  function axi_burst burst(int tile, bit write, longint unsigned addr, int len, int size,
                           bit [1:0] kind, int id = 0);
    axi_burst req = new();
    req.tile = tile;
    req.write = write;
    req.addr = addr;
    req.len = len;
    req.size = size;
    req.burst = kind;
    req.id = `YNK_AXI_ID_WIDTH'(id);
    req.prot = 3'(data_below(tile, 8));
    req.qos = 4'(data_below(tile, 16));
    if (write) begin
      for (int beat = 0; beat <= len; beat++) begin
        beat_t data;
        keep_t strb = '0;
        int low;
        int high;
        for (int word = 0; word < DataBytes / 4; word++) data[32*word+:32] = data_word(tile);
        req.beat_lanes(beat, low, high);
        for (int lane = low; lane <= high; lane++) strb[lane] = (data_below(tile, 8) != 0);
        req.wdata.push_back(data);
        req.wstrb.push_back(strb);
      end
    end
    return req;
  endfunction

  function void submit(axi_burst req);
    if (model.check_burst(req) != `YNK_RESP_OKAY) sb.poison(req);
    master[req.tile].pending.push_back(req);
  endfunction

  // Private address region of a tile, every controller inside it
  function longint unsigned region(int tile);
    return model.win_base(tile) + ((longint'(tile) + 1) << 20);
  endfunction

  // Random legal burst inside a tile's region
  function axi_burst random_burst(int tile, bit write, int id_count = 4, int max_len = 16);
    int size = $urandom_range(5);
    int kind = $urandom_range(2);
    int len;
    longint unsigned offset = $urandom_range(16'hbfff);
    axi_burst req;
    case (kind)
      `YNK_BURST_FIXED: len = $urandom_range(max_len > 16 ? 15 : max_len - 1);
      `YNK_BURST_WRAP: begin
        int choices[4] = '{1, 3, 7, 15};
        len = choices[$urandom_range(3)];
        offset = (offset >> size) << size;
      end
      default: begin
        len = $urandom_range(max_len - 1);
        if ((offset & 12'hfff) + ((len + 1) << size) > 4096) offset = offset & ~64'hfff;
      end
    endcase
    req = burst(tile, write, region(tile) + offset, len, size, 2'(kind),
                $urandom_range(id_count - 1));
    req.cache = ($urandom_range(3) == 0) ? 4'h0 : 4'h3;
    return req;
  endfunction

  // Build a coherence message with random data
  function axis_msg message(int src, int cls, int tdest, int beats, bit header_only = 0);
    axis_msg msg = new();
    msg.src   = src;
    msg.cls   = cls;
    msg.tdest = 6'(tdest);
    msg.tid   = 16'(next_tid++);
    msg.tuser = 16'(data_word(src)) & 16'h3fff;
    for (int beat = 0; beat < beats; beat++) begin
      beat_t data;
      keep_t keep;
      for (int word = 0; word < DataBytes / 4; word++) data[32*word+:32] = data_word(src);
      keep = header_only ? '0 : ((data_below(src, 4) == 0) ? keep_t'({data_word(src)}) : '1);
      if (!header_only && keep == '0) keep = '1;
      msg.data.push_back(data);
      msg.keep.push_back(keep);
    end
    return msg;
  endfunction

  function void send(axis_msg msg);
    stream_tx[msg.src][msg.cls].queue.push_back(msg);
  endfunction

  function bit traffic_busy();
    for (int tile = 0; tile < tiles; tile++) begin
      if (master[tile].busy()) return 1;
      for (int cls = 0; cls < 3; cls++) if (stream_tx[tile][cls].busy()) return 1;
    end
    return sb.open_count() != 0;
  endfunction

  // Wait for every burst and message to finish
  task drain(int limit);
    int waited = 0;
    while (traffic_busy() && waited < limit) begin
      @(posedge ctl.clk);
      waited++;
    end
    if (traffic_busy()) begin
      int bursts = 0;
      for (int tile = 0; tile < tiles; tile++) begin
        bursts += master[tile].live.size() + master[tile].pending.size();
      end
      sb.error($sformatf(
               "time-out after %0d cycles with %0d bursts and %0d messages open",
               limit,
               bursts,
               sb.open_count()
               ));
      for (int tile = 0; tile < tiles; tile++) begin
        if (master[tile].live.size() != 0)
          $display("  open at tile %0d: %s", tile, master[tile].live[0].show());
      end
      sb.report_open();
    end
    cycles(20);
  endtask

  // APB access checked against the register model
  task reg_write(bit [19:0] addr, bit [31:0] data, bit [3:0] strb = 4'hf);
    bit [31:0] rdata;
    bit slverr;
    bit timed_out;
    bit expected;
    apb.access(1, addr, data, strb, rdata, slverr, timed_out);
    if (timed_out) sb.error($sformatf("APB write %05h got no PREADY", addr));
    expected = model.apb_write(addr, data, strb);
    if (slverr != expected)
      sb.error($sformatf(
               "APB write %05h strobe %0h PSLVERR %0d, expected %0d", addr, strb, slverr, expected
               ));
  endtask

  task reg_read(bit [19:0] addr, output bit [31:0] rdata, output bit slverr);
    bit timed_out;
    apb.access(0, addr, 0, 0, rdata, slverr, timed_out);
    if (timed_out) sb.error($sformatf("APB read %05h got no PREADY", addr));
  endtask

  task reg_check(bit [19:0] addr, bit [31:0] mask = '1);
    bit [31:0] rdata;
    bit slverr;
    bit expected_err;
    bit [31:0] expected = model.apb_read(addr, expected_err);
    reg_read(addr, rdata, slverr);
    if (slverr != expected_err)
      sb.error($sformatf("APB read %05h PSLVERR %0d, expected %0d", addr, slverr, expected_err));
    else if (!slverr && ((rdata ^ expected) & mask) != 0)
      sb.error($sformatf("APB read %05h gave %08h, expected %08h", addr, rdata, expected));
  endtask

  function bit [19:0] node_reg(int node, int index);
    return `YNK_NODE_BASE + 20'(node) * `YNK_NODE_STRIDE + 20'(index) * 4;
  endfunction

  // Cycles for records to reach the fault log after their events. A read of one node's
  // EVENT register is a tree operation, which completes within 32 cycles, and the pending
  // bit is taken to climb the three registers of the idle tree. The fault manager serves
  // the pending nodes round robin, and a node records its next event only after a read.
  // The trees have one stage per level at every mesh size, so only the node count grows.
  function int event_wait(int records, int nodes = 1);
    return 3 + 32 * records * nodes;
  endfunction

  // Zero-load cycles of a packet over a route, 3 per hop and 8 for the two NIs, which is the
  // corner-latency limit of 50 cycles less its 14 hops
  function int route_wait(int hops);
    return 3 * hops + 8;
  endfunction

  // Commit the shadow copies with the reconfiguration sequence
  task reconfigure();
    bit [31:0] status;
    bit [31:0] spent;
    bit slverr;
    longint start = ynk_tb_cycle;
    reg_write(`YNK_G_RECONF_CMD, 1);
    do begin
      reg_read(`YNK_G_STATUS, status, slverr);
    end while (status[1] && ynk_tb_cycle - start < 8000);
    reg_read(`YNK_G_RECONF_CYCLES, spent, slverr);
    $display("[%0d] reconfiguration took %0d cycles", ynk_tb_cycle, spent);
    if (status[1]) sb.error("reconfiguration never finished");
    else if (status[2]) sb.error("reconfiguration aborted");
    model.commit();
  endtask

  // Shadowed node register that already holds a value in both copies, by the register model
  function bit holds(bit [19:0] addr, bit [31:0] data);
    int node;
    int index;
    bit use_active;
    bit mapped;
    model.decode(addr, node, index, use_active, mapped);
    if (!mapped || use_active || node < 0 || node == 127 || !model.node_exists(node)) return 0;
    if (!model.is_shadowed(node, index) || !model.shadow.exists(node)) return 0;
    if (!model.shadow[node].exists(index) || !model.active[node].exists(index)) return 0;
    return model.shadow[node][index] == (data & model.field_mask(node, index)) &&
        model.active[node][index] == model.shadow[node][index];
  endfunction

  // Write the lines between two commands. A register written on every router and tile NI node
  // goes out once to node 127 with its most common value and then to the nodes that differ,
  // which cuts an 8x8 case to a third of its APB writes or less.
  task write_part(bit [31:0] addrs[$], bit [31:0] values[$], output int writes);
    bit [31:0] last_value[int];
    int last_line[int];
    int written[int];
    bit [31:0] common[int];
    writes = 0;

    // Find the last value of each node register
    foreach (addrs[line]) begin
      int node;
      int index;
      if (!node_line(addrs[line], node, index)) continue;
      if (!last_value.exists(node * 64 + index)) begin
        written[index] = written.exists(index) ? written[index] + 1 : 1;
      end
      last_value[node*64+index] = values[line];
      last_line[node*64+index]  = line;
    end

    // Pick the most common value of every register written on all nodes
    foreach (written[index]) begin
      int count[bit [31:0]];
      int best;
      if (written[index] != tiles) continue;
      count.delete();
      best = 0;
      for (int node = 0; node < tiles; node++) begin
        bit [31:0] value = last_value[node*64+index];
        count[value] = count.exists(value) ? count[value] + 1 : 1;
        if (count[value] > best) begin
          best = count[value];
          common[index] = value;
        end
      end
      if (best < 2) common.delete(index);
    end

    // Send the broadcasts, then every other line in its order
    foreach (common[index]) begin
      reg_write(node_reg(`YNK_NODE_ALL, index), common[index]);
      writes++;
    end
    foreach (addrs[line]) begin
      int node;
      int index;
      if (node_line(addrs[line], node, index) && common.exists(index)) begin
        if (last_line[node*64+index] != line || values[line] == common[index]) continue;
      end
      reg_write(addrs[line][19:0], values[line]);
      writes++;
    end
  endtask

  // Shadow register of a router and tile NI node named by a case line
  function bit node_line(bit [31:0] addr, output int node, output int index);
    bit use_active;
    bit mapped;
    model.decode(addr[19:0], node, index, use_active, mapped);
    return mapped && !use_active && node >= 0 && node < tiles;
  endfunction

  // Load a configuration case, one write per line and a commit at each command. A reload
  // after rst_n can leave out the values that the registers already hold.
  task load_case(string path, bit commit = 1, bit changed_only = 0);
    int file = $fopen(path, "r");
    string line;
    int number = 0;
    int left_out = 0;
    int lines = 0;
    int writes = 0;
    int part_writes;
    bit committed = 0;
    bit [31:0] addrs[$];
    bit [31:0] values[$];
    bit pending[bit [31:0]];
    longint start = ynk_tb_cycle;
    if (file == 0) begin
      sb.error($sformatf("cannot open case file %s", path));
      return;
    end
    $display("[%0d] loading %s", ynk_tb_cycle, path);
    while ($fgets(
        line, file
    )) begin
      string op;
      bit [31:0] addr;
      bit [31:0] data;
      int fields;
      number++;
      fields = $sscanf(line, "%s %h %h", op, addr, data);
      if (fields <= 0 || op.substr(0, 0) == "#") continue;
      if (fields != 3 || op != "W") begin
        sb.error($sformatf("%s line %0d not understood: %s", path, number, line));
        continue;
      end
      lines++;
      if (addr == `YNK_G_RECONF_CMD && data[0]) begin
        write_part(addrs, values, part_writes);
        writes += part_writes;
        addrs.delete();
        values.delete();
        pending.delete();
        if (commit) reconfigure();
        committed = 1;

        // Writes wait until the command, so a register written earlier in the same part can
        // hold a value the model does not show yet, and that register is never left out
      end else if (changed_only && !pending.exists(addr) && holds(addr[19:0], data)) begin
        left_out++;
      end else begin
        addrs.push_back(addr);
        values.push_back(data);
        pending[addr] = 1;
        committed = 0;
      end
    end
    $fclose(file);
    write_part(addrs, values, part_writes);
    writes += part_writes;
    $display("[%0d] %0d lines of %s written with %0d APB writes in %0d cycles, %0d left out as held",
             ynk_tb_cycle, lines, path, writes, ynk_tb_cycle - start, left_out);
    if (!committed && commit) reconfigure();
  endtask

  // Snapshot of a node event register or the log, for one event code
  task find_event(int code, output bit found);
    bit [31:0] data;
    bit [31:0] count;
    bit slverr;
    found = 0;
    reg_read(`YNK_G_LOG_COUNT, count, slverr);
    for (int entry = 0; entry < count && entry < `YNK_LOG_DEPTH; entry++) begin
      reg_read(`YNK_G_LOG_DATA, data, slverr);
      if (data[27:24] == code) found = 1;
      reg_write(`YNK_G_LOG_POP, 1);
    end
    for (int node = 0; node < tiles; node++) begin
      reg_read(node_reg(node, `YNK_R_EVENT), data, slverr);
      if (data[0] && data[4:1] == code) found = 1;
    end
    for (int ctrl = 0; ctrl < ctrls; ctrl++) begin
      reg_read(node_reg(`YNK_NODE_XNI_BASE + ctrl, `YNK_X_EVENT), data, slverr);
      if (data[0] && data[4:1] == code) found = 1;
    end
  endtask
endclass
