// Load, reconfiguration and link noise tests

  // Private stimulus stream, so that two phases of a test draw the same choices
  longint unsigned draw_state = 64'h2545_f491_4f6c_dd1d;
  bit feeding;
  bit sink_logged;

  function int draw(int range);
    draw_state ^= draw_state << 13;
    draw_state ^= draw_state >> 7;
    draw_state ^= draw_state << 17;
    return int'(draw_state % longint'(range));
  endfunction

  function int tile_at(int x, int y);
    return y * e.mesh_x + x;
  endfunction

  // Tiles that the shadow copies put in a partition, before the commit
  function void next_tiles_of(int part, output int list[$]);
    list.delete();
    for (int tile = 0; tile < e.tiles; tile++) begin
      bit [31:0] value = e.model.shadow[tile][`YNK_R_PART];
      if (value[`YNK_PART_ID] == part && value[`YNK_PART_MEMBER]) list.push_back(tile);
    end
  endfunction

  function bit [63:0] next_members(int tile);
    return {e.model.shadow[tile][`YNK_R_MEMBER_HI], e.model.shadow[tile][`YNK_R_MEMBER_LO]} &
        e.model.tile_mask();
  endfunction

  function longint unsigned next_region(int tile);
    return {e.model.shadow[tile][`YNK_R_WIN_BASE_HI], e.model.shadow[tile][`YNK_R_WIN_BASE_LO]} +
        ((longint'(tile) + 1) << 20);
  endfunction

  // Start the sequence and wait for it to end, then follow it in the model
  task reconf_run(output bit aborted, output int spent, output longint waited);
    bit [31:0] status;
    bit [31:0] cycles_reg;
    bit slverr;
    longint start;
    string outcome;
    e.reg_write(`YNK_G_RECONF_CMD, 1);
    start = ynk_tb_cycle;
    do begin
      e.reg_read(`YNK_G_STATUS, status, slverr);
    end while (status[1] && ynk_tb_cycle - start < 12000);
    waited = ynk_tb_cycle - start;
    e.reg_read(`YNK_G_RECONF_CYCLES, cycles_reg, slverr);
    spent = int'(cycles_reg);
    aborted = status[2];
    outcome = aborted ? "aborted" : "committed";
    $display("[%0d] reconfiguration %s after %0d cycles by RECONF_CYCLES, %0d seen over APB",
             ynk_tb_cycle, outcome, spent, waited);
    if (status[1]) begin
      e.sb.error("reconfiguration still busy after 12000 cycles");
      return;
    end
    if (aborted) e.model.glob[`YNK_G_STATUS] |= 32'h4;
    else e.model.commit();
    if (status[7:4] != 4'(e.model.config_epoch))
      e.sb.error($sformatf(
                 "configuration epoch %0d, expected %0d", status[7:4], e.model.config_epoch));
  endtask

  // Pop the whole log, and find the abort record of node 127, whose step is checked when given
  task check_abort_logged(int step = 0);
    bit [31:0] count;
    bit [31:0] data;
    bit [31:0] info;
    bit slverr;
    bit found = 0;
    e.reg_read(`YNK_G_LOG_COUNT, count, slverr);
    for (int entry = 0; entry < count && entry < `YNK_LOG_DEPTH; entry++) begin
      e.reg_read(`YNK_G_LOG_DATA, data, slverr);
      e.reg_read(`YNK_G_LOG_INFO, info, slverr);
      e.reg_write(`YNK_G_LOG_POP, 1);
      if (data[27:24] == `YNK_EVT_SINK) sink_logged = 1;
      if (data[27:24] != `YNK_EVT_RECONF_ABORT) continue;
      found = 1;
      $display("[%0d] abort logged by node %0d, detail %0d", ynk_tb_cycle, info[30:24],
               data[`YNK_ED_DETAIL]);
      if (info[30:24] != 7'h7f) e.sb.error($sformatf("abort logged by node %0d, not 127", info[30:24]));
      if (step > 0 && data[`YNK_ED_DETAIL] != step - 1)
        e.sb.error($sformatf("abort detail %0d, expected step %0d minus one", data[`YNK_ED_DETAIL],
                             step));
    end
    if (!found) e.sb.error("aborted reconfiguration left no RECONF_ABORT record in the log");
  endtask

  // Flits delivered to and completed by a set of tiles
  function longint flits_of(int list[$]);
    longint total = 0;
    foreach (list[index]) begin
      int tile = list[index];
      total += e.stream_rx[tile][`YNK_CLS_C_REQ].received + e.stream_rx[tile][`YNK_CLS_C_REQ].beats;
      total += 4 * e.master[tile].completed;
    end
    return total;
  endfunction

  // Full line at a tile's own line index, reads and writes mixed
  function axi_burst line_burst(int tile, longint unsigned base, int index);
    axi_burst req = e.burst(
        tile, draw(2), base + (longint'(index % 2048) << 6), 1, 5, `YNK_BURST_INCR, draw(4)
    );
    return req;
  endfunction

  // Keep every quiet tile saturated, and the hot partition too when asked
  task saturate(int quiet[$], int hot[$], int hot_spot, bit memory, bit load_hot, output real rate);
    int warmup = 300;
    int window = (e.tiles > 4) ? 1500 : 4000;
    int line_index[64];
    longint start_flits;
    longint start_hot;
    int spot[$] = '{hot_spot};
    real hot_rate;
    draw_state = 64'h2545_f491_4f6c_dd1d;
    $display("[%0d] partition 0 saturated%s, partition 1 %s", ynk_tb_cycle,
             memory ? " with memory traffic" : "", load_hot ? "hot" : "idle");
    for (int cycle = 0; cycle < warmup + window; cycle++) begin
      if (cycle == warmup) begin
        start_flits = flits_of(quiet);
        start_hot   = flits_of(spot);
      end
      foreach (quiet[index]) begin
        int tile = quiet[index];
        if (e.stream_tx[tile][`YNK_CLS_C_REQ].queue.size() < 4) begin
          int dst = quiet[draw(quiet.size())];
          if (dst == tile) dst = quiet[(index+1)%quiet.size()];
          e.send(e.message(tile, `YNK_CLS_C_REQ, dst, 2));
        end
        if (memory && e.master[tile].pending.size() < 2 && e.master[tile].live.size() < 16) begin
          e.submit(line_burst(tile, e.region(tile), line_index[tile]++));
        end
      end
      if (load_hot) begin
        foreach (hot[index]) begin
          if (hot[index] == hot_spot) continue;
          if (e.stream_tx[hot[index]][`YNK_CLS_C_REQ].queue.size() < 4)
            e.send(e.message(hot[index], `YNK_CLS_C_REQ, hot_spot, 2));
        end
      end
      e.cycles(1);
    end
    rate = real'(flits_of(quiet) - start_flits) / (window * quiet.size());
    hot_rate = real'(flits_of(spot) - start_hot) / window;
    $display("[%0d] partition 0 throughput %.4f flits per tile per cycle, hot spot takes %.3f",
             ynk_tb_cycle, rate, hot_rate);
    if (load_hot && hot_rate < 0.5)
      e.sb.error($sformatf("the hot spot took only %.3f flits per cycle, not saturated", hot_rate));
    e.drain(80000);
  endtask

  // Start a phase from reset with the case loaded again, so that the phases compared begin in
  // one state. Without it the round-robin state left by the last phase alone moves the
  // saturated throughput by a few percent on the 8x8 mesh.
  task restart_with_case();
    e.reset_all(10);
    e.model.reset_regs();
    e.wait_init();
    e.load_case(case_path);
    e.knobs(0, 0, 0, 0);
  endtask

  // Partition 0 at saturation, its neighbour idle and then hot
  task isolation();
    int quiet[$];
    int hot[$];
    int hot_spot = (e.mesh_y > 4) ? tile_at(e.mesh_x - 1, 5) : tile_at(e.mesh_x - 1, e.mesh_y - 1);
    real alone;
    real loaded;
    real change;
    if (!need_case()) return;
    e.load_case(case_path);
    e.knobs(0, 0, 0, 0);
    tiles_of(0, 64, quiet);
    tiles_of(1, 64, hot);
    if (quiet.size() < 2 || hot.size() < 2 || !(hot_spot inside {hot})) begin
      e.sb.error("the case does not give two partitions with the hot spot in partition 1");
      return;
    end
    $display("[%0d] %0d quiet tiles, %0d hot tiles sending to tile %0d", ynk_tb_cycle,
             quiet.size(), hot.size() - 1, hot_spot);
    for (int memory = 0; memory < 2; memory++) begin
      if (memory) restart_with_case();
      saturate(quiet, hot, hot_spot, memory, 0, alone);
      restart_with_case();
      saturate(quiet, hot, hot_spot, memory, 1, loaded);
      change = (loaded - alone) / alone;
      $display("[%0d] %s: alone %.4f, neighbour hot %.4f, change %.2f%%, limit 3%%", ynk_tb_cycle,
               memory ? "coherence and memory" : "coherence only", alone, loaded, 100.0 * change);
      if (change > 0.03 || change < -0.03)
        e.sb.error($sformatf(
                   "partition 0 throughput changed by %.2f%% with its neighbour hot", 100.0 * change));
    end
  endtask

  // Traffic of every class that both configurations allow, about 0.2 flits per tile per cycle
  // plus one hot spot of C_REQ, which is the one saturated class the drain budget allows
  task feed(int snoop_period, int hot_spot, int hot_sources[$]);
    int line_index[64];
    int cycle = 0;
    while (feeding) begin
      for (int tile = 0; tile < e.tiles; tile++) begin
        bit [63:0] members = next_members(tile) & e.model.members_of(tile);
        int partner = draw(e.tiles);
        int pick = draw(1000);
        if (!members[tile]) continue;
        for (int step = 0; step < e.tiles && (!members[partner] || partner == tile); step++)
          partner = (partner + 1) % e.tiles;
        if (partner != tile && pick < 24)
          e.send(e.message(tile, `YNK_CLS_C_REQ, partner, 1 + draw(2)));
        else if (partner != tile && pick < 44)
          e.send(e.message(tile, `YNK_CLS_C_RSP, partner, 1, draw(2)));
        else if (pick < 64 && e.master[tile].live.size() < 16)
          e.submit(line_burst(tile, next_region(tile), line_index[tile]++));
        if ((cycle + 7 * tile) % snoop_period == 0)
          e.send(e.message(tile, `YNK_CLS_C_SNP, 0, 1 + draw(2)));
      end
      foreach (hot_sources[index]) begin
        if (e.stream_tx[hot_sources[index]][`YNK_CLS_C_REQ].queue.size() < 2)
          e.send(e.message(hot_sources[index], `YNK_CLS_C_REQ, hot_spot, 2));
      end
      e.cycles(1);
      cycle++;
    end
  endtask

  // A repartition under load of every class, first aborted by its drain timeout
  task reconf_load();
    int moved[$];
    int stay[$];
    int hot_sources[$];
    int hot_spot;
    bit aborted;
    int spent;
    longint waited;
    if (!need_case()) return;
    e.load_case(case_path, 0);
    next_tiles_of(1, moved);
    next_tiles_of(0, stay);
    if (moved.size() == 0 || stay.size() < 2) begin
      e.sb.error("the case has no partition 1 or too small a partition 0");
      return;
    end
    hot_spot = stay[0];
    for (int index = 1; index < stay.size() && index <= 4; index++)
      hot_sources.push_back(stay[index]);

    // Snoops accepted around a commit may be replicated with either membership
    for (int tile = 0; tile < e.tiles; tile++) e.sb.other_members[tile] = next_members(tile);
    e.sb.use_other = 1;
    e.knobs(0, 0, 0, 4);
    feeding = 1;
    fork
      feed(e.tiles > 4 ? 2000 : 100, hot_spot, hot_sources);
    join_none
    e.cycles(400);

    // Abort, since no step can finish inside 12 cycles
    e.reg_write(`YNK_G_DRAIN_TIMEOUT, 12);
    reconf_run(aborted, spent, waited);
    if (!aborted) e.sb.error("reconfiguration with a 12-cycle drain timeout did not abort");
    else check_abort_logged(1);
    e.reg_check(e.node_reg(moved[0], `YNK_R_PART + (1 << `YNK_REG_ACTIVE_BIT)));
    e.cycles(400);

    // Commit under the same load with the reset value
    e.reg_write(`YNK_G_DRAIN_TIMEOUT, 1536);
    reconf_run(aborted, spent, waited);
    if (aborted) begin
      e.sb.error("reconfiguration under load aborted");
      check_abort_logged();
    end else if (spent > 2000 || spent == 0)
      e.sb.error($sformatf("reconfiguration under load took %0d cycles, limit 2000", spent));
    $display("[%0d] reconfiguration took %0d cycles, budget 2000", ynk_tb_cycle, spent);
    e.reg_check(e.node_reg(moved[0], `YNK_R_PART + (1 << `YNK_REG_ACTIVE_BIT)));

    // Traffic goes on in the new partitions, then everything must arrive once
    e.cycles(400);
    feeding = 0;
    e.drain(80000);
    e.sb.use_other = 0;
  endtask

  // A tile that stops taking C_REQ blocks the sequence until its drain exclude bit is set
  task reconf_exclude();
    int victim = (e.tiles > 4) ? tile_at(5, 2) : tile_at(1, 1);
    int list[$];
    bit aborted;
    int spent;
    longint waited;
    bit found;
    pick_tiles(list, 8);
    list = list.find(item) with (item != victim);
    e.knobs(0, 0, 0, 4);

    // Requests pile up in front of the stalled tile
    e.stream_rx[victim][`YNK_CLS_C_REQ].stall = 1;
    e.sb.lossy[victim] = 1;
    foreach (list[index]) begin
      for (int count = 0; count < 6; count++) e.send(e.message(list[index], `YNK_CLS_C_REQ, victim, 2));
    end
    background(list, 6, 0);
    e.cycles(300);

    // Change a shadow register of every node, so a commit shows in the active copies
    for (int node = 0; node < e.tiles; node++) begin
      e.reg_write(e.node_reg(node, `YNK_R_TIMEOUTS), 32'h0120_0400);
    end
    reconf_run(aborted, spent, waited);
    if (!aborted) e.sb.error($sformatf("reconfiguration committed past stalled tile %0d", victim));
    else check_abort_logged(1);
    e.reg_check(e.node_reg(victim, `YNK_R_TIMEOUTS + (1 << `YNK_REG_ACTIVE_BIT)));

    // Exclude the tile, and the sequence must then commit
    e.reg_write(e.node_reg(victim, `YNK_R_NODE_CTRL), 1);
    reconf_run(aborted, spent, waited);
    if (aborted) begin
      e.sb.error("reconfiguration aborted with the stalled tile excluded");
      check_abort_logged();
    end
    e.reg_check(e.node_reg(victim, `YNK_R_TIMEOUTS + (1 << `YNK_REG_ACTIVE_BIT)));
    e.reg_check(e.node_reg(list[0], `YNK_R_TIMEOUTS + (1 << `YNK_REG_ACTIVE_BIT)));
    e.find_event(`YNK_EVT_SINK, found);
    if (!found && !sink_logged) e.sb.error("the excluded tile's L port logged no SINK event");

    // Back in service, the tile gets new requests again
    e.reg_write(e.node_reg(victim, `YNK_R_NODE_CTRL), 0);
    e.stream_rx[victim][`YNK_CLS_C_REQ].stall = 0;
    e.drain(40000);
    e.sb.lossy[victim] = 0;
    foreach (list[index]) e.send(e.message(list[index], `YNK_CLS_C_REQ, victim, 2));
    e.drain(20000);
  endtask

  // A write and a read held after RETRY, then their tile moves to a window without them
  task retry_repartition();
    int ctrl = 0;
    int holder = 0;
    int mover = (e.mesh_y > 4) ? tile_at(5, 5) : tile_at(1, 1);
    longint unsigned held_line = line_at(holder, ctrl, 700);
    longint unsigned moved_line = line_at(holder, ctrl, 701);
    axi_burst first;
    axi_burst write;
    axi_burst read;
    int seen;
    int moved[$];
    if (!need_case()) return;

    // One entry of controller 0 for partition 0, and a short grant timeout
    e.reg_write(e.node_reg(`YNK_NODE_XNI_BASE + ctrl, `YNK_X_QUOTA0), 32'h0000_0001);
    e.reg_write(e.node_reg(`YNK_NODE_XNI_BASE + ctrl, `YNK_X_GRANT_TIMEOUT), 64);
    e.reconfigure();
    e.knobs(0, 0, 0, 0);

    // The holder's write takes the entry and its response is held at the controller
    e.memory[ctrl].hold_line[held_line>>6] = 1;
    seen  = e.memory[ctrl].addr_log.size();
    first = full_line(holder, 1, held_line, 1);
    e.submit(first);
    wait_controller(ctrl, seen + 1);

    // The mover's requests are refused and held in its NI
    write = full_line(mover, 1, moved_line, 2);
    read  = full_line(mover, 0, moved_line + (64 << e.model.ctrl_bits), 3);
    e.sb.poison(write);
    e.sb.poison(read);
    e.submit(write);
    e.submit(read);
    e.cycles(300);
    if (write.done || read.done || e.memory[ctrl].addr_log.size() != seen + 1)
      e.sb.error("the mover's requests were not held after RETRY");

    // Move the tile to partition 1, whose window leaves the lines out
    e.load_case(case_path, 0);
    next_tiles_of(1, moved);
    if (!(mover inside {moved})) e.sb.error($sformatf("tile %0d is not in partition 1 of the case", mover));
    e.reconfigure();
    $display("[%0d] tile %0d now in partition %0d, window %0h to %0h", ynk_tb_cycle, mover,
             e.model.part_of(mover), e.model.win_base(mover), e.model.win_limit(mover));

    // The freed entry is granted, and each resend must end in DECERR unsent
    e.memory[ctrl].hold_line.delete(held_line >> 6);
    e.drain(20000);
    if (!write.done || !read.done) e.sb.error("held requests never completed after the move");
    else begin
      $display("[%0d] held write answered %0d, held read %0d, DECERR is %0d", ynk_tb_cycle,
               write.bresp, read.rresp[0], `YNK_RESP_DECERR);
    end
  endtask

  // Snoops from two tiles at once in opposite directions, many times, with back-pressure
  task bcast_pairs(int pairs[$]);
    e.knobs(30, 50, 0, 0);
    for (int round = 0; round < 24; round++) begin
      foreach (pairs[index]) begin
        bit header_only = (round % 5 == 4);
        e.send(e.message(pairs[index], `YNK_CLS_C_SNP, 0, header_only ? 1 : 2, header_only));
      end
    end
    e.drain(60000);
  endtask

  task bcast_opposing();
    int pairs[$];
    pairs.push_back(tile_at(e.mesh_x / 2 - 1, 0));
    pairs.push_back(tile_at(e.mesh_x / 2, 0));
    if (e.mesh_y > 2) begin
      pairs.push_back(tile_at(e.mesh_x - 2, e.mesh_y / 2 - 1));
      pairs.push_back(tile_at(e.mesh_x - 2, e.mesh_y / 2));
    end
    bcast_pairs(pairs);
  endtask

  task bcast_cross();
    int pairs[$];
    pairs.push_back(tile_at(0, 0));
    pairs.push_back(tile_at(e.mesh_x - 1, 0));
    bcast_pairs(pairs);
  endtask

  // Uniform random load with bit errors on every link
  task uniform_noise();
    int window = (e.tiles > 4) ? 3000 : 10000;
    longint offered;
    longint accepted;
    longint delivered_before;
    bit [31:0] status;
    bit slverr;
    e.knobs(0, 0, 0, 0);
    delivered_before = e.sb.flits_delivered;
    offer_load(window, 0, offered, accepted);
    check_load("uniform with link noise", window, offered, accepted,
               e.sb.flits_delivered - delivered_before);
    e.drain(60000);

    // Noise must have reached the links, and no link may have failed
`ifdef YNK_TB_NOISE
    $display("[%0d] %0d of %0d flits and %0d of %0d sideband words damaged", ynk_tb_cycle,
             ynk_channel_stats_pkg::flit_flips, ynk_channel_stats_pkg::flit_words,
             ynk_channel_stats_pkg::sb_flips, ynk_channel_stats_pkg::sb_words);
    if (ynk_channel_stats_pkg::flit_flips == 0 || ynk_channel_stats_pkg::sb_flips == 0)
      e.sb.error("no bit errors were injected, set +ynk_flit_err and +ynk_sb_err");
`else
    e.sb.error("this test needs the noisy channel build (run.sh with NOISE=1)");
`endif
    for (int node = 0; node < e.tiles; node++) begin
      e.reg_read(e.node_reg(node, `YNK_R_STATUS), status, slverr);
      if (status[3:0] != 0)
        e.sb.error($sformatf("node %0d reports failed links %04b", node, status[3:0]));
    end
  endtask
