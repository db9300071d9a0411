// Repartition and far-tile memory tests

  // Reconfiguration sequences seen on the APB port, in order
  longint seq_command[$];
  longint seq_resume[$];
  int seq_spent[$];
  bit seq_done[$];
  bit seq_aborted[$];
  bit seq_settled[$];
  bit [63:0] seq_old_members[int];
  bit [63:0] seq_new_members[int];
  int seq_traffic[int];

  // Snoops followed from acceptance to completion
  bit watching;
  snoop_record tracked[$];
  bit tracked_serial[int];
  snoop_record finished[$];
  longint finished_at[$];
  int judged_old;
  int judged_new;
  int judged_same;

  // Messages addressed across the boundary that a commit moves
  axis_msg cross_msgs[$];
  bit cross_forward[$];
  bit cross_moved[$];
  int cross_outcome[$];
  longint cross_when[$];
  bit cross_sending;
  bit cross_feeding;
  bit cross_running;

  // Tests whose sequences the watcher follows
  function bit watched_test(string name);
    return name inside {"reconf_load", "reconf_abort", "reconf_snoop", "reconf_exclude",
                        "reconf_bcast", "reconf_snoop_cross"};
  endfunction

  task run_verif(string name);
    case (name)
      "reconf_snoop_cross": reconf_snoop_cross();
      "mem_far": mem_far();
      default: e.sb.error($sformatf("no test named %s", name));
    endcase
  endtask

  task watch_start(string name);
    if (!watched_test(name)) return;
    $display("[%0d] following every reconfiguration sequence and snoop of %s", ynk_tb_cycle, name);
    watching = 1;
    fork
      watch_loop();
    join_none
  endtask

  task watch_finish();
    if (!watching) return;
    watching = 0;
    judge_finished();
    settle_sequences();
    $display("[%0d] watcher: %0d sequences, snoops judged %0d on the old membership, %0d on the new, %0d with both alike",
             ynk_tb_cycle, seq_command.size(), judged_old, judged_new, judged_same);
  endtask

  // Messages a tile has taken from its NI or handed to it
  function int traffic_of(int tile);
    int count = 0;
    for (int cls = 0; cls < 3; cls++) count += e.stream_rx[tile][cls].received + e.stream_tx[tile][cls].sent;
    return count;
  endfunction

  function bit sequence_open();
    return seq_command.size() != 0 && !seq_done[$];
  endfunction

  task watch_loop();
    while (watching) begin
      @(posedge e.ctl.clk);
      if (!e.ctl.rst_n) begin
        watch_reset();
        continue;
      end
      sniff_apb();
      follow_snoops();
      if (!sequence_open()) judge_finished();
    end
  endtask

  // Settle what the last phase left, since a whole-block reset ends it
  function void watch_reset();
    if (seq_command.size() == 0 && tracked.size() == 0) return;
    judge_finished();
    settle_sequences();
    seq_command.delete();
    seq_resume.delete();
    seq_spent.delete();
    seq_done.delete();
    seq_aborted.delete();
    seq_settled.delete();
    seq_old_members.delete();
    seq_new_members.delete();
    seq_traffic.delete();
    tracked.delete();
    tracked_serial.delete();
  endfunction

  // Take the command, its outcome and RECONF_CYCLES from the accesses that complete
  function void sniff_apb();
    virtual ynk_apb_if bus = e.apb.vif;
    int index;
    if (!(bus.psel && bus.penable && bus.pready)) return;
    if (bus.pwrite && bus.paddr == `YNK_G_RECONF_CMD && bus.pwdata[0]) begin
      settle_sequences();
      index = seq_command.size();
      seq_command.push_back(ynk_tb_cycle);
      seq_resume.push_back(-1);
      seq_spent.push_back(-1);
      seq_done.push_back(0);
      seq_aborted.push_back(0);
      seq_settled.push_back(0);
      for (int tile = 0; tile < e.tiles; tile++) begin
        seq_old_members[index*64+tile] = e.model.members_of(tile);
        seq_new_members[index*64+tile] = next_members(tile);
      end
      return;
    end
    if (bus.pwrite || seq_command.size() == 0) return;
    index = seq_command.size() - 1;
    if (bus.paddr == `YNK_G_STATUS && !seq_done[index] && !bus.prdata[1]) begin
      seq_done[index] = 1;
      seq_resume[index] = ynk_tb_cycle;
      seq_aborted[index] = bus.prdata[2];
      for (int tile = 0; tile < e.tiles; tile++) seq_traffic[index*64+tile] = traffic_of(tile);
    end else if (bus.paddr == `YNK_G_RECONF_CYCLES && seq_done[index] && seq_spent[index] < 0) begin
      seq_spent[index] = int'(bus.prdata);
      if (!seq_aborted[index] && seq_spent[index] > 2000)
        e.sb.error($sformatf("sequence commanded at cycle %0d committed after %0d cycles by RECONF_CYCLES, limit 2000",
                             seq_command[index], seq_spent[index]));
    end
  endfunction

  // Cycle from which the stops of a sequence are released
  function longint released_at(int index);
    return seq_spent[index] >= 0 ? seq_command[index] + seq_spent[index] : seq_resume[index];
  endfunction

  // Note new snoops, and the ones whose completion arrived
  function void follow_snoops();
    bit present[int];
    foreach (e.sb.expect_done[tile]) begin
      foreach (e.sb.expect_done[tile][index]) begin
        snoop_record record = e.sb.expect_done[tile][index];
        present[record.msg.serial] = 1;
        if (!tracked_serial.exists(record.msg.serial)) begin
          tracked_serial[record.msg.serial] = 1;
          tracked.push_back(record);
        end
      end
    end
    for (int index = tracked.size() - 1; index >= 0; index--) begin
      if (present.exists(tracked[index].msg.serial)) continue;
      tracked_serial.delete(tracked[index].msg.serial);
      finished.push_back(tracked[index]);
      finished_at.push_back(ynk_tb_cycle);
      tracked.delete(index);
    end
  endfunction

  function bit reached_exactly(snoop_record record, int members[$]);
    if (record.got.num() != members.size()) return 0;
    foreach (members[index]) if (!record.got.exists(members[index])) return 0;
    return 1;
  endfunction

  function void judge_finished();
    foreach (finished[index]) judge_snoop(finished[index], finished_at[index]);
    finished.delete();
    finished_at.delete();
  endfunction

  // A completed snoop was counted against the membership it was replicated to, and that
  // membership was the one active when it was injected
  function void judge_snoop(snoop_record record, longint done_at);
    longint first = -1;
    bit is_old;
    bit is_new;
    bit injected_after_commit = 0;
    string late = "";
    if (record.expect_timeout) return;

    // Check every ack was handed to its NI before the completion
    foreach (record.got[tile]) begin
      if (!record.acked_at.exists(tile) || record.acked_at[tile] >= done_at)
        late = {late, $sformatf(" %0d", tile)};
    end
    if (late != "")
      e.sb.error($sformatf("snoop TID %0h of tile %0d completed at cycle %0d before the acks of tiles%s",
                           record.msg.tid, record.msg.src, done_at, late));
    if (!record.either) return;

    is_old = reached_exactly(record, record.receivers);
    is_new = reached_exactly(record, record.other_receivers);
    if (is_old && is_new) begin
      judged_same++;
      return;
    end
    foreach (record.delivered_at[tile]) begin
      if (first < 0 || record.delivered_at[tile] < first) first = record.delivered_at[tile];
    end

    // Check the commits whose sequence overlapped the snoop. The register model follows a
    // commit only after the test reads it, so a snoop accepted just after a release can still
    // name the old members as its own, and the new ones are judged without that overlap.
    foreach (seq_command[index]) begin
      if (!seq_done[index] || seq_aborted[index] || seq_command[index] > done_at) continue;
      if (is_new && first >= released_at(index)) injected_after_commit = 1;
      if (seq_resume[index] < record.msg.send_cycle) continue;
      if (is_old && done_at > released_at(index))
        e.sb.error($sformatf("snoop TID %0h of tile %0d reached the old membership and completed at cycle %0d, after the commit released at %0d",
                             record.msg.tid, record.msg.src, done_at, released_at(index)));
    end
    if (is_old) judged_old++;
    if (is_new) begin
      judged_new++;
      if (!injected_after_commit)
        e.sb.error($sformatf("snoop TID %0h of tile %0d reached the new membership from cycle %0d, before any commit released its stops",
                             record.msg.tid, record.msg.src, first));
    end
  endfunction

  // Every tile whose membership a commit changed sends or receives after it
  function void settle_sequences();
    foreach (seq_command[index]) begin
      if (!seq_done[index] || seq_settled[index]) continue;
      seq_settled[index] = 1;
      if (seq_aborted[index]) continue;
      for (int tile = 0; tile < e.tiles; tile++) begin
        bit [63:0] after = seq_new_members[index*64+tile];
        if (seq_old_members[index*64+tile] == after || !after[tile] || e.sb.lossy[tile]) continue;
        if (traffic_of(tile) == seq_traffic[index*64+tile])
          e.sb.error($sformatf("tile %0d changed partition at the commit of cycle %0d and neither sent nor received a message after it",
                               tile, seq_command[index]));
      end
    end
  endfunction

  // Split a comma-separated list of cases
  function void split_cases(string list, output string cases[$]);
    int start = 0;
    cases.delete();
    for (int index = 0; index <= list.len(); index++) begin
      if (index == list.len() || list[index] == ",") begin
        if (index > start) cases.push_back(list.substr(start, index - 1));
        start = index + 1;
      end
    end
  endfunction

  function int column_partner(int tile, bit [63:0] allowed);
    for (int step = 1; step < e.mesh_y; step++) begin
      int other = tile_at(e.model.tile_x(tile), (e.model.tile_y(tile) + step) % e.mesh_y);
      if (allowed[other] && draw(2)) return other;
    end
    for (int step = 0; step < e.tiles; step++) begin
      int other = (tile + 1 + draw(e.tiles)) % e.tiles;
      if (allowed[other] && other != tile) return other;
    end
    return -1;
  endfunction

  function bit [63:0] forward_partners(int tile);
    bit [63:0] now = e.model.members_of(tile);
    bit [63:0] members = now & ~next_members(tile) & e.model.tile_mask();
    members[tile] = 0;
    return now[tile] ? members : '0;
  endfunction

  function bit [63:0] reverse_partners(int tile);
    bit [63:0] next = next_members(tile);
    bit [63:0] members = next & ~e.model.members_of(tile) & e.model.tile_mask();
    members[tile] = 0;
    return next[tile] ? members : '0;
  endfunction

  function int pick_from(bit [63:0] members);
    int count = $countones(members);
    int pick;
    if (count == 0) return -1;
    pick = draw(count);
    for (int tile = 0; tile < 64; tile++) begin
      if (!members[tile]) continue;
      if (pick == 0) return tile;
      pick--;
    end
    return -1;
  endfunction

  // Snoops at saturation from every tile, unicast that shares the tree links, and requests
  // across the boundary that the commit moves
  task cross_feed(int unicast_period, int cross_period);
    int cycle = 0;
    while (cross_feeding) begin
      for (int tile = 0; tile < e.tiles; tile++) begin
        bit [63:0] both = next_members(tile) & e.model.members_of(tile);
        if (!both[tile]) continue;
        if (e.stream_tx[tile][`YNK_CLS_C_SNP].queue.size() < 4) begin
          int beats = 1 + draw(2);
          e.send(e.message(tile, `YNK_CLS_C_SNP, 0, beats, beats == 1 && draw(2)));
        end
        if ((cycle + 3 * tile) % unicast_period == 0) begin
          int partner = column_partner(tile, both);
          int cls = draw(2) ? `YNK_CLS_C_REQ : `YNK_CLS_C_RSP;
          if (partner >= 0 && e.stream_tx[tile][cls].queue.size() < 4)
            e.send(e.message(tile, cls, partner, 1 + draw(2)));
        end
        if (cross_sending && (cycle + 5 * tile) % cross_period == 0) begin
          bit forward = draw(2);
          int partner = pick_from(forward ? forward_partners(tile) : reverse_partners(tile));
          if (partner < 0) begin
            forward = !forward;
            partner = pick_from(forward ? forward_partners(tile) : reverse_partners(tile));
          end
          if (partner >= 0 && e.stream_tx[tile][`YNK_CLS_C_REQ].queue.size() < 6) begin
            axis_msg msg = e.message(tile, `YNK_CLS_C_REQ, partner, 1 + draw(2));
            cross_msgs.push_back(msg);
            cross_forward.push_back(forward);
            cross_moved.push_back(0);
            cross_outcome.push_back(0);
            cross_when.push_back(-1);
            e.send(msg);
          end
        end
      end
      e.cycles(1);
      cycle++;
    end
  endtask

  function bit in_lost(axis_msg msg);
    foreach (e.sb.maybe_lost[index]) if (e.sb.maybe_lost[index] == msg) return 1;
    return 0;
  endfunction

  function bit in_reject(axis_msg msg);
    if (!e.sb.expect_reject.exists(msg.src)) return 0;
    foreach (e.sb.expect_reject[msg.src][index]) if (e.sb.expect_reject[msg.src][index] == msg) return 1;
    return 0;
  endfunction

  function void drop_lost(axis_msg msg);
    foreach (e.sb.maybe_lost[index]) begin
      if (e.sb.maybe_lost[index] == msg) begin
        e.sb.maybe_lost.delete(index);
        return;
      end
    end
  endfunction

  // Edit a copy of a queue in the scoreboard, because Verilator reads a queue element of an
  // associative array reached through a handle as a constant
  function void drop_reject(axis_msg msg);
    axis_msg list[$];
    if (!e.sb.expect_reject.exists(msg.src)) return;
    list = e.sb.expect_reject[msg.src];
    foreach (list[index]) begin
      if (list[index] == msg) begin
        list.delete(index);
        e.sb.expect_reject[msg.src] = list;
        return;
      end
    end
  endfunction

  function void add_reject(axis_msg msg);
    axis_msg list[$];
    if (e.sb.expect_reject.exists(msg.src)) list = e.sb.expect_reject[msg.src];
    list.push_back(msg);
    e.sb.expect_reject[msg.src] = list;
  endfunction

  function void drop_unicast(axis_msg msg);
    int key = e.sb.pair_key(msg.src, msg.tdest, msg.cls);
    axis_msg list[$];
    if (!e.sb.expect_unicast.exists(key)) return;
    list = e.sb.expect_unicast[key];
    foreach (list[index]) begin
      if (list[index] == msg) begin
        list.delete(index);
        e.sb.expect_unicast[key] = list;
        return;
      end
    end
  endfunction

  // A request across the boundary may be delivered or rejected, depending on which side of
  // the commit it is injected. Once accepted it waits in both expectations, and the one the
  // scoreboard takes tells the outcome.
  task cross_mover();
    while (cross_running) begin
      foreach (cross_msgs[index]) begin
        axis_msg msg = cross_msgs[index];
        bit lost;
        bit reject;
        if (msg.send_cycle == 0 || cross_outcome[index] != 0) continue;
        if (!cross_moved[index]) begin
          drop_unicast(msg);
          drop_reject(msg);
          e.sb.maybe_lost.push_back(msg);
          add_reject(msg);
          cross_moved[index] = 1;
          continue;
        end
        lost = in_lost(msg);
        reject = in_reject(msg);
        if (lost && reject) continue;
        cross_outcome[index] = !lost ? 1 : 2;
        cross_when[index] = ynk_tb_cycle;
        if (lost) drop_lost(msg);
        if (reject) drop_reject(msg);
      end
      e.cycles(1);
    end
  endtask

  // Judge the requests of one round against its command and the release of its stops
  function void judge_cross(longint command, longint released);
    int delivered = 0;
    int rejected = 0;
    int open = 0;
    foreach (cross_msgs[index]) begin
      axis_msg msg = cross_msgs[index];
      if (cross_outcome[index] == 0) begin
        open++;
        if (open <= 5)
          e.sb.error($sformatf("request across the boundary neither delivered nor rejected: %s",
                               msg.show()));
        drop_lost(msg);
        drop_reject(msg);
        continue;
      end
      if (cross_outcome[index] == 2) begin
        rejected++;
        continue;
      end
      delivered++;
      if (cross_forward[index] && cross_when[index] > released)
        e.sb.error($sformatf("tile %0d got a request from tile %0d at cycle %0d, after the commit that split them released at %0d",
                             msg.tdest, msg.src, cross_when[index], released));
      if (!cross_forward[index] && cross_when[index] < command)
        e.sb.error($sformatf("tile %0d got a request from tile %0d at cycle %0d, before the command of cycle %0d joined them",
                             msg.tdest, msg.src, cross_when[index], command));
    end
    $display("[%0d] %0d requests across the boundary: %0d delivered, %0d rejected, %0d open",
             ynk_tb_cycle, cross_msgs.size(), delivered, rejected, open);
    cross_msgs.delete();
    cross_forward.delete();
    cross_moved.delete();
    cross_outcome.delete();
    cross_when.delete();
  endfunction

  // Pop the log, where a repartition under load may only leave rejected requests and
  // grant reclaims
  task check_round_log(string what);
    log_entry_t entries[$];
    int rejects = 0;
    stop_log_reader(what, entries);
    foreach (entries[index]) begin
      int code = entries[index].data[27:24];
      if (code == `YNK_EVT_MSG_REJECT) rejects++;
      else if (code != `YNK_EVT_GRANT_RECLAIM)
        e.sb.error($sformatf("%s logged %s", what, show_entry(entries[index])));
    end
    $display("[%0d] %s: log held %0d records, %0d of them rejected requests", ynk_tb_cycle, what,
             entries.size(), rejects);
  endtask

  // Repartitions back and forth between the two cases, each commanded while every tile keeps
  // its snoop slots full, unicast shares the spanning-tree links and requests cross the boundary
  task reconf_snoop_cross();
    string cases[$];
    int rounds = 6;
    int warmup = -1;
    int unicast_period = 6;
    int cross_period = 16;
    if (!need_case()) return;
    split_cases(case_path, cases);
    if (cases.size() != 2) begin
      e.sb.error($sformatf("reconf_snoop_cross needs two cases, split then whole, got %s", case_path));
      return;
    end
    void'($value$plusargs("cross_rounds=%d", rounds));
    void'($value$plusargs("cross_warmup=%d", warmup));
    reseed(21);
    e.knobs(0, 0, 0, 4);

    for (int round = 0; round < rounds; round++) begin
      bit aborted;
      int spent;
      longint waited;
      longint command;
      int moved = 0;
      string what = $sformatf("round %0d", round);

      // Load the next partitioning into the shadow copies
      start_log_reader();
      e.load_case(cases[round%2], 0);
      allow_either();
      for (int tile = 0; tile < e.tiles; tile++)
        if (next_members(tile) != e.model.members_of(tile)) moved++;
      $display("[%0d] %s: %0d tiles change their member mask at the commit", ynk_tb_cycle, what,
               moved);

      // Fill every snoop slot and queue more behind
      for (int tile = 0; tile < e.tiles; tile++) begin
        for (int count = 0; count < 12; count++)
          e.send(e.message(tile, `YNK_CLS_C_SNP, 0, 1 + count % 2));
      end
      cross_running = 1;
      cross_feeding = 1;
      cross_sending = 1;
      fork
        cross_feed(unicast_period, cross_period);
        cross_mover();
      join_none
      e.cycles(warmup >= 0 ? warmup : 20 + draw(400));

      // Command the repartition with snoops in flight
      $display("[%0d] %s: %0d messages accepted, commanding the repartition", ynk_tb_cycle, what,
               e.sb.msgs_sent);
      reconf_run(aborted, spent, waited);
      cross_sending = 0;
      command = seq_command.size() ? seq_command[$] : ynk_tb_cycle - waited;
      if (aborted) begin
        e.sb.error($sformatf("%s: the repartition with snoops in flight aborted", what));
        check_abort_logged();
      end
      if (spent > 2000)
        e.sb.error($sformatf("%s: commit took %0d cycles by RECONF_CYCLES, limit 2000", what, spent));

      // Go on in the new partitions, then let everything complete
      e.cycles(300);
      cross_feeding = 0;
      e.drain(40000);
      cross_running = 0;
      e.cycles(1);
      judge_cross(command, command + spent);
      e.sb.use_other = 0;
      check_round_log(what);
      $display("[%0d] %s drained, %0d messages checked so far", ynk_tb_cycle, what,
               e.sb.msgs_checked);
    end

    // Snoops and requests after the last commit reach exactly the new members
    $display("[%0d] snoops and requests in the final partitions", ynk_tb_cycle);
    for (int tile = 0; tile < e.tiles; tile++) begin
      bit [63:0] members = e.model.members_of(tile);
      int partner;
      if (!members[tile]) continue;
      members[tile] = 0;
      partner = pick_from(members);
      e.send(e.message(tile, `YNK_CLS_C_SNP, 0, 1));
      if (partner >= 0) e.send(e.message(tile, `YNK_CLS_C_REQ, partner, 2));
    end
    e.drain(20000);
  endtask

  // Lowest AXI ID that no burst of the tile holds, so the response order of one ID does not
  // add to the wait
  function int free_id(int tile);
    bit used[int];
    foreach (e.master[tile].live[index]) used[int'(e.master[tile].live[index].id)] = 1;
    foreach (e.master[tile].pending[index]) used[int'(e.master[tile].pending[index].id)] = 1;
    for (int id = 0; id < (1 << `YNK_AXI_ID_WIDTH); id++) if (!used.exists(id)) return id;
    return 0;
  endfunction

  // Far tiles keep line requests outstanding at a controller that the near tiles saturate,
  // mostly with reads, whose data fills the controller's response port. Refusals, GRANTs and
  // read data then share that port, and the resends of far tiles queue behind the near
  // tiles' requests. Every request must end with OKAY well within the entry timeout.
  task mem_far();
    int hot = 0;
    int window = (e.tiles > 4) ? 20000 : 8000;
    int far_hops = 0;
    int near_tiles[$];
    int far_tiles[$];
    bit is_far[64];
    void'($value$plusargs("far_window=%d", window));
    reseed(31);

    // Split the tiles by their distance to the controller
    for (int tile = 0; tile < e.tiles; tile++)
      if (e.model.hops(tile, hot) > far_hops) far_hops = e.model.hops(tile, hot);
    if (e.tiles > 4) far_hops--;
    for (int tile = 0; tile < e.tiles; tile++) begin
      is_far[tile] = e.model.hops(tile, hot) >= far_hops;
      if (is_far[tile]) far_tiles.push_back(tile);
      else near_tiles.push_back(tile);
    end
    $display("[%0d] controller %0d: near tiles %p, far tiles %p (%0d hops or more)", ynk_tb_cycle,
             hot, near_tiles, far_tiles, far_hops);

    // The controller takes 20 to 60 cycles per request, so its entries stay full
    e.knobs(0, 0, 20, 60);
    far_phase("reset quotas", hot, window, is_far, near_tiles, far_tiles);

    // Cut partition 0 to 16 entries, so that the controller refuses without a break
    e.reg_write(e.node_reg(`YNK_NODE_XNI_BASE + hot, `YNK_X_QUOTA0), 16);
    e.reconfigure();
    far_phase("quota of 16", hot, window, is_far, near_tiles, far_tiles);
  endtask

  task far_phase(string what, int hot, int window, bit is_far[64], int near_tiles[$],
                 int far_tiles[$]);
    int near_live = 32;
    int far_live = 16;
    int entry_timeout = 16 * 16'h0400;
    int line_index[64];
    longint near_longest = 0;
    longint far_longest = 0;
    longint longest;
    int near_slowest = -1;
    int far_slowest = -1;
    int far_done = 0;
    int near_done = 0;
    int done_before = e.sb.bursts_checked;
    int completed_before[64];
    longint start = ynk_tb_cycle;
    log_entry_t entries[$];
    int reclaims = 0;
    int timeouts = 0;
    start_log_reader();
    $display("[%0d] %s: near tiles keep %0d requests open, far tiles %0d, for %0d cycles",
             ynk_tb_cycle, what, near_live, far_live, window);
    for (int tile = 0; tile < e.tiles; tile++) begin
      e.master[tile].wait_longest = 0;
      completed_before[tile] = e.master[tile].completed;
      line_index[tile] = draw(1024);
    end

    for (int cycle = 0; cycle < window; cycle++) begin
      for (int tile = 0; tile < e.tiles; tile++) begin
        int limit = is_far[tile] ? far_live : near_live;
        if (e.master[tile].pending.size() < 2 && e.master[tile].live.size() < limit) begin
          bit write = is_far[tile] ? draw(2) : (draw(4) == 0);
          e.submit(e.burst(tile, write, line_at(tile, hot, line_index[tile] % 1024), 1, 5,
                           `YNK_BURST_INCR, free_id(tile)));
          line_index[tile]++;
        end
      end
      if (cycle % 4096 == 4095)
        $display("[%0d] %s: %0d of %0d cycles offered, %0d bursts checked", ynk_tb_cycle, what,
                 cycle + 1, window, e.sb.bursts_checked - done_before);
      e.cycles(1);
    end
    e.drain(80000);
    $display("[%0d] %s: %0d bursts checked in %0d cycles", ynk_tb_cycle, what,
             e.sb.bursts_checked - done_before, ynk_tb_cycle - start);

    // Report the longest wait of each group, from address handshake to response
    foreach (near_tiles[index]) begin
      int tile = near_tiles[index];
      near_done += e.master[tile].completed - completed_before[tile];
      if (e.master[tile].wait_longest > near_longest) begin
        near_longest = e.master[tile].wait_longest;
        near_slowest = tile;
      end
    end
    foreach (far_tiles[index]) begin
      int tile = far_tiles[index];
      far_done += e.master[tile].completed - completed_before[tile];
      if (e.master[tile].wait_longest > far_longest) begin
        far_longest = e.master[tile].wait_longest;
        far_slowest = tile;
      end
    end
    longest = far_longest > near_longest ? far_longest : near_longest;
    $display("[%0d] %s: near tiles completed %0d bursts, longest wait %0d cycles at tile %0d",
             ynk_tb_cycle, what, near_done, near_longest, near_slowest);
    $display("[%0d] %s: far tiles completed %0d bursts, longest wait %0d cycles at tile %0d",
             ynk_tb_cycle, what, far_done, far_longest, far_slowest);
    $display("[%0d] %s: longest wait from address to response %0d cycles, limit %0d (half the entry timeout of %0d)",
             ynk_tb_cycle, what, longest, entry_timeout / 2, entry_timeout);
    if (longest > entry_timeout / 2)
      e.sb.error($sformatf("%s: a request waited %0d cycles for its response, over half the entry timeout",
                           what, longest));
    if (far_done == 0) e.sb.error($sformatf("%s: no far tile completed a burst", what));

    // A network without faults logs nothing but grant reclaims
    stop_log_reader(what, entries);
    foreach (entries[index]) begin
      int code = entries[index].data[27:24];
      if (code == `YNK_EVT_GRANT_RECLAIM) reclaims++;
      else begin
        if (code == `YNK_EVT_TNI_TIMEOUT) timeouts++;
        e.sb.error($sformatf("%s: fault-free run logged %s", what, show_entry(entries[index])));
      end
    end
    $display("[%0d] %s: log held %0d grant reclaims (a resend later than GRANT_TIMEOUT) and %0d entry timeouts",
             ynk_tb_cycle, what, reclaims, timeouts);
  endtask
