// Top-level tests

class tests;
  env e;
  string case_path;

  function new(env env_in);
    e = env_in;
    if (!$value$plusargs("case=%s", case_path)) case_path = "";
  endfunction

  task run(string name);
    watch_start(name);
    case (name)
      "smoke": smoke();
      "bursts": bursts();
      "errors": errors();
      "coherence": coherence();
      "snoop": snoop();
      "backpressure": backpressure();
      "reset_top": reset_top();
      "reset_tile": reset_tile();
      "reset_ctrl": reset_ctrl();
      "reset_status": reset_status();
      "reset_last": reset_last();
      "reset_one_cycle": reset_one_cycle();
      "epoch_short_reset": epoch_short_reset();
      "event_clear": event_clear();
      "reset_split": reset_split();
      "stale_rsp": stale_rsp();
      "partial_pkt": partial_pkt();
      "partial_pkt_open": partial_pkt_open();
      "reset_tile_held": reset_tile_held();
      "reset_ctrl_rsp": reset_ctrl_rsp();
      "device_order": device_order();
      "regs": regs();
      "grant_reclaim": grant_reclaim();
      "two_writers": two_writers();
      "same_line": same_line();
      "same_line_reset": same_line_reset();
      "quota_two_part": quota_two_part();
      "reconf_bcast": reconf_bcast();
      "reconf_snoop": reconf_snoop();
      "snoop_fair": snoop_fair();
      "snoop_split_fault": snoop_split_fault();
      "mem_hot": mem_hot();
      "mem_busy": mem_busy();
      "grant_late": grant_late();
      "lat_hop": lat_hop();
      "lat_corner": lat_corner();
      "uniform": uniform();
      "mixed_load": mixed_load();
      "isolation": isolation();
      "reconf_load": reconf_load();
      "reconf_abort": reconf_abort();
      "reconf_exclude": reconf_exclude();
      "xni_exclude": xni_exclude();
      "retry_repartition": retry_repartition();
      "bcast_opposing": bcast_opposing();
      "bcast_cross": bcast_cross();
      "uniform_noise": uniform_noise();
      "fault_log": fault_log();
      "garbage": garbage();
      "fuse_one": fuse_one();
      "fuse_two": fuse_two();
      "fuse_commit": fuse_commit();
      "fuse_part": fuse_part();
      "router_dead": router_dead();
      "router_dead_edge": router_dead_edge();
      "router_hb_stop": router_hb_stop();
      "link_fail_mid": link_fail_mid();
      "link_silent": link_silent();
      "tree_pairs", "tree_pairs_path": tree_pairs();
      "tree_repart": tree_repart();
      "tree_renumber": tree_renumber();
      "tree_tile_reset": tree_tile_reset();
      "first_access": first_access();
      default: run_verif(name);
    endcase
    watch_finish();
  endtask

  // Tiles a test drives, every tile on small meshes
  function void pick_tiles(output int list[$], input int count);
    list.delete();
    if (e.tiles <= count) begin
      for (int tile = 0; tile < e.tiles; tile++) list.push_back(tile);
      return;
    end
    list.push_back(0);
    list.push_back(e.tiles - 1);
    list.push_back(e.mesh_x - 1);
    list.push_back(e.tiles - e.mesh_x);
    while (list.size() < count) begin
      int tile = $urandom_range(e.tiles - 1);
      if (!(tile inside {list})) list.push_back(tile);
    end
  endfunction

  // Address of a line of controller ctrl inside a tile's region
  function longint unsigned line_at(int tile, int ctrl, int index);
    return e.region(tile) + (longint'(index) << (6 + e.model.ctrl_bits)) + (longint'(ctrl) << 6);
  endfunction

  task smoke();
    axi_burst req;
    req = e.burst(0, 1, line_at(0, 0, 1), 1, 5, `YNK_BURST_INCR);
    e.submit(req);
    e.submit(e.burst(0, 0, line_at(0, 0, 1), 1, 5, `YNK_BURST_INCR));
    e.drain(2000);
  endtask

  // Every burst type and size, aligned and unaligned
  task bursts();
    int list[$];
    int lens_fixed[3] = '{0, 3, 15};
    int lens_incr[6] = '{0, 1, 2, 7, 15, 63};
    int lens_wrap[4] = '{1, 3, 7, 15};
    pick_tiles(list, 4);
    e.knobs(20, 20, 0, 8);
    foreach (list[index]) begin
      int tile = list[index];
      longint unsigned base = e.region(tile);
      for (int size = 0; size <= 5; size++) begin
        for (int pick = 0; pick < 3; pick++) begin
          longint unsigned addr = base + size * 16'h800 + pick * 16'h100 + (pick == 1 ? 3 : 0);
          write_read(tile, addr, lens_fixed[pick], size, `YNK_BURST_FIXED, pick);
        end
        for (int pick = 0; pick < 6; pick++) begin
          longint unsigned addr = base + 16'h4000 + size * 16'h800 + pick * 16'h100 + pick;
          if (lens_incr[pick] == 63 && size == 5) addr = base + 16'h9000;
          write_read(tile, addr, lens_incr[pick], size, `YNK_BURST_INCR, pick);
        end
        for (int pick = 0; pick < 4; pick++) begin
          longint unsigned span = (longint'(lens_wrap[pick]) + 1) << size;
          longint unsigned addr = base + 16'ha000 + size * 16'h200 + pick * 16'h40;
          addr = (addr / (1 << size)) * (1 << size) + ((span / 2) & ~((1 << size) - 1));
          write_read(tile, addr, lens_wrap[pick], size, `YNK_BURST_WRAP, pick);
        end
      end
      e.submit(e.burst(tile, 1, base + 16'hc000, 255, 4, `YNK_BURST_INCR, 1));
      e.submit(e.burst(tile, 0, base + 16'hc000, 255, 4, `YNK_BURST_INCR, 1));
    end
    e.drain(60000);
  endtask

  task write_read(int tile, longint unsigned addr, int len, int size, bit [1:0] kind, int id);
    axi_burst req = e.burst(tile, 1, addr, len, size, kind, id);
    req.cache = id[0] ? 4'h0 : 4'h3;
    e.submit(req);
    e.submit(e.burst(tile, 0, addr, len, size, kind, id + 1));
  endtask

  // Every error response the tile NI gives
  task errors();
    int tile_rules = 0;
    int tile_ctrl = 1 % e.tiles;
    int tile_window = 2 % e.tiles;
    int tile_timeout = 3 % e.tiles;
    longint unsigned base;
    longint unsigned win_low = e.region(tile_window);
    longint unsigned win_high = e.region(tile_window) + 16'hffff;
    axi_burst req;
    bit found;

    // Program a window, a disabled controller and a short entry timeout
    e.reg_write(e.node_reg(tile_window, `YNK_R_WIN_BASE_LO), win_low[31:0]);
    e.reg_write(e.node_reg(tile_window, `YNK_R_WIN_BASE_HI), 32'(win_low >> 32));
    e.reg_write(e.node_reg(tile_window, `YNK_R_WIN_LIMIT_LO), win_high[31:0]);
    e.reg_write(e.node_reg(tile_window, `YNK_R_WIN_LIMIT_HI), 32'(win_high >> 32));
    e.reg_write(e.node_reg(tile_window, `YNK_R_CTRL_EN), ((1 << e.ctrls) - 1) & ~2);
    e.reg_write(e.node_reg(tile_timeout, `YNK_R_TIMEOUTS), 32'h0100_0004);
    e.reconfigure();

    // Illegal bursts get SLVERR
    base = e.region(tile_rules) + 16'h2000;
    for (int write = 0; write < 2; write++) begin
      e.submit(e.burst(tile_rules, write, base + 16'h000, 3, 2, 2'b11));
      e.submit(e.burst(tile_rules, write, base + 16'h100, 1, 6, `YNK_BURST_INCR));
      e.submit(e.burst(tile_rules, write, base + 16'h200, 0, 7, `YNK_BURST_INCR));
      e.submit(e.burst(tile_rules, write, base + 16'h300, 2, 3, `YNK_BURST_WRAP));
      e.submit(e.burst(tile_rules, write, base + 16'h404, 3, 3, `YNK_BURST_WRAP));
      e.submit(e.burst(tile_rules, write, base + 16'h500, 5, 2, `YNK_BURST_WRAP));
      e.submit(e.burst(tile_rules, write, base + 16'h1fe0, 1, 5, `YNK_BURST_INCR));
      e.submit(e.burst(tile_rules, write, base + 16'h600, 16, 2, `YNK_BURST_FIXED));
      e.submit(e.burst(tile_rules, write, base + 16'h700, 255, 5, `YNK_BURST_INCR));
      base += 16'h4000;
    end

    // Exclusive access is answered OKAY, never EXOKAY
    req = e.burst(tile_rules, 1, e.region(tile_rules) + 16'ha000, 1, 5, `YNK_BURST_INCR, 2);
    req.lock = 1;
    e.submit(req);
    req = e.burst(tile_rules, 0, e.region(tile_rules) + 16'ha000, 1, 5, `YNK_BURST_INCR, 2);
    req.lock = 1;
    e.submit(req);

    // Controller errors pass back per line
    base = line_at(tile_ctrl, 0, 40);
    e.model.err_line[(base>>6)+1] = `YNK_RESP_SLVERR;
    e.model.err_line[(base>>6)+3] = `YNK_RESP_DECERR;
    e.submit(e.burst(tile_ctrl, 1, base + 64, 1, 5, `YNK_BURST_INCR, 1));
    e.submit(e.burst(tile_ctrl, 0, base, 7, 5, `YNK_BURST_INCR, 1));
    e.submit(e.burst(tile_ctrl, 1, base + 192, 1, 5, `YNK_BURST_INCR, 2));
    e.submit(e.burst(tile_ctrl, 0, base + 192, 3, 4, `YNK_BURST_INCR, 2));

    // Window and controller enable give DECERR
    e.submit(e.burst(tile_window, 0, win_low - 64, 1, 5, `YNK_BURST_INCR));
    e.submit(e.burst(tile_window, 1, win_high - 31, 1, 5, `YNK_BURST_INCR));
    e.submit(e.burst(tile_window, 0, win_high + 1, 0, 2, `YNK_BURST_INCR));
    e.submit(e.burst(tile_window, 1, line_at(tile_window, 1, 3), 1, 5, `YNK_BURST_INCR));
    e.submit(e.burst(tile_window, 0, line_at(tile_window, 0, 5), 3, 5, `YNK_BURST_INCR));
    e.submit(e.burst(tile_window, 0, line_at(tile_window, 0, 6), 1, 5, `YNK_BURST_INCR));
    e.drain(20000);

    // A held read times out with SLVERR and its late data is dropped
    req = e.burst(tile_timeout, 0, line_at(tile_timeout, 0, 9), 1, 5, `YNK_BURST_INCR, 3);
    req.may_fail = 1;
    e.memory[0].hold_line[req.addr>>6] = 1;
    e.submit(req);
    e.cycles(4 * 16 + 200);
    if (!req.done) e.sb.error("entry timeout never completed the held read");
    else if (req.rresp[0] != `YNK_RESP_SLVERR || req.rdata[0] != '0)
      e.sb.error($sformatf(
                 "timed-out read answered %0d, expected SLVERR and zero data", req.rresp[0]));
    e.memory[0].hold_line.delete(req.addr >> 6);
    e.cycles(200);
    e.find_event(`YNK_EVT_STALE_RSP, found);
    if (!found) e.sb.error("late response after the entry timeout was not logged");
    e.model.err_line.delete();
  endtask

  // Unicast inside and across partitions of a loaded case
  task coherence();
    if (case_path == "") begin
      e.sb.error("coherence needs +case=FILE, checked by the configuration checker");
      return;
    end
    e.load_case(case_path);
    e.knobs(10, 10, 0, 4);
    for (int round = 0; round < 6; round++) begin
      for (int src = 0; src < e.tiles; src++) begin
        bit [63:0] members = e.model.members_of(src);
        int dst = $urandom_range(e.tiles - 1);
        int cls = ($urandom_range(1) == 0) ? `YNK_CLS_C_REQ : `YNK_CLS_C_RSP;
        if (!members[src]) continue;
        if (round == 0) begin
          for (int other = 0; other < e.tiles; other++) begin
            if (members[other] && other != src) dst = other;
          end
        end
        if (dst == src) dst = (src + 1) % e.tiles;
        e.send(e.message(src, cls, dst, $urandom_range(1, 2), round == 3));
      end
    end

    // Snoops stay inside their partition
    for (int src = 0; src < e.tiles; src += (e.tiles > 4 ? 5 : 1)) begin
      e.send(e.message(src, `YNK_CLS_C_SNP, 0, 1, src % 2));
    end

    // Rejected messages come back as errors
    e.send(e.message(0, `YNK_CLS_C_REQ, 0, 1));
    e.send(e.message(0, `YNK_CLS_C_REQ, 1 % e.tiles, 3));
    e.send(e.message(0, `YNK_CLS_C_REQ, 1 % e.tiles, 2, 1));
    for (int src = 0; src < e.tiles; src++) begin
      bit [63:0] members = e.model.members_of(src);
      for (int other = 0; other < e.tiles; other++) begin
        if (!members[other]) begin
          e.send(e.message(src, `YNK_CLS_C_REQ, other, 1));
          break;
        end
      end
    end
    e.drain(20000);
  endtask

  // Snoop broadcast, completion and the timeout flag
  task snoop();
    int list[$];
    pick_tiles(list, 8);
    e.knobs(10, 10, 0, 0);
    foreach (list[index]) begin
      e.send(e.message(list[index], `YNK_CLS_C_SNP, 0, 1, index % 3 == 0));
      e.send(e.message(list[index], `YNK_CLS_C_SNP, 0, 2));
    end
    e.drain(20000);

    // Short snoop timeout and one silent tile
    // The timeout stays long enough for every ack of a full 8x8 mesh to pass one L port.
    for (int node = 0; node < e.tiles; node++) begin
      e.reg_write(e.node_reg(node, `YNK_R_TIMEOUTS), {16'(e.tiles > 4 ? 32 : 4), 16'h0400});
    end
    e.reconfigure();
    e.sb.mute[e.tiles-1] = 1;
    e.send(e.message(0, `YNK_CLS_C_SNP, 0, 1));
    e.send(e.message(e.tiles - 1, `YNK_CLS_C_SNP, 0, 1, 1));
    e.drain(8000);
    e.sb.mute[e.tiles-1] = 0;
  endtask

  // Random traffic with gaps on every port
  task backpressure();
    int list[$];
    pick_tiles(list, 12);
    e.knobs(40, 50, 0, 30);
    foreach (list[index]) begin
      int tile = list[index];
      for (int count = 0; count < 12; count++) e.submit(e.random_burst(tile, $urandom_range(1)));
      for (int count = 0; count < 6; count++) begin
        e.send(e.message(
               tile,
               $urandom_range(
                   1
               ) ? `YNK_CLS_C_REQ : `YNK_CLS_C_RSP,
               (tile + 1 + $urandom_range(
                   e.tiles - 2
               )) % e.tiles,
               $urandom_range(
                   1, 2)
               ));
      end
      e.send(e.message(tile, `YNK_CLS_C_SNP, 0, 1));
    end
    e.drain(100000);
  endtask

  // Random memory and unicast load from a set of tiles
  task background(int list[$], int bursts, int msgs);
    foreach (list[index]) begin
      int tile = list[index];
      for (int count = 0; count < bursts; count++) begin
        e.submit(e.random_burst(tile, $urandom_range(1)));
      end
      for (int count = 0; count < msgs; count++) begin
        e.send(e.message(
               tile,
               `YNK_CLS_C_REQ,
               (tile + 1 + $urandom_range(
                   e.tiles - 2
               )) % e.tiles,
               $urandom_range(
                   1, 2)
               ));
      end
    end
  endtask

  // Requests waiting at the port when a reset ends
  task first_cycle_access(int tile, output axi_burst read, output axi_burst write);
    write = e.burst(tile, 1, line_at(tile, 0, 100), 1, 5, `YNK_BURST_INCR, 5);
    read  = e.burst(tile, 0, line_at(tile, e.ctrls - 1, 101), 1, 5, `YNK_BURST_INCR, 6);
    e.submit(read);
    e.submit(write);
    e.send(e.message(tile, `YNK_CLS_C_REQ, (tile + 1) % e.tiles, 1));
  endtask

  task check_first(axi_burst read, axi_burst write, longint released_at);
    if (!read.done || !write.done) e.sb.error("access waiting at reset released_at never finished");
    else
      $display(
          "[%0d] first access after the reset accepted %0d cycles after it ended",
          ynk_tb_cycle,
          read.addr_cycle - released_at
      );
  endtask

  // Whole-block reset in mid-traffic
  task reset_top();
    int list[$];
    axi_burst read;
    axi_burst write;
    bit [31:0] data;
    bit slverr;
    bit timed_out;
    longint released_at;
    pick_tiles(list, 8);
    e.knobs(20, 20, 0, 10);
    background(list, 10, 6);
    e.cycles(150);
    @(negedge e.ctl.clk);
    e.ctl.rst_n = 1'b0;
    for (int tile = 0; tile < e.tiles; tile++) begin
      e.master[tile].clear(1);
      for (int cls = 0; cls < 3; cls++) e.stream_tx[tile][cls].clear();
    end
    e.sb.expect_unicast.delete();
    e.sb.maybe_lost.delete();
    e.model.reset_regs();
    for (int tile = 0; tile < e.tiles; tile++) e.sb.lossy[tile] = 1;
    e.cycles(12);
    for (int tile = 0; tile < e.tiles; tile++) e.sb.lossy[tile] = 0;
    first_cycle_access(0, read, write);
    @(negedge e.ctl.clk);
    e.ctl.rst_n = 1'b1;
    released_at = ynk_tb_cycle + 1;

    // APB access presented in the first cycle out of reset
    e.apb.access(0, `YNK_G_ID, 0, 0, data, slverr, timed_out);
    if (timed_out || slverr || data != `YNK_G_ID_VALUE)
      e.sb.error($sformatf("first APB read after reset gave %08h error %0d", data, slverr));
    if (ynk_tb_cycle - released_at < `YNK_INIT_CYCLES)
      e.sb.error($sformatf(
                 "PREADY after %0d cycles, inside the broadcast time", ynk_tb_cycle - released_at));
    e.drain(40000);
    check_first(read, write, released_at);
    e.reg_check(e.node_reg(e.tiles - 1, `YNK_R_PART));
  endtask

  // One tile NI reset while the others keep running
  task reset_tile();
    int list[$];
    int victim = e.tiles / 2 + (e.mesh_x > 2 ? 1 : 0);
    axi_burst read;
    axi_burst write;
    longint released_at;
    pick_tiles(list, 8);
    if (!(victim inside {list})) list.push_back(victim);
    e.knobs(20, 20, 0, 10);
    background(list, 12, 8);
    for (int count = 0; count < 6; count++) e.send(e.message(list[0], `YNK_CLS_C_REQ, victim, 2));
    e.cycles(120);
    @(negedge e.ctl.clk);
    e.ctl.tile_rst_n[victim] = 1'b0;
    cut_tile(victim);
    e.cycles(16);
    first_cycle_access(victim, read, write);
    @(negedge e.ctl.clk);
    e.ctl.tile_rst_n[victim] = 1'b1;
    released_at = ynk_tb_cycle + 1;
    e.sb.lossy[victim] = 0;
    e.drain(60000);
    check_first(read, write, released_at);
  endtask

  // A tile reset cuts the tile's own traffic, and traffic to it may be sunk. The agent
  // is cut one edge after the pin falls, when its NI enters reset, so that no request
  // is withdrawn before the NI stops watching it.
  task cut_tile(int tile);
    @(negedge e.ctl.clk);
    e.master[tile].clear(1);
    for (int cls = 0; cls < 3; cls++) e.stream_tx[tile][cls].clear();
    e.sb.lossy[tile] = 1;
    e.sb.cut_tile(tile);
    e.model.ni_epoch[tile]++;
  endtask

  // A controller reset while requests are outstanding to it
  task reset_ctrl();
    int list[$];
    int victim = e.ctrls - 1;
    axi_burst reads[$];
    for (int node = 0; node < e.tiles; node++) begin
      e.reg_write(e.node_reg(node, `YNK_R_TIMEOUTS), 32'h0100_0010);
    end
    e.reconfigure();
    pick_tiles(list, 8);
    e.knobs(10, 20, 5, 40);
    background(list, 16, 0);
    e.cycles(150);
    @(negedge e.ctl.clk);
    e.ctl.ctrl_rst_n[victim] = 1'b0;
    for (int tile = 0; tile < e.tiles; tile++) begin
      foreach (e.master[tile].live[index]) mark_ctrl(e.master[tile].live[index], victim);
      foreach (e.master[tile].pending[index]) mark_ctrl(e.master[tile].pending[index], victim);
    end
    e.cycles(16);
    @(negedge e.ctl.clk);
    e.ctl.ctrl_rst_n[victim] = 1'b1;

    // Requests to the controller right after its reset are served
    foreach (list[index]) begin
      axi_burst req = e.burst(
          list[index], 0, line_at(list[index], victim, 200), 1, 5, `YNK_BURST_INCR, 7
      );
      reads.push_back(req);
      e.submit(req);
    end
    e.drain(60000);
  endtask

  // STATUS bit 4 of the NI nodes follows tile_rst_n and ctrl_rst_n
  task reset_status();
    int tile = e.tiles - 1;
    int ctrl = e.ctrls - 1;
    int xni_node = `YNK_NODE_XNI_BASE + ctrl;
    bit [31:0] status;
    bit slverr;

    // Read both nodes out of reset, in reset and out of reset again
    for (int phase = 0; phase < 3; phase++) begin
      bit held = (phase == 1);
      $display("[%0d] STATUS with tile %0d and controller %0d %s", ynk_tb_cycle, tile, ctrl,
               held ? "in reset" : "out of reset");
      if (phase == 1) begin
        @(negedge e.ctl.clk);
        e.ctl.tile_rst_n[tile] = 1'b0;
        e.ctl.ctrl_rst_n[ctrl] = 1'b0;
        cut_tile(tile);
      end else if (phase == 2) begin
        @(negedge e.ctl.clk);
        e.ctl.tile_rst_n[tile] = 1'b1;
        e.ctl.ctrl_rst_n[ctrl] = 1'b1;
        e.sb.lossy[tile] = 0;
      end
      e.cycles(2);
      e.reg_read(e.node_reg(xni_node, `YNK_X_STATUS), status, slverr);
      if (slverr || status[4] != held)
        e.sb.error($sformatf("target NI %0d STATUS %08h, bit 4 expected %0d", ctrl, status, held));
      e.reg_read(e.node_reg(tile, `YNK_R_STATUS), status, slverr);
      if (slverr || status[4] != held)
        e.sb.error($sformatf("tile %0d STATUS %08h, bit 4 expected %0d", tile, status, held));
    end

    // Both NIs serve a line read right after the reset
    e.submit(e.burst(tile, 0, line_at(tile, ctrl, 400), 1, 5, `YNK_BURST_INCR));
    e.drain(20000);
  endtask

  // Resets of one to three cycles while line reads return to the tile across link replays.
  // The bound tile checker asserts that the first flit into the NI after each reset is a head.
  task reset_split();
    int victim = 0;
    int rounds = 120;
    bit [31:0] status;
    bit slverr;

    // Turn the link error threshold off, because errors this dense would fail the links
    e.reg_write(e.node_reg(`YNK_NODE_ALL, `YNK_R_LINK_CFG), 32'h2040_4000);
    e.knobs(0, 0, 0, 2);
    for (int round = 0; round < rounds; round++) begin
      int length = 1 + round % 3;
      for (int count = 0; count < 6; count++) begin
        e.submit(e.burst(victim, 0, line_at(victim, count % e.ctrls, 500 + round * 6 + count), 1, 5,
                         `YNK_BURST_INCR, count % 4));
      end
      e.cycles(16 + $urandom_range(0, 24));
      @(negedge e.ctl.clk);
      e.ctl.tile_rst_n[victim] = 1'b0;
      cut_tile(victim);
      repeat (length - 1) @(negedge e.ctl.clk);
      e.ctl.tile_rst_n[victim] = 1'b1;
      e.sb.lossy[victim] = 0;
    end
    e.drain(60000);

    // The case must have been hit, and the tile must still work
    $display("[%0d] %0d short resets cut an open packet, %0d were followed by a head",
             ynk_tb_cycle, ynk_tile_chk_pkg::short_resets_open,
             ynk_tile_chk_pkg::heads_after_short_reset);
    if (ynk_tile_chk_pkg::short_resets_open == 0)
      e.sb.error("no short reset met a packet split at the NI");
`ifdef YNK_TB_NOISE
    if (ynk_channel_stats_pkg::flit_flips == 0) e.sb.error("no bit errors were injected");
`else
    e.sb.error("this test needs the noisy channel build (run.sh with NOISE=1)");
`endif
    e.submit(e.burst(victim, 0, line_at(victim, 0, 1400), 1, 5, `YNK_BURST_INCR));
    e.drain(20000);
    for (int node = 0; node < e.tiles; node++) begin
      e.reg_read(e.node_reg(node, `YNK_R_STATUS), status, slverr);
      if (status[3:0] != 0) e.sb.error($sformatf("node %0d reports failed links %b", node, status[3:0]));
    end
  endtask

  function void mark_ctrl(axi_burst req, int ctrl);
    longint unsigned first;
    longint unsigned last;
    e.model.burst_span(req, first, last);
    for (longint unsigned line = first >> 6; line <= last >> 6; line++) begin
      if (e.model.ctrl_of(line << 6) == ctrl) req.may_fail = 1;
    end
  endfunction

  // A response that comes back after its tile was reset is sunk
  task stale_rsp();
    int tile = e.tiles - 1;
    int ctrl = 0;
    longint unsigned old_line = line_at(tile, ctrl, 30);
    longint unsigned new_line = line_at(tile, ctrl, 31);
    axi_burst old_read = e.burst(tile, 0, old_line, 1, 5, `YNK_BURST_INCR, 0);
    axi_burst new_read = e.burst(tile, 0, new_line, 1, 5, `YNK_BURST_INCR, 0);
    int seen;
    bit found;
    e.memory[ctrl].hold_line[old_line>>6] = 1;
    e.memory[ctrl].hold_line[new_line>>6] = 1;
    e.memory[ctrl].store[old_line] = 8'h5a;
    seen = e.memory[ctrl].addr_log.size();
    e.submit(old_read);
    wait_controller(ctrl, seen + 1);
    @(negedge e.ctl.clk);
    e.ctl.tile_rst_n[tile] = 1'b0;
    cut_tile(tile);
    e.cycles(10);
    @(negedge e.ctl.clk);
    e.ctl.tile_rst_n[tile] = 1'b1;
    e.sb.lossy[tile] = 0;
    seen = e.memory[ctrl].addr_log.size();
    e.submit(new_read);
    wait_controller(ctrl, seen + 1);
    e.memory[ctrl].hold_line.delete(old_line >> 6);
    e.cycles(60);
    if (new_read.done) e.sb.error("new read completed while its data was still held");
    e.memory[ctrl].hold_line.delete(new_line >> 6);
    e.drain(5000);
    e.find_event(`YNK_EVT_STALE_RSP, found);
    if (!found) e.sb.error("stale response was not logged");
  endtask

  task wait_controller(int ctrl, int count);
    int waited = 0;
    while (e.memory[ctrl].addr_log.size() < count && waited < 2000) begin
      e.cycles(1);
      waited++;
    end
    if (waited >= 2000) e.sb.error($sformatf("request never reached controller %0d", ctrl));
  endtask

  // A tile reset while its packet is stuck half way in the network
  task partial_pkt();
    int list[$];
    int ctrl = 0;
    int victim = e.tiles - 1;
    pick_tiles(list, 8);
    if (!(victim inside {list})) list.push_back(victim);
    e.memory[ctrl].ready_gap = 97;
    foreach (list[index]) begin
      for (int count = 0; count < 10; count++) begin
        e.submit(
            e.burst(
            list[index], 1, line_at(list[index], ctrl, 50 + count), 1, 5, `YNK_BURST_INCR, count % 4
            ));
      end
    end
    e.cycles(300);
    @(negedge e.ctl.clk);
    e.ctl.tile_rst_n[victim] = 1'b0;
    cut_tile(victim);
    e.cycles(20);
    @(negedge e.ctl.clk);
    e.ctl.tile_rst_n[victim] = 1'b1;
    e.sb.lossy[victim] = 0;
    e.memory[ctrl].ready_gap = 0;
    e.drain(60000);

    // The controller still serves every tile, the reset one included
    foreach (list[index]) begin
      e.submit(e.burst(list[index], 0, line_at(list[index], ctrl, 60), 1, 5, `YNK_BURST_INCR));
    end
    e.drain(20000);
  endtask

  // Device writes with one ID reach the controller in order
  task device_order();
    int list[$];
    int ctrl = e.ctrls / 2;
    e.reg_write(e.node_reg(`YNK_NODE_XNI_BASE + ctrl, `YNK_X_QUOTA0), 32'h0000_0002);
    e.reconfigure();
    pick_tiles(list, 8);
    e.knobs(0, 0, 10, 60);
    foreach (list[index]) begin
      for (int pair = 0; pair < 4; pair++) begin
        axi_burst first = e.burst(
            list[index], 1, line_at(list[index], ctrl, 70 + 2 * pair), 1, 5, `YNK_BURST_INCR, 9
        );
        axi_burst second = e.burst(
            list[index], 1, line_at(list[index], ctrl, 71 + 2 * pair), 1, 5, `YNK_BURST_INCR, 9
        );
        first.cache  = 4'h0;
        second.cache = 4'h0;
        e.submit(first);
        e.submit(second);
      end
    end
    e.drain(60000);
    foreach (list[index]) begin
      for (int pair = 0; pair < 4; pair++) begin
        longint first_done = -1;
        longint second_start = -1;
        longint unsigned first_addr = line_at(list[index], ctrl, 70 + 2 * pair);
        longint unsigned second_addr = line_at(list[index], ctrl, 71 + 2 * pair);
        foreach (e.memory[ctrl].done_log[entry]) begin
          if (e.memory[ctrl].done_log[entry].addr == first_addr)
            first_done = e.memory[ctrl].done_log[entry].ready_cycle;
        end
        foreach (e.memory[ctrl].addr_log[entry]) begin
          if (e.memory[ctrl].addr_log[entry].addr == second_addr)
            second_start = e.memory[ctrl].addr_log[entry].addr_cycle;
        end
        if (first_done < 0 || second_start < 0)
          e.sb.error($sformatf(
                     "device pair %0d of tile %0d never reached the controller", pair, list[index]
                     ));
        else if (second_start <= first_done)
          e.sb.error($sformatf(
                     "device write %0h issued at %0d count_before %0h finished at %0d",
                     second_addr,
                     second_start,
                     first_addr,
                     first_done
                     ));
      end
    end
  endtask

  // Register reset values, strobes and unmapped addresses
  task regs();
    int list[$];
    pick_tiles(list, 6);
    foreach (list[index]) begin
      int node = list[index];
      for (int reg_index = 0; reg_index <= `YNK_R_MRSP_ROUTE; reg_index++) begin
        e.reg_check(e.node_reg(node, reg_index));
        if (e.model.is_shadowed(node, reg_index)) e.reg_check(e.node_reg(node, reg_index + (1 << `YNK_REG_ACTIVE_BIT)));
      end
    end
    for (int ctrl = 0; ctrl < e.ctrls; ctrl += (e.ctrls > 2 ? 3 : 1)) begin
      int node = `YNK_NODE_XNI_BASE + ctrl;
      for (int reg_index = 0; reg_index <= `YNK_X_NODE_CTRL; reg_index++) begin
        e.reg_check(e.node_reg(node, reg_index), reg_index == `YNK_X_STATUS ? 0 : '1);
      end
    end
    e.reg_check(`YNK_G_ID);
    e.reg_check(`YNK_G_STATUS, 32'hf7);
    e.reg_check(`YNK_G_DRAIN_TIMEOUT);
    e.reg_check(`YNK_G_IRQ_STATUS);
    e.reg_check(`YNK_G_IRQ_MASK);
    e.reg_check(`YNK_G_LOG_COUNT);
    e.reg_check(`YNK_G_LOG_OVERFLOW);
    e.reg_check(`YNK_G_FUSE_LO);
    e.reg_check(`YNK_G_FUSE_HI);

    // Partial strobes and holes in the map give PSLVERR
    e.reg_write(e.node_reg(list[0], `YNK_R_TOKEN), 32'h1234_5678, 4'h3);
    e.reg_check(e.node_reg(list[0], `YNK_R_TOKEN));
    e.reg_write(`YNK_G_TIMESTAMP + 4, 32'h1);
    e.reg_check(`YNK_G_TIMESTAMP + 4);
    e.reg_check(e.node_reg(list[0], 20));
    e.reg_check(e.node_reg(list[0], 22));
    e.reg_check(e.node_reg(list[0], `YNK_R_TREE_NUM0 + `YNK_TREE_NUM_REGS));
    e.reg_check(e.node_reg(100, 0));
    e.reg_check(e.node_reg(`YNK_NODE_XNI_BASE, 25));

    // Shadow writes show on the active copy only after a commit
    e.reg_write(e.node_reg(list[1], `YNK_R_TOKEN), 32'h8010_0100);
    e.reg_check(e.node_reg(list[1], `YNK_R_TOKEN));
    e.reg_check(e.node_reg(list[1], `YNK_R_TOKEN + (1 << `YNK_REG_ACTIVE_BIT)));
    e.reconfigure();
    e.reg_check(e.node_reg(list[1], `YNK_R_TOKEN + (1 << `YNK_REG_ACTIVE_BIT)));
    e.reg_check(`YNK_G_STATUS, 32'hf7);
  endtask

  // Zero-load latency, AR to AR and stream to stream, fitted per hop
  task lat_hop();
    int list[$];
    real sum_h = 0;
    real sum_l = 0;
    real sum_hh = 0;
    real sum_hl = 0;
    int samples = 0;
    real slope;
    pick_tiles(list, 4);
    e.knobs(0, 0, 0, 0);
    foreach (list[index]) begin
      for (int ctrl = 0; ctrl < e.ctrls; ctrl++) begin
        int tile = list[index];
        int seen = e.memory[ctrl].addr_log.size();
        axi_burst req = e.burst(tile, 0, line_at(tile, ctrl, 300), 0, 5, `YNK_BURST_INCR);
        int hops = e.model.hops(tile, ctrl);
        longint latency;
        e.submit(req);
        e.drain(2000);
        if (e.memory[ctrl].addr_log.size() != seen + 1) begin
          e.sb.error("read not seen at its controller");
          continue;
        end
        latency = e.memory[ctrl].addr_log[seen].addr_cycle - req.addr_cycle;
        $display("[%0d] tile %0d to controller %0d, %0d hops, AR to AR %0d cycles", ynk_tb_cycle,
                 tile, ctrl, hops, latency);
        sum_h += hops;
        sum_l += latency;
        sum_hh += hops * hops;
        sum_hl += hops * latency;
        samples++;
      end
    end
    slope = (samples * sum_hl - sum_h * sum_l) / (samples * sum_hh - sum_h * sum_h);
    $display("[%0d] memory network: %.2f cycles per hop, %.2f cycles at zero hops", ynk_tb_cycle,
             slope, (sum_l - slope * sum_h) / samples);
    if (slope > 3.05) e.sb.error($sformatf("%.2f cycles per hop, the target is 3", slope));
    stream_fit();
  endtask

  task stream_fit();
    real sum_h = 0;
    real sum_l = 0;
    real sum_hh = 0;
    real sum_hl = 0;
    int  samples = 0;
    real slope;
    for (int dst = 1; dst < e.tiles; dst += (e.tiles > 4 ? 9 : 1)) begin
      axis_msg msg = e.message(0, `YNK_CLS_C_REQ, dst, 1);
      int hops = e.model.tile_x(dst) + e.model.tile_y(dst);
      longint latency;
      int count_before = e.stream_rx[dst][`YNK_CLS_C_REQ].received;
      e.send(msg);
      e.drain(2000);
      if (e.stream_rx[dst][`YNK_CLS_C_REQ].received != count_before + 1) continue;
      latency = e.stream_rx[dst][`YNK_CLS_C_REQ].first_beat_cycle - msg.send_cycle;
      $display("[%0d] tile 0 to tile %0d, %0d hops, stream %0d cycles", ynk_tb_cycle, dst, hops,
               latency);
      sum_h += hops;
      sum_l += latency;
      sum_hh += hops * hops;
      sum_hl += hops * latency;
      samples++;
    end
    if (samples < 2) begin
      e.sb.error("too few stream samples to fit");
      return;
    end
    slope = (samples * sum_hl - sum_h * sum_l) / (samples * sum_hh - sum_h * sum_h);
    $display("[%0d] domain network: %.2f cycles per hop", ynk_tb_cycle, slope);
    if (slope > 3.05) e.sb.error($sformatf("%.2f cycles per hop, the target is 3", slope));
  endtask

  // Corner to corner, AR at tile (0,0) to AR at the far controller
  // The write is reported but not judged, because its header waits for the W beats.
  task lat_corner();
    int ctrl = e.ctrls - 1;
    int hops = e.model.hops(0, ctrl);
    int budget = 50 - 3 * (14 - hops);
    e.knobs(0, 0, 0, 0);
    for (int write = 0; write < 2; write++) begin
      int seen = e.memory[ctrl].addr_log.size();
      axi_burst req = e.burst(0, write, line_at(0, ctrl, 400), write ? 1 : 0, 5, `YNK_BURST_INCR);
      longint latency;
      longint header;
      e.submit(req);
      e.drain(2000);
      if (e.memory[ctrl].addr_log.size() != seen + 1) begin
        e.sb.error("request not seen at the far controller");
        continue;
      end
      latency = e.memory[ctrl].addr_log[seen].addr_cycle - req.addr_cycle;
      $display("[%0d] %s at tile 0 to controller %0d (%0d hops): %0d cycles to the controller",
               ynk_tb_cycle, write ? "AW" : "AR", ctrl, hops, latency);
      if (!write) begin
        header = ynk_tb_head_cycle[ctrl] - ynk_tb_ar0_cycle;
        $display("[%0d] AR at tile 0 to the header at target NI %0d: %0d cycles, budget %0d",
                 ynk_tb_cycle, ctrl, header, budget);
        if (header > budget)
          e.sb.error($sformatf("corner latency %0d cycles over the budget of %0d", header, budget));
      end
    end
  endtask

  // Line of a burst as the tile wrote it, full strobes
  function axi_burst full_line(int tile, bit write, longint unsigned addr, int id);
    axi_burst req = e.burst(tile, write, addr, 1, 5, `YNK_BURST_INCR, id);
    foreach (req.wstrb[beat]) req.wstrb[beat] = '1;
    return req;
  endfunction

  function bit same_line_data(axi_burst read, beat_t expected[$]);
    return read.rdata.size() == 2 && read.rdata[0] == expected[0] && read.rdata[1] == expected[1];
  endfunction

  // Two tiles write one line, the line ends as one of the two packets
  task two_writers();
    int first = 0;
    int second = e.tiles - 1;
    axi_burst writes[$];
    axi_burst reads[$];
    e.knobs(10, 10, 0, 20);
    for (int line = 0; line < 2 * e.ctrls; line++) begin
      longint unsigned addr = 64'h8000_0000 + 64 * line;
      axi_burst one = full_line(first, 1, addr, 3);
      axi_burst other = full_line(second, 1, addr, 3);
      one.no_model   = 1;
      other.no_model = 1;
      writes.push_back(one);
      writes.push_back(other);
      e.submit(one);
      e.submit(other);
    end
    e.drain(20000);
    for (int line = 0; line < 2 * e.ctrls; line++) begin
      axi_burst read = full_line(first, 0, 64'h8000_0000 + 64 * line, 4);
      read.no_model = 1;
      reads.push_back(read);
      e.submit(read);
    end
    e.drain(20000);
    foreach (reads[line]) begin
      if (!same_line_data(
              reads[line], writes[2*line].wdata
          ) && !same_line_data(
              reads[line], writes[2*line+1].wdata
          ))
        e.sb.error($sformatf("line %0h holds neither write whole", reads[line].addr));
    end
  endtask

  // One tile, a write and a read of one line, ordered by address acceptance
  task same_line();
    int tile = 0;
    for (int pair = 0; pair < 4 * e.ctrls; pair++) begin
      longint unsigned addr = line_at(tile, pair % e.ctrls, 500 + pair);
      axi_burst write = full_line(tile, 1, addr, 1);
      axi_burst read = full_line(tile, 0, addr, 2);
      beat_t old_data[$];
      for (int beat = 0; beat < 2; beat++) begin
        beat_t data;
        for (int lane = 0; lane < DataBytes; lane++) begin
          data[8*lane+:8] = e.model.peek(addr + 32 * beat + lane);
        end
        old_data.push_back(data);
      end
      write.no_wait = 1;
      read.no_wait  = 1;
      read.no_model = 1;

      // Present both addresses in one cycle for the first half of the pairs
      e.knobs(pair < 2 * e.ctrls ? 0 : 30, 10, 0, 20);
      if (pair % 2 == 0) begin
        e.submit(write);
        e.submit(read);
      end else begin
        e.submit(read);
        e.submit(write);
      end
      e.drain(5000);

      // A read accepted in the same cycle as the write sees the write
      if (read.addr_cycle >= write.addr_cycle) begin
        if (!same_line_data(read, write.wdata))
          e.sb.error($sformatf(
                     "read of %0h accepted at %0d missed the write accepted at %0d, %s",
                     addr,
                     read.addr_cycle,
                     write.addr_cycle,
                     same_line_data(
                         read, old_data
                     ) ? "old data returned" : "neither returned"
                     ));
      end else if (!same_line_data(read, old_data)) begin
        e.sb.error($sformatf(
                   "read of %0h accepted at %0d saw the write accepted at %0d",
                   addr,
                   read.addr_cycle,
                   write.addr_cycle
                   ));
      end
    end
  endtask

  function bit need_case();
    if (case_path == "")
      e.sb.error("this test needs +case=FILE, checked by the configuration checker");
    return case_path != "";
  endfunction

  // Tiles of one partition, up to a count
  function void tiles_of(int part, int count, output int list[$]);
    list.delete();
    for (int tile = e.tiles - 1; tile >= 0 && list.size() < count; tile--) begin
      if (e.model.part_of(tile) == part && e.model.members_of(tile) [tile]) list.push_back(tile);
    end
  endfunction

  // Two partitions at one controller's quota
  task quota_two_part();
    int ctrl = 0;
    int quota[2] = '{2, 4};
    int reserve[2] = '{0, 2};
    int part_of_addr[longint unsigned];
    int peak[2];
    int count[2];
    int list[$];
    if (!need_case()) return;
    e.load_case(case_path);
    for (int part = 0; part < 2; part++) begin
      e.reg_write(e.node_reg(`YNK_NODE_XNI_BASE + ctrl, `YNK_X_QUOTA0 + part),
                  quota[part] | (reserve[part] << 8));
    end
    e.reconfigure();
    e.knobs(0, 0, 20, 60);
    for (int part = 0; part < 2; part++) begin
      tiles_of(part, 4, list);
      if (list.size() == 0) e.sb.error($sformatf("partition %0d has no member tile", part));
      foreach (list[index]) begin
        for (int count = 0; count < 12; count++) begin
          longint unsigned addr = line_at(list[index], ctrl, 600 + count);
          part_of_addr[addr] = part;
          e.submit(full_line(list[index], count % 2, addr, count % 4));
        end
      end
    end
    e.drain(60000);

    // Requests a partition holds at the controller never pass its quota
    for (longint cycle = 0; cycle <= ynk_tb_cycle; cycle++) begin
      count = '{0, 0};
      foreach (e.memory[ctrl].done_log[index]) begin
        longint unsigned addr = e.memory[ctrl].done_log[index].addr;
        if (!part_of_addr.exists(addr)) continue;
        if (e.memory[ctrl].done_log[index].addr_cycle <= cycle &&
            e.memory[ctrl].done_log[index].ready_cycle >= cycle)
          count[part_of_addr[addr]]++;
      end
      for (int part = 0; part < 2; part++) if (count[part] > peak[part]) peak[part] = count[part];
    end
    for (int part = 0; part < 2; part++) begin
      $display("[%0d] partition %0d held up to %0d requests at controller %0d, quota %0d",
               ynk_tb_cycle, part, peak[part], ctrl, quota[part]);
      if (peak[part] > quota[part]) e.sb.error($sformatf("partition %0d passed its quota", part));
    end
  endtask

  // Snoops in flight when a new partitioning is committed
  task reconf_bcast();
    int list[$];
    if (!need_case()) return;
    e.load_case(case_path, 0);
    e.knobs(10, 10, 0, 0);
    pick_tiles(list, 12);
    foreach (list[index]) begin
      e.send(e.message(list[index], `YNK_CLS_C_SNP, 0, 2));
      e.send(e.message(list[index], `YNK_CLS_C_SNP, 0, 1, 1));
    end
    while (e.traffic_busy() && e.sb.msgs_sent < 2 * list.size()) e.cycles(1);
    e.reconfigure();
    e.drain(20000);

    // Snoops and requests after the commit follow the new boundary
    foreach (list[index]) begin
      e.send(e.message(list[index], `YNK_CLS_C_SNP, 0, 1));
      e.send(e.message(list[index], `YNK_CLS_C_REQ, (list[index] + 1) % e.tiles, 1));
    end
    e.drain(20000);
  endtask

  `include "ynk_tests_load.svh"
  `include "ynk_tests_fault.svh"
  `include "ynk_tests_tree.svh"
  `include "ynk_tests_reconf.svh"
  `include "ynk_tests_verif.svh"
  `include "ynk_tests_reset.svh"
  `include "ynk_tests_snoop.svh"
endclass
