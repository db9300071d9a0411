// Snoop load and fault tests

  // Hops of the tree path between two tiles, by the active spanning-tree bits
  function int tree_hops(int from, int to);
    int distance[64];
    int pending[$];
    foreach (distance[tile]) distance[tile] = -1;
    distance[from] = 0;
    pending.push_back(from);
    while (pending.size() != 0) begin
      int tile = pending.pop_front();
      bit [31:0] part = e.model.active[tile][`YNK_R_PART];
      bit [3:0] tree = part[`YNK_PART_TREE];
      for (int dir = 0; dir < 4; dir++) begin
        int next = step_tile(tile, dir);
        if (next < 0 || !tree[dir] || distance[next] >= 0) continue;
        distance[next] = distance[tile] + 1;
        pending.push_back(next);
      end
    end
    return distance[to];
  endfunction

  // Port of a router toward another tile on the spanning tree, or -1 at the tile itself
  function int tree_port(int router, int tile);
    bit [31:0] part = e.model.active[router][`YNK_R_PART];
    bit [3:0] tree = part[`YNK_PART_TREE];
    int here = tree_hops(router, tile);
    if (here <= 0) return -1;
    for (int dir = 0; dir < 4; dir++) begin
      int next = step_tile(router, dir);
      if (next >= 0 && tree[dir] && tree_hops(next, tile) == here - 1) return dir;
    end
    return -1;
  endfunction

  function int manhattan(int from, int to);
    int dx = e.model.tile_x(from) - e.model.tile_x(to);
    int dy = e.model.tile_y(from) - e.model.tile_y(to);
    return (dx < 0 ? -dx : dx) + (dy < 0 ? -dy : dy);
  endfunction

  // Node ID {y, x} that the probes use
  function int node_id(int tile);
    return e.model.tile_y(tile) * 8 + e.model.tile_x(tile);
  endfunction

  // Testbench cycle of a probe cycle
  function longint probe_to_tb(longint at);
    return at + ynk_tb_cycle - ynk_fault_pkg::cycle;
  endfunction

  // Ack tracing
  // ------------------------------------------------------------------------------------------

  // Follow every ack, so that a late snoop can show where its missing acks wait
  function void start_ack_trace();
    e.sb.trace_acks = 1;
    ynk_fault_pkg::ack_watch = 1;
  endfunction

  // Show where the acks of the snoops still open wait
  function void trace_open_snoops(string what);
    int shown = 0;
    foreach (e.sb.expect_done[tile]) begin
      foreach (e.sb.expect_done[tile][index]) begin
        if (shown++ < 8) e.sb.trace_missing(e.sb.expect_done[tile][index], what);
      end
    end
    if (shown > 8) $display("[%0d]   %0d more snoops open", ynk_tb_cycle, shown - 8);
  endfunction

  // Snoops at saturation
  // ------------------------------------------------------------------------------------------

  // Longest zero-load time of a snoop out on the tree and its ack back by XY. Each way is
  // 3 cycles a hop and 8 for the two NIs, and 2 more carry the data flits of a
  // three-flit snoop.
  function int snoop_round_trip();
    int longest = 0;
    for (int source = 0; source < e.tiles; source++) begin
      bit [63:0] members = e.model.members_of(source);
      for (int member = 0; member < e.tiles; member++) begin
        int hops;
        if (member == source || !members[member]) continue;
        hops = tree_hops(source, member) + manhattan(member, source);
        if (hops > longest) longest = hops;
      end
    end
    return 3 * longest + 16 + 2;
  endfunction

  // Every tile offers snoops at saturation, and every snoop must complete before its timeout.
  // A tile's own snoop needs every tree port of its router while the snoops passing through
  // take turns on those ports, and every member acks every snoop on C_RSP. Meshes up to 4x4
  // use a 1,024-cycle timeout, larger ones keep the reset value of 4,096 cycles.
  task snoop_fair();
    int window = 8000;
    int timeout = (e.tiles > 16) ? 0 : 64;
    int ready_gap = 0;
    int ack_backlog[64];
    longint ack_stalled[64];
    int worst_backlog = 0;
    int worst_tile = 0;
    longint total_stalled = 0;
    longint start = ynk_tb_cycle;
    longint window_end;
    int members = 0;
    int bound;
    int round_trip = 0;
    snoop_record accepted[64][int];
    longint completions[64][$];
    int completed[64];
    longint longest = -1;
    snoop_record slowest;
    longint slowest_start;
    int flagged = 0;
    int over = 0;
    longint over_first = -1;
    int fewest;
    int most;
    int total = 0;
    real mean;
    void'($value$plusargs("fair_window=%d", window));
    void'($value$plusargs("fair_timeout=%d", timeout));
    void'($value$plusargs("fair_ready_gap=%d", ready_gap));
    reseed(13);
    e.knobs(0, ready_gap, 0, 4);
    e.sb.keep_snoops = 1;
    e.sb.done_snoops.delete();
    start_ack_trace();

    // Shorten the snoop timeout on small meshes
    if (timeout != 0) begin
      for (int node = 0; node < e.tiles; node++)
        e.reg_write(e.node_reg(node, `YNK_R_TIMEOUTS), {16'(timeout), 16'h0400});
      e.reconfigure();
    end
    for (int tile = 0; tile < e.tiles; tile++) begin
      int count = $countones(e.model.members_of(tile));
      if (count > members) members = count;
    end

    // Bound the completion as the router chapter estimates it. Each of the other members'
    // 8 snoops of three flits crosses a tree leaf's link at 3 flits in 5 cycles, 40 cycles
    // per member, then come the zero-load path out on the tree and back by XY, 32 cycles
    // for the tile's ack and 45 flits queued ahead of the ack on its way back.
    round_trip = snoop_round_trip();
    bound = (members - 1) * 40 + round_trip + 32 + 45;
    $display("[%0d] every tile offers snoops for %0d cycles, snoop timeout %0d cycles, bound %0d cycles for %0d members",
             ynk_tb_cycle, window, e.model.snoop_timeout_cycles(0), bound, members);

    // Keep every snoop stream full, and watch the ack queue of every tile
    for (int cycle = 0; cycle < window; cycle++) begin
      for (int tile = 0; tile < e.tiles; tile++) begin
        axis_master acks = e.stream_tx[tile][`YNK_CLS_C_RSP];
        if (e.stream_tx[tile][`YNK_CLS_C_SNP].queue.size() < 4)
          e.send(e.message(tile, `YNK_CLS_C_SNP, 0, 1 + draw(2)));
        if (acks.queue.size() > ack_backlog[tile]) ack_backlog[tile] = acks.queue.size();
        if (acks.vif.tvalid && !acks.vif.tready) ack_stalled[tile]++;
      end
      if (cycle % 2000 == 1999)
        $display("[%0d] %0d of %0d cycles offered, %0d messages checked", ynk_tb_cycle, cycle + 1,
                 window, e.sb.msgs_checked);
      e.cycles(1);
    end
    window_end = ynk_tb_cycle;
    e.drain(20000);
    trace_open_snoops("open");
    e.sb.keep_snoops = 0;
    $display("[%0d] %0d messages checked in %0d cycles", ynk_tb_cycle, e.sb.msgs_checked,
             ynk_tb_cycle - start);

    // Report the tiles whose NIs took acks most slowly
    for (int tile = 0; tile < e.tiles; tile++) begin
      if (ack_backlog[tile] >= worst_backlog) begin
        worst_backlog = ack_backlog[tile];
        worst_tile = tile;
      end
      total_stalled += ack_stalled[tile];
    end
    $display("[%0d] acks waiting at one tile peaked at %0d (tile %0d, its NI refused acks in %0d of %0d cycles), NIs refused acks in %0d tile-cycles in all",
             ynk_tb_cycle, worst_backlog, worst_tile, ack_stalled[worst_tile], window, total_stalled);
    for (int tile = 0; tile < e.tiles; tile++)
      $display("[%0d]   tile %0d: up to %0d acks waiting, refused in %0d cycles", ynk_tb_cycle, tile,
               ack_backlog[tile], ack_stalled[tile]);

    // Sort the completions by tile, in acceptance order and in completion order
    foreach (e.sb.done_snoops[index]) begin
      snoop_record record = e.sb.done_snoops[index];
      int tile = record.msg.src;
      accepted[tile][record.msg.serial] = record;
      completions[tile].push_back(record.done_at);
      if (record.done_at <= window_end) completed[tile]++;
      if (record.timed_out) flagged++;
    end

    // Time each snoop from its acceptance, or from the completion that freed its slot. The
    // ninth snoop of a tile can take a slot only at the first completion of that tile.
    for (int tile = 0; tile < e.tiles; tile++) begin
      int order = 0;
      snoop_record in_order[int] = accepted[tile];
      foreach (in_order[serial]) begin
        snoop_record record = in_order[serial];
        longint begin_at = record.msg.send_cycle;
        if (order >= `YNK_SNOOP_SLOTS && completions[tile][order-`YNK_SNOOP_SLOTS] > begin_at)
          begin_at = completions[tile][order-`YNK_SNOOP_SLOTS];
        if (record.done_at - begin_at > bound) begin
          over++;
          if (over_first < 0 || begin_at < over_first) over_first = begin_at;
        end
        if (record.done_at - begin_at > longest) begin
          longest = record.done_at - begin_at;
          slowest = record;
          slowest_start = begin_at;
        end
        order++;
      end
    end

    // Check the timeout flags and the longest completion
    $display("[%0d] %0d snoops completed, %0d of them with the timeout flag", ynk_tb_cycle,
             e.sb.done_snoops.size(), flagged);
    if (flagged != 0)
      e.sb.error($sformatf("%0d snoops completed with the timeout flag", flagged));
    if (slowest != null) begin
      $display("[%0d] longest snoop completion %0d cycles (bound %0d = %0d members less one x 40 + %0d + 77), TID %0h of tile %0d, timed from cycle %0d",
               ynk_tb_cycle, longest, bound, members, round_trip, slowest.msg.tid, slowest.msg.src,
               slowest_start);
      if (longest > bound)
        e.sb.error($sformatf("longest snoop completion %0d cycles, bound %0d, %0d snoops above the bound, the first timed from cycle %0d",
                             longest, bound, over, over_first));
    end

    // Compare the tiles' shares of the window
    fewest = 0;
    most = 0;
    for (int tile = 0; tile < e.tiles; tile++) begin
      total += completed[tile];
      if (completed[tile] < completed[fewest]) fewest = tile;
      if (completed[tile] > completed[most]) most = tile;
    end
    mean = real'(total) / e.tiles;
    for (int row = e.mesh_y - 1; row >= 0; row--) begin
      string line = "";
      for (int column = 0; column < e.mesh_x; column++)
        line = {line, $sformatf(" %5d", completed[tile_at(column, row)])};
      $display("[%0d]   row %0d completed:%s", ynk_tb_cycle, row, line);
    end
    $display("[%0d] snoops completed in the window per tile: min %0d (tile %0d), mean %.1f, max %0d (tile %0d)",
             ynk_tb_cycle, completed[fewest], fewest, mean, completed[most], most);
    if (completed[fewest] < mean / 2)
      e.sb.error($sformatf("tile %0d completed %0d snoops, below half the mean of %.1f", fewest,
                           completed[fewest], mean));
    e.sb.done_snoops.delete();
  endtask

  // Link failure under split snoops
  // ------------------------------------------------------------------------------------------

  // Snoops that had left a router on some ports of their set and not yet on others at a
  // given probe cycle
  function int split_at(int router, longint at, output int example_source, output int example_tag);
    longint first[int];
    bit [31:0] part = e.model.active[router][`YNK_R_PART];
    bit [3:0] tree = part[`YNK_PART_TREE];
    int count = 0;
    example_source = -1;
    example_tag = -1;

    // Gather the snoops with a copy out of the router before the cycle
    foreach (ynk_fault_pkg::snoop_out[key]) begin
      int ident = key % (64 * 4096);
      if (key / (64 * 4096) / 8 != node_id(router) || ynk_fault_pkg::snoop_out[key] >= at) continue;
      first[ident] = 1;
    end

    // Count those with a port of their set still to go
    foreach (first[ident]) begin
      int source = tile_at((ident / 4096) % 8, ident / 4096 / 8);
      int tag = ident % 4096;
      int input_port = tree_port(router, source);
      bit waiting = 0;
      for (int port = 0; port < 5; port++) begin
        int port_key = ynk_fault_pkg::snoop_key(node_id(router), port, ident / 4096, tag);
        if (port < 4 && (!tree[port] || port == input_port)) continue;
        if (port == 4 && source == router) continue;
        if (!ynk_fault_pkg::snoop_out.exists(port_key) || ynk_fault_pkg::snoop_out[port_key] >= at)
          waiting = 1;
      end
      if (!waiting) continue;
      count++;
      example_source = source;
      example_tag = tag;
    end
    return count;
  endfunction

  // Keep the snoop stream of every tile full
  task snoop_stream(ref bit running);
    while (running) begin
      for (int tile = 0; tile < e.tiles; tile++)
        if (e.stream_tx[tile][`YNK_CLS_C_SNP].queue.size() < 4)
          e.send(e.message(tile, `YNK_CLS_C_SNP, 0, 1 + draw(2)));
      e.cycles(1);
    end
  endtask

  // A column link of the reset spanning tree fails while every tile keeps its snoop stream
  // full, then the configurator's bypass is committed under the same load. Snoops that were
  // open at the failure or were accepted before the commit may lose copies or acks to the
  // failed link and complete by their timeout. Every other snoop must reach every member
  // whole and complete without the flag, and no copy may arrive twice.
  task snoop_split_fault();
    int from;
    int dir = `YNK_DIR_N;
    int to;
    int live[$];
    bit running = 1;
    int irq_wait;
    longint failed_at;
    longint fail_stamp[2] = '{-1, -1};
    longint fail_probe;
    longint commit_at;
    log_entry_t entries[$];
    int codes[16];
    bit [31:0] status;
    bit slverr;
    bit [31:0] part;
    bit [3:0] tree;
    int split_from;
    int split_to;
    int source;
    int tag;
    int open_at_fail = 0;
    int done_before;
    int samples = 0;
    int split_samples = 0;
    if (!need_case()) return;
    if (e.tiles > 16) from = tile_at(3, 3);
    else if (e.tiles > 4) from = tile_at(1, 1);
    else from = tile_at(0, 0);
    to = step_tile(from, dir);
    part = e.model.active[from][`YNK_R_PART];
    tree = part[`YNK_PART_TREE];
    if (!tree[dir]) begin
      e.sb.error($sformatf("link from %0d to %0d is not on the spanning tree", from, to));
      return;
    end
    read_case(case_path);
    for (int tile = 0; tile < e.tiles; tile++) live.push_back(tile);

    // Snoop timeout of 1,024 cycles, inside the drain timeout, so the commit can wait
    // for the snoops that the failure cut
    for (int node = 0; node < e.tiles; node++)
      e.reg_write(e.node_reg(node, `YNK_R_TIMEOUTS), 32'h0040_0100);
    e.reg_write(`YNK_G_DRAIN_TIMEOUT, 1536);
    e.reconfigure();
    quiet_irq();

    // A low error threshold at both ends, so three damaged body flits fail the link
    e.reg_write(e.node_reg(from, `YNK_R_LINK_CFG), 32'h2040_4003);
    e.reg_write(e.node_reg(to, `YNK_R_LINK_CFG), 32'h2040_4003);
    e.knobs(0, 0, 0, 4);
    reseed(31);
    e.sb.acks_may_fail = 1;
    e.sb.keep_snoops = 1;
    start_ack_trace();
    e.sb.done_snoops.delete();
    $display("[%0d] every tile keeps its snoop stream full, link from %0d to %0d to fail",
             ynk_tb_cycle, from, to);
    ynk_fault_pkg::snoop_out.delete();
    ynk_fault_pkg::snoop_watch = 1;
    fork
      snoop_stream(running);
    join_none
    e.cycles(300);

    // Open the fault: what is open now, and what is accepted until the commit, may lose
    // copies or acks
    foreach (e.sb.expect_done[tile]) begin
      foreach (e.sb.expect_done[tile][index]) begin
        snoop_record record = e.sb.expect_done[tile][index];
        record.may_timeout = 1;
        open_at_fail++;
      end
    end
    e.sb.fault_open = 1;
    done_before = e.sb.done_snoops.size();
    ynk_fault_pkg::flit_corrupt[from][dir] = 1;
    failed_at = ynk_tb_cycle;
    $display("[%0d] link from %0d to %0d damaged on body flits, %0d snoops open", ynk_tb_cycle,
             from, to, open_at_fail);
    wait_irq(4000, irq_wait);
    if (irq_wait < 0) e.sb.error("no interrupt within 4000 cycles of the link damage");
    else $display("[%0d] interrupt %0d cycles after the damage began, %0d body flits damaged",
                  ynk_tb_cycle, irq_wait, ynk_fault_pkg::corrupted[from][dir]);
    e.cycles(200);
    ynk_fault_pkg::flit_corrupt[from][dir] = 0;
    ynk_fault_pkg::snoop_watch = 0;

    // Both ends log the failure on the facing ports, and STATUS shows it
    pop_log(entries);
    foreach (entries[index]) begin
      codes[entries[index].data[27:24]]++;
      if (entries[index].data[27:24] != `YNK_EVT_LINK_FAIL) continue;
      $display("  log: %s", show_entry(entries[index]));
      if (entries[index].info[30:24] == from && fail_stamp[0] < 0) fail_stamp[0] = entries[index].info[23:0];
      if (entries[index].info[30:24] == to && fail_stamp[1] < 0) fail_stamp[1] = entries[index].info[23:0];
    end
    $display("[%0d] log: %0d records, %0d LINK_FAIL, %0d CONN_DROP, %0d TRUNCATED, %0d MSG_REJECT, %0d STALE_ACK",
             ynk_tb_cycle, entries.size(), codes[`YNK_EVT_LINK_FAIL], codes[`YNK_EVT_CONN_DROP],
             codes[`YNK_EVT_TRUNCATED], codes[`YNK_EVT_MSG_REJECT], codes[`YNK_EVT_STALE_ACK]);
    if (count_entries(entries, `YNK_EVT_LINK_FAIL, from, dir) == 0)
      e.sb.error($sformatf("node %0d logged no LINK_FAIL on port %0d", from, dir));
    if (count_entries(entries, `YNK_EVT_LINK_FAIL, to, opposite(dir)) == 0)
      e.sb.error($sformatf("node %0d logged no LINK_FAIL on port %0d", to, opposite(dir)));
    e.reg_read(e.node_reg(from, `YNK_R_STATUS), status, slverr);
    if (!status[dir]) e.sb.error($sformatf("STATUS of node %0d does not show port %0d failed", from, dir));
    e.reg_read(e.node_reg(to, `YNK_R_STATUS), status, slverr);
    if (!status[opposite(dir)])
      e.sb.error($sformatf("STATUS of node %0d does not show port %0d failed", to, opposite(dir)));

    // Count the snoops that were split across groups at either end when the link failed
    if (fail_stamp[0] >= 0 || fail_stamp[1] >= 0) begin
      longint stamp = (fail_stamp[0] >= 0 && (fail_stamp[1] < 0 || fail_stamp[0] < fail_stamp[1])) ?
          fail_stamp[0] : fail_stamp[1];
      fail_probe = stamp + e.release_cycle - ynk_tb_cycle + ynk_fault_pkg::cycle;
      split_from = split_at(from, fail_probe, source, tag);
      if (source >= 0)
        $display("[%0d] router %0d had sent part of snoop tag %0h of tile %0d", ynk_tb_cycle, from,
                 tag, source);
      split_to = split_at(to, fail_probe, source, tag);
      if (source >= 0)
        $display("[%0d] router %0d had sent part of snoop tag %0h of tile %0d", ynk_tb_cycle, to, tag,
                 source);
      $display("[%0d] link failed at cycle %0d, %0d cycles after the damage, with %0d snoops split at router %0d and %0d at router %0d",
               ynk_tb_cycle, stamp + e.release_cycle, stamp + e.release_cycle - failed_at,
               split_from, from, split_to, to);

      // Sample how often a split was under way in the cycles before the failure
      for (longint at = fail_probe - 200; at < fail_probe; at += 10) begin
        samples++;
        if (split_at(from, at, source, tag) + split_at(to, at, source, tag) != 0) split_samples++;
      end
      $display("[%0d] a snoop was split at either end in %0d of %0d cycles sampled in the 200 before the failure",
               ynk_tb_cycle, split_samples, samples);
      if (split_from + split_to == 0)
        e.sb.error("the link failed with no snoop split across groups at either end");
    end

    // Commit the bypass under the same load
    e.load_case(case_path);
    commit_at = ynk_tb_cycle;
    e.sb.fault_open = 0;
    $display("[%0d] damage to interrupt %0d cycles, damage to commit %0d cycles", ynk_tb_cycle,
             irq_wait, commit_at - failed_at);
    e.cycles(400);
    running = 0;
    e.drain(20000);
    trace_open_snoops("open");
    e.sb.acks_may_fail = 0;
    e.sb.keep_snoops = 0;

    // Snoops accepted after the commit complete whole and without the flag
    begin
      int after = 0;
      int flagged = 0;
      foreach (e.sb.done_snoops[index]) begin
        if (index < done_before) continue;
        if (e.sb.done_snoops[index].msg.send_cycle > commit_at) after++;
        if (e.sb.done_snoops[index].timed_out) flagged++;
      end
      $display("[%0d] %0d snoops completed from the damage on, %0d with the timeout flag, %0d accepted after the commit",
               ynk_tb_cycle, e.sb.done_snoops.size() - done_before, flagged, after);
      $display("[%0d] %0d copies arrived cut, %0d after their snoop timed out, %0d acks rejected for want of a route",
               ynk_tb_cycle, e.sb.cut_copies, e.sb.late_copies, e.sb.rejected_acks);
      if (after == 0) e.sb.error("no snoop was accepted after the bypass commit");
    end
    e.sb.done_snoops.delete();
    e.sb.fragile_acks.delete();
    e.sb.lapsed.delete();

    // Every tile reaches every other and every controller around the link
    after_bypass(live);
  endtask
