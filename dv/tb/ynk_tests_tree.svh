// Tree routing tests

  // Case files of a test, comma separated in +case
  function void tree_cases(output string paths[$]);
    int start = 0;
    paths.delete();
    for (int index = 0; index <= case_path.len(); index++) begin
      if (index == case_path.len() || case_path[index] == ",") begin
        if (index > start) paths.push_back(case_path.substr(start, index - 1));
        start = index + 1;
      end
    end
  endfunction

  function bit tree_need_cases(int count, output string paths[$]);
    tree_cases(paths);
    if (paths.size() < count)
      e.sb.error($sformatf("this test needs %0d cases in +case, checked by the configuration checker",
                           count));
    return paths.size() >= count;
  endfunction

  function bit [63:0] tree_next_members(int tile);
    return {e.model.shadow[tile][`YNK_R_MEMBER_HI], e.model.shadow[tile][`YNK_R_MEMBER_LO]} &
        e.model.tile_mask();
  endfunction

  function int tree_routers();
    int count = 0;
    for (int tile = 0; tile < e.tiles; tile++)
      if (e.model.active[tile][`YNK_R_TREE_CTRL][`YNK_TC_MODE]) count++;
    return count;
  endfunction

  // Read the fault log and every node's event record, and fail on any routing drop
  task tree_no_drops(string when);
    bit [31:0] data;
    bit [31:0] count;
    bit slverr;
    int seen[int];
    e.reg_read(`YNK_G_LOG_COUNT, count, slverr);
    for (int entry = 0; entry < count && entry < `YNK_LOG_DEPTH; entry++) begin
      e.reg_read(`YNK_G_LOG_DATA, data, slverr);
      seen[int'(data[27:24])]++;
      e.reg_write(`YNK_G_LOG_POP, 1);
    end
    for (int node = 0; node < e.tiles; node++) begin
      e.reg_read(e.node_reg(node, `YNK_R_EVENT), data, slverr);
      if (data[0]) seen[int'(data[4:1])]++;
    end
    foreach (seen[code]) begin
      if (code inside {`YNK_EVT_PART_DROP, `YNK_EVT_CONN_DROP, `YNK_EVT_NOPORT_DROP,
                       `YNK_EVT_DEST_DROP})
        e.sb.error($sformatf("%s: %0d events of code %0d logged", when, seen[code], code));
    end
    $display("[%0d] %s: no partition, connectivity, port or destination drop logged", ynk_tb_cycle,
             when);
  endtask

  // Every ordered pair of members, both unicast classes, and a snoop from every member
  task tree_all_pairs(int beats_max);
    int sent = 0;
    for (int src = 0; src < e.tiles; src++) begin
      bit [63:0] members = e.model.members_of(src);
      if (!members[src]) continue;
      for (int dst = 0; dst < e.tiles; dst++) begin
        if (dst == src || !members[dst]) continue;
        e.send(e.message(src, `YNK_CLS_C_REQ, dst, $urandom_range(1, beats_max)));
        e.send(e.message(src, `YNK_CLS_C_RSP, dst, 1, $urandom_range(1) == 0));
        sent += 2;
      end
      e.send(e.message(src, `YNK_CLS_C_SNP, 0, 1, $urandom_range(1) == 0));
    end
    $display("[%0d] %0d unicasts queued between every pair of members", ynk_tb_cycle, sent);
  endtask

  // Unicasts between every pair and snoops in a case with tree-routed partitions
  task tree_pairs();
    string paths[$];
    if (!tree_need_cases(1, paths)) return;
    e.load_case(paths[0]);
    $display("[%0d] %0d routers use tree routing", ynk_tb_cycle, tree_routers());
    if (tree_routers() == 0) e.sb.error("the case has no tree-routed partition");
    e.knobs(4, 4, 0, 4);
    tree_all_pairs(2);
    e.drain(e.tiles > 4 ? 400000 : 20000);
    tree_no_drops("after every pair");
  endtask

  // Stream between members that share a partition before and after the next commit
  task tree_feed(int rounds, int per_round, bit [63:0] old_members[64], bit [63:0] new_members[64]);
    int pairs_src[$];
    int pairs_dst[$];
    for (int src = 0; src < e.tiles; src++) begin
      for (int dst = 0; dst < e.tiles; dst++) begin
        if (dst != src && old_members[src][dst] && new_members[src][dst] && old_members[src][src]) begin
          pairs_src.push_back(src);
          pairs_dst.push_back(dst);
        end
      end
    end
    if (pairs_src.size() == 0) begin
      e.sb.error("no pair of tiles shares a partition in both configurations");
      return;
    end
    for (int round = 0; round < rounds; round++) begin
      for (int count = 0; count < per_round; count++) begin
        int pick = $urandom_range(pairs_src.size() - 1);
        int cls = ($urandom_range(1) == 0) ? `YNK_CLS_C_REQ : `YNK_CLS_C_RSP;
        e.send(e.message(pairs_src[pick], cls, pairs_dst[pick], $urandom_range(1, 2)));
      end
      e.cycles(20);
    end
  endtask

  // Write the shadow copies of a case and commit them under coherence load
  task tree_switch_under_load(string path, int rounds);
    bit [63:0] old_members[64];
    bit [63:0] new_members[64];
    bit [31:0] spent;
    bit slverr;
    for (int tile = 0; tile < e.tiles; tile++) old_members[tile] = e.model.members_of(tile);
    e.load_case(path, 0);
    for (int tile = 0; tile < e.tiles; tile++) new_members[tile] = tree_next_members(tile);
    fork
      tree_feed(rounds, e.tiles > 4 ? 16 : 2, old_members, new_members);
      begin
        e.cycles(rounds * 10);
        e.reconfigure();
        e.reg_read(`YNK_G_RECONF_CYCLES, spent, slverr);
        if (spent > 2000)
          e.sb.error($sformatf("commit of %s took %0d cycles, limit 2000", path, spent));
        $display("[%0d] now %0d routers use tree routing", ynk_tb_cycle, tree_routers());
      end
    join
  endtask

  // LBDR partition to a tree shape and back, under load
  task tree_repart();
    string paths[$];
    if (!tree_need_cases(2, paths)) return;
    e.load_case(paths[0]);
    e.reg_write(`YNK_G_DRAIN_TIMEOUT, 4000);
    e.knobs(2, 2, 0, 4);
    tree_switch_under_load(paths[1], 60);
    if (tree_routers() == 0) e.sb.error("the second case has no tree-routed partition");
    tree_switch_under_load(paths[0], 60);
    if (tree_routers() != 0) e.sb.error("tree routing still on after the switch back");
    e.drain(e.tiles > 4 ? 200000 : 20000);
    tree_no_drops("after the switch to tree routing and back");
  endtask

  // C_REQ packets held in the NIs across a switch to tree routing and a renumbering
  task tree_renumber();
    string paths[$];
    if (!tree_need_cases(3, paths)) return;
    e.load_case(paths[0]);
    e.reg_write(`YNK_G_DRAIN_TIMEOUT, 4000);
    for (int step = 1; step < 3; step++) begin
      bit [63:0] old_members[64];
      bit [63:0] new_members[64];
      int queued = 0;
      for (int tile = 0; tile < e.tiles; tile++) old_members[tile] = e.model.members_of(tile);
      e.load_case(paths[step], 0);
      for (int tile = 0; tile < e.tiles; tile++) new_members[tile] = tree_next_members(tile);

      // Slow receivers back the C_REQ streams up into the NIs before the command
      e.knobs(0, 12, 0, 4);
      for (int src = 0; src < e.tiles; src++) begin
        for (int dst = 0; dst < e.tiles; dst++) begin
          if (dst == src || !old_members[src][src] || !old_members[src][dst] || !new_members[src][dst]) continue;
          if (e.tiles > 4 && $urandom_range(3) != 0) continue;
          for (int count = 0; count < 3; count++) begin
            e.send(e.message(src, `YNK_CLS_C_REQ, dst, 2));
            queued++;
          end
        end
      end
      $display("[%0d] %0d C_REQ messages queued before the commit of %s", ynk_tb_cycle, queued,
               paths[step]);
      e.cycles(30);
      e.reconfigure();
      e.knobs(2, 2, 0, 4);
      e.drain(e.tiles > 4 ? 200000 : 20000);
      tree_no_drops($sformatf("after the commit of %s", paths[step]));
    end
  endtask

  // A tree-routed message from and to a tile sent in the first cycles after its reset
  task tree_tile_reset();
    string paths[$];
    int victim;
    int partner = -1;
    bit [63:0] members;
    if (!tree_need_cases(1, paths)) return;
    e.load_case(paths[0]);
    victim = e.tiles - 1;
    while (victim > 0 && !e.model.active[victim][`YNK_R_TREE_CTRL][`YNK_TC_MODE]) victim--;
    members = e.model.members_of(victim);
    for (int tile = 0; tile < e.tiles; tile++) begin
      if (tile != victim && members[tile] && (partner < 0 || tile == 0)) partner = tile;
    end
    if (partner < 0 || !e.model.active[victim][`YNK_R_TREE_CTRL][`YNK_TC_MODE]) begin
      e.sb.error("the case has no tree-routed partition of two members");
      return;
    end
    $display("[%0d] resetting tile %0d, partner %0d", ynk_tb_cycle, victim, partner);
    e.knobs(0, 0, 0, 4);

    // Queue both directions while the tile is in reset, so they go in the first cycles after it
    @(negedge e.ctl.clk);
    e.ctl.tile_rst_n[victim] = 1'b0;
    cut_tile(victim);
    e.cycles(16);
    @(negedge e.ctl.clk);
    e.ctl.tile_rst_n[victim] = 1'b1;
    e.sb.lossy[victim] = 0;
    for (int count = 0; count < 4; count++) begin
      e.send(e.message(victim, `YNK_CLS_C_REQ, partner, 1 + count % 2));
      e.send(e.message(victim, `YNK_CLS_C_RSP, partner, 1));
    end
    e.send(e.message(partner, `YNK_CLS_C_REQ, victim, 2));
    e.send(e.message(victim, `YNK_CLS_C_SNP, 0, 1));
    e.drain(e.tiles > 4 ? 40000 : 8000);
    tree_no_drops("after the tile reset");
  endtask
