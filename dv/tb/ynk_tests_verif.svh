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
                        "reconf_bcast", "reconf_snoop_cross", "reset_during_repartition"};
  endfunction

  task run_verif(string name);
    case (name)
      "reconf_snoop_cross": reconf_snoop_cross();
      "mem_far": mem_far();
      "mrsp_behind_mreq": mrsp_behind_mreq();
      "reset_during_repartition": reset_during_repartition();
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
    start_ack_trace();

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
      trace_open_snoops(what);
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
    trace_open_snoops("final");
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

  // Controller latency in mem_far, and the cost per request that the interface chapter
  // gives a controller that refuses
  localparam int FAR_LATENCY_MIN = 20;
  localparam int FAR_LATENCY_MAX = 60;
  localparam int REFUSED_COST = 9;
  localparam int FAR_OPEN_MOST = 32;

  // Requests that every tile keeps open in mem_far. By Little's law the mean wait is the open
  // requests times the cycles per request served. The controller serves a request at least
  // every max(9, B / Q) cycles, where Q is the quota and B the mean time that an entry is held
  // (a GRANT round trip, the latency and two data beats), so the open requests are set to
  // bring that wait to half the entry timeout.
  function int far_open(int hot, string what, output real cost, output real expected);
    int quota = int'(e.model.active[`YNK_NODE_XNI_BASE + hot][`YNK_X_QUOTA0][6:0]);
    int timeout = e.model.entry_timeout_cycles(0);
    real round_trip = 0.0;
    real busy;
    int total;
    int open;
    if (quota == 0 || quota > `YNK_XNI_ENTRIES) quota = `YNK_XNI_ENTRIES;
    for (int tile = 0; tile < e.tiles; tile++)
      round_trip += 2.0 * (3 * e.model.hops(tile, hot) + 8) / e.tiles;
    busy = round_trip + (FAR_LATENCY_MIN + FAR_LATENCY_MAX) / 2.0 + 2.0;
    cost = busy / quota;
    if (cost < REFUSED_COST) cost = REFUSED_COST;
    total = int'($floor(timeout / 2.0 / cost));
    open = total / e.tiles;
    if (open > FAR_OPEN_MOST) open = FAR_OPEN_MOST;
    expected = open * e.tiles * cost;
    $display("[%0d] %s: quota %0d, entry held %.1f cycles (round trip %.1f), %.2f cycles per request, %0d requests open at most",
             ynk_tb_cycle, what, quota, busy, round_trip, cost, total);
    $display("[%0d] %s: %0d requests open per tile, expected mean wait %.0f cycles, half the entry timeout %0d",
             ynk_tb_cycle, what, open, expected, timeout / 2);
    return open;
  endfunction

  // Far tiles keep line requests outstanding at a controller that the near tiles load mostly
  // with reads, whose data fills the controller's response port. Refusals, GRANTs and read
  // data then share that port, and the resends of far tiles queue behind the near tiles'
  // requests. Every request must end with OKAY within the wait that Little's law gives.
  task mem_far();
    int hot = 0;
    int window = (e.tiles > 4) ? 20000 : 8000;
    int far_hops = 0;
    int near_tiles[$];
    int far_tiles[$];
    int nearest_tiles[$];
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
      if (e.model.hops(tile, hot) <= 1) nearest_tiles.push_back(tile);
    end
    $display("[%0d] controller %0d: near tiles %p, far tiles %p (%0d hops or more), nearest %p",
             ynk_tb_cycle, hot, near_tiles, far_tiles, far_hops, nearest_tiles);

    // Keep the controller's entries full with 20 to 60 cycles per request
    e.knobs(0, 0, FAR_LATENCY_MIN, FAR_LATENCY_MAX);
    far_phase("reset quotas", hot, window, is_far, near_tiles, far_tiles, nearest_tiles);

    // Cut partition 0 to 16 entries, so that the controller refuses without a break
    e.reg_write(e.node_reg(`YNK_NODE_XNI_BASE + hot, `YNK_X_QUOTA0), 16);
    e.reconfigure();
    far_phase("quota of 16", hot, window, is_far, near_tiles, far_tiles, nearest_tiles);
  endtask

  // Bursts that a group of tiles completed in the window, per tile
  function real per_tile(int tiles[$], int completed_before[64], int completed_after[64]);
    int done = 0;
    foreach (tiles[index]) done += completed_after[tiles[index]] - completed_before[tiles[index]];
    return tiles.size() ? real'(done) / tiles.size() : 0.0;
  endfunction

  task far_phase(string what, int hot, int window, bit is_far[64], int near_tiles[$],
                 int far_tiles[$], int nearest_tiles[$]);
    int entry_timeout = e.model.entry_timeout_cycles(0);
    int open;
    real cost;
    real expected;
    int line_index[64];
    longint near_longest = 0;
    longint far_longest = 0;
    int near_slowest = -1;
    int far_slowest = -1;
    longint wait_sum = 0;
    int wait_count = 0;
    real mean_wait;
    real near_share;
    real far_share;
    real nearest_share;
    int done_before = e.sb.bursts_checked;
    int completed_before[64];
    int completed_window[64];
    longint start = ynk_tb_cycle;
    log_entry_t entries[$];
    int reclaims = 0;
    int timeouts = 0;
    open = far_open(hot, what, cost, expected);
    start_log_reader();
    $display("[%0d] %s: every tile keeps %0d requests open for %0d cycles", ynk_tb_cycle, what,
             open, window);
    for (int tile = 0; tile < e.tiles; tile++) begin
      e.master[tile].wait_longest = 0;
      e.master[tile].wait_total = 0;
      completed_before[tile] = e.master[tile].completed;
      line_index[tile] = draw(1024);
    end

    // Offer the load, three reads in four from near tiles and half writes from far tiles
    for (int cycle = 0; cycle < window; cycle++) begin
      for (int tile = 0; tile < e.tiles; tile++) begin
        if (e.master[tile].pending.size() < 2 && e.master[tile].live.size() < open) begin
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
    for (int tile = 0; tile < e.tiles; tile++) completed_window[tile] = e.master[tile].completed;
    e.drain(80000);
    $display("[%0d] %s: %0d bursts checked in %0d cycles", ynk_tb_cycle, what,
             e.sb.bursts_checked - done_before, ynk_tb_cycle - start);

    // Report the longest wait of each group and the mean wait, from address to response
    for (int tile = 0; tile < e.tiles; tile++) begin
      wait_sum += e.master[tile].wait_total;
      wait_count += e.master[tile].completed - completed_before[tile];
      if (is_far[tile] && e.master[tile].wait_longest > far_longest) begin
        far_longest = e.master[tile].wait_longest;
        far_slowest = tile;
      end
      if (!is_far[tile] && e.master[tile].wait_longest > near_longest) begin
        near_longest = e.master[tile].wait_longest;
        near_slowest = tile;
      end
    end
    mean_wait = wait_count ? real'(wait_sum) / wait_count : 0.0;
    $display("[%0d] %s: longest wait %0d cycles at near tile %0d and %0d at far tile %0d",
             ynk_tb_cycle, what, near_longest, near_slowest, far_longest, far_slowest);
    $display("[%0d] %s: mean wait %.0f cycles over %0d bursts, expected %.0f, limit %0d (half the entry timeout of %0d)",
             ynk_tb_cycle, what, mean_wait, wait_count, expected, entry_timeout / 2,
             entry_timeout);
    if (mean_wait > entry_timeout / 2)
      e.sb.error($sformatf("%s: mean wait %.0f cycles, over half the entry timeout", what,
                           mean_wait));

    // Compare the far tiles' share of the controller with the nearest tiles'
    near_share = per_tile(near_tiles, completed_before, completed_window);
    far_share = per_tile(far_tiles, completed_before, completed_window);
    nearest_share = per_tile(nearest_tiles, completed_before, completed_window);
    $display("[%0d] %s: bursts completed in the window per tile: nearest %.1f, near %.1f, far %.1f, far to nearest %.2f, limit 0.50",
             ynk_tb_cycle, what, nearest_share, near_share, far_share,
             nearest_share > 0.0 ? far_share / nearest_share : 0.0);
    if (far_share == 0.0) e.sb.error($sformatf("%s: no far tile completed a burst", what));
    else if (far_share < 0.5 * nearest_share)
      e.sb.error($sformatf("%s: far tiles completed %.1f bursts each against %.1f of the nearest",
                           what, far_share, nearest_share));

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

  // Router that an XY route takes after a given one, or -1 when the route does not pass it
  function int xy_next(int src, int dst, int router);
    int path[$];
    xy_path(src, dst, path);
    for (int index = 0; index + 1 < path.size(); index++) if (path[index] == router) return path[index+1];
    return -1;
  endfunction

  // Ports of a router: four mesh ports and L, and M where a controller sits
  function int router_ports(int router);
    for (int ctrl = 0; ctrl < e.ctrls; ctrl++) if (ctrl_tile(ctrl) == router) return 6;
    return 5;
  endfunction

  // Longest time a response head may take from the M input of its controller's router to the
  // L output of its tile, when it ranks with every other request at each output. The route
  // costs 2 cycles at its first router and 3 per hop. At each output round robin lets one
  // packet of 3 flits from every other input go first, and the packets that already own the
  // other 4 VCs of that output send at most 2 more flits each. At each later input the pick
  // serves the other 4 VCs once.
  function int rsp_limit(int src, int dst);
    int path[$];
    int limit;
    xy_path(src, dst, path);
    limit = 2 + 3 * (path.size() - 1) + 4 * (path.size() - 1);
    foreach (path[index]) limit += 3 * (router_ports(path[index]) - 1) + 2 * 4;
    return limit;
  endfunction

  // Line requests that wait long at a hot controller share a router output with the responses
  // of another controller. An M_REQ head of grade 1 or more ranks above every M_RSP head, so a
  // response can wait there for as long as old requests keep the output busy. Every response of
  // the other controller must reach its tile within the round-robin limit of its route.
  task mrsp_behind_mreq();
    int hot = e.ctrls / 2;
    int source = (hot + 1 < e.ctrls) ? hot + 1 : hot - 1;
    int window = (e.tiles > 4) ? 20000 : 8000;
    int source_router = ctrl_tile(source);
    int hot_router = ctrl_tile(hot);
    int shared_next = xy_next(source_router, hot_router, source_router);
    bit is_sender[64];
    bit is_receiver[64];
    int senders[$];
    int receivers[$];
    int loaders[$];
    axi_burst read;
    void'($value$plusargs("rsp_window=%d", window));
    reseed(51);

    // Split the tiles by the routes that cross the shared output
    for (int tile = 0; tile < e.tiles; tile++) begin
      is_sender[tile] = tile != hot_router && xy_next(tile, hot_router, source_router) == shared_next;
      is_receiver[tile] = !is_sender[tile] && xy_next(source_router, tile, source_router) == shared_next;
      if (is_sender[tile]) senders.push_back(tile);
      else if (is_receiver[tile]) receivers.push_back(tile);
      else loaders.push_back(tile);
    end
    $display("[%0d] controller %0d at router %0d answers tiles %p through the output toward router %0d",
             ynk_tb_cycle, source, source_router, receivers, shared_next);
    $display("[%0d] tiles %p send line requests to controller %0d through that output, tiles %p load it from elsewhere",
             ynk_tb_cycle, senders, hot, loaders);
    if (senders.size() == 0 || receivers.size() == 0) begin
      e.sb.error("no tile sends through the shared output, or none is answered through it");
      return;
    end

    // Take one response to every receiver on the empty network, which must cost exactly the
    // 2 cycles of the first router and 3 per hop
    e.knobs(0, 0, 0, 0);
    ynk_fault_pkg::rsp_clear();
    ynk_fault_pkg::rsp_watch = 1;
    foreach (receivers[index]) begin
      int path[$];
      int key;
      int tile = receivers[index];
      xy_path(source_router, tile, path);
      key = ynk_fault_pkg::rsp_key(e.model.tile_x(source_router), e.model.tile_y(source_router),
                                   e.model.tile_x(tile), e.model.tile_y(tile));
      read = e.burst(tile, 0, line_at(tile, source, 900 + index), 1, 5, `YNK_BURST_INCR, 1);
      e.submit(read);
      e.drain(2000);
      if (!ynk_fault_pkg::rsp_latency.exists(key) || ynk_fault_pkg::rsp_latency[key].size() != 1)
        e.sb.error($sformatf("the response to tile %0d was not seen between the M and L ports", tile));
      else if (ynk_fault_pkg::rsp_latency[key][0] != 2 + 3 * (path.size() - 1))
        e.sb.error($sformatf("zero-load response to tile %0d took %0d cycles over %0d hops, expected %0d",
                             tile, ynk_fault_pkg::rsp_latency[key][0], path.size() - 1,
                             2 + 3 * (path.size() - 1)));
      else
        $display("[%0d] zero-load response to tile %0d: %0d cycles over %0d hops", ynk_tb_cycle,
                 tile, ynk_fault_pkg::rsp_latency[key][0], path.size() - 1);
    end
    ynk_fault_pkg::rsp_clear();

    // Keep the hot controller's entries full, and answer the reads of the receivers at once
    e.knobs(0, 0, 20, 60);
    e.memory[source].latency_min = 0;
    e.memory[source].latency_max = 4;
    rsp_phase("reset quotas", hot, source, window, senders, receivers, loaders, 32, 16);

    // Let only the tiles through the shared output send, with every tile NI entry in use and a
    // quick controller, so that their requests reach the hot port through that output alone
    e.knobs(0, 0, 0, 4);
    rsp_phase("shared output alone", hot, source, window, senders, receivers, loaders,
              `YNK_TNI_ENTRIES, 0);

    // Cut partition 0 to 4 entries, so that nearly every request is refused once and comes back
    // with the top grade of a resend. The other tiles stay quiet, which keeps the waits for a
    // GRANT well inside the entry timeout.
    e.reg_write(e.node_reg(`YNK_NODE_XNI_BASE + hot, `YNK_X_QUOTA0), 4);
    e.reconfigure();
    rsp_phase("quota of 4", hot, source, window, senders, receivers, loaders, 16, 0);
  endtask

  // One load of mrsp_behind_mreq, judged on its own
  task rsp_phase(string what, int hot, int source, int window, int senders[$], int receivers[$],
                 int loaders[$], int sender_live, int loader_live);
    int source_router = ctrl_tile(source);
    int line_index[64];
    int turn = 0;
    int reads = 0;
    axi_burst read = null;
    int done_before = e.sb.bursts_checked;
    int count = 0;
    int over = 0;
    longint total = 0;
    longint longest = 0;
    int longest_tile = -1;
    ynk_fault_pkg::rsp_clear();
    ynk_fault_pkg::rsp_watch = 1;
    start_log_reader();
    $display("[%0d] %s: load for %0d cycles, one read open at controller %0d at a time",
             ynk_tb_cycle, what, window, source);
    for (int tile = 0; tile < e.tiles; tile++) begin
      e.master[tile].wait_longest = 0;
      line_index[tile] = draw(1024);
    end
    for (int cycle = 0; cycle < window; cycle++) begin
      foreach (senders[index]) begin
        int tile = senders[index];
        if (e.master[tile].pending.size() < 2 && e.master[tile].live.size() < sender_live) begin
          e.submit(e.burst(tile, draw(2), line_at(tile, hot, line_index[tile] % 1024), 1, 5,
                           `YNK_BURST_INCR, free_id(tile)));
          line_index[tile]++;
        end
      end
      foreach (loaders[index]) begin
        int tile = loaders[index];
        if (e.master[tile].pending.size() < 2 && e.master[tile].live.size() < loader_live) begin
          e.submit(e.burst(tile, draw(2), line_at(tile, hot, line_index[tile] % 1024), 1, 5,
                           `YNK_BURST_INCR, free_id(tile)));
          line_index[tile]++;
        end
      end
      if (read == null || read.done) begin
        int tile = receivers[turn % receivers.size()];
        turn++;
        read = e.burst(tile, 0, line_at(tile, source, 1024 + reads % 512), 1, 5,
                       `YNK_BURST_INCR, free_id(tile));
        reads++;
        e.submit(read);
      end
      if (cycle % 4096 == 4095)
        $display("[%0d] %s: %0d of %0d cycles offered, %0d bursts checked, %0d reads of the receivers sent",
                 ynk_tb_cycle, what, cycle + 1, window, e.sb.bursts_checked - done_before, reads);
      e.cycles(1);
    end
    e.drain(80000);
    ynk_fault_pkg::rsp_watch = 0;
    $display("[%0d] %s: %0d bursts checked", ynk_tb_cycle, what, e.sb.bursts_checked - done_before);
    report_waits();

    // Judge every response of the source controller against the limit of its route
    foreach (receivers[index]) begin
      int tile = receivers[index];
      int limit = rsp_limit(source_router, tile);
      int key = ynk_fault_pkg::rsp_key(e.model.tile_x(source_router),
                                       e.model.tile_y(source_router), e.model.tile_x(tile),
                                       e.model.tile_y(tile));
      longint tile_longest = 0;
      int tile_over = 0;
      if (!ynk_fault_pkg::rsp_latency.exists(key)) continue;
      foreach (ynk_fault_pkg::rsp_latency[key][sample]) begin
        longint latency = ynk_fault_pkg::rsp_latency[key][sample];
        count++;
        total += latency;
        if (latency > tile_longest) tile_longest = latency;
        if (latency > limit) begin
          tile_over++;
          if (over + tile_over <= 5)
            e.sb.error($sformatf("%s: response to tile %0d left the mesh at cycle %0d after %0d cycles, limit %0d",
                                 what, tile, ynk_fault_pkg::rsp_ejected_at[key][sample], latency,
                                 limit));
        end
      end
      over += tile_over;
      if (tile_longest > longest) begin
        longest = tile_longest;
        longest_tile = tile;
      end
      $display("[%0d] %s: tile %0d: %0d responses, longest %0d cycles, limit %0d, %0d over it",
               ynk_tb_cycle, what, tile, ynk_fault_pkg::rsp_latency[key].size(), tile_longest,
               limit, tile_over);
    end
    if (count != 0)
      $display("[%0d] %s: %0d responses of controller %0d timed, mean %0.1f cycles, longest %0d at tile %0d, %0d over the limit",
               ynk_tb_cycle, what, count, source, real'(total) / count, longest, longest_tile,
               over);
    if (count < reads)
      e.sb.error($sformatf("%s: %0d responses timed between the M and L ports for %0d reads", what,
                           count, reads));
    if (ynk_fault_pkg::rsp_unmatched != 0)
      e.sb.error($sformatf("%s: %0d response heads left the mesh without an injection seen", what,
                           ynk_fault_pkg::rsp_unmatched));
    if (over != 0)
      e.sb.error($sformatf("%s: %0d of %0d responses waited past the limit of their route", what,
                           over, count));
    check_clean_log();
  endtask

  // Partition IDs that a configuration gives a tile, active now or in the shadow copies
  function int shadow_part(int tile);
    bit [31:0] value = e.model.shadow[tile][`YNK_R_PART];
    return int'(value[`YNK_PART_ID]);
  endfunction

  // Coherence messages between tiles that share a partition in both configurations, and line
  // requests into each tile's new region
  task feed_both(ref bit running, input int period, input int line_period);
    int line_index[64];
    int cycle = 0;
    while (running) begin
      for (int tile = 0; tile < e.tiles; tile++) begin
        bit [63:0] members = next_members(tile) & e.model.members_of(tile);
        if (!members[tile]) continue;
        if ((cycle + 3 * tile) % period == 0) begin
          int partner = draw(e.tiles);
          for (int step = 0; step < e.tiles && (!members[partner] || partner == tile); step++)
            partner = (partner + 1) % e.tiles;
          if (partner != tile && e.stream_tx[tile][`YNK_CLS_C_REQ].queue.size() < 4 &&
              e.stream_tx[tile][`YNK_CLS_C_RSP].queue.size() < 4)
            e.send(random_message(tile, partner));
        end
        if ((cycle + 5 * tile) % line_period == 0 && e.master[tile].live.size() < 8)
          e.submit(line_burst(tile, next_region(tile), 600 + line_index[tile]++));
      end
      e.cycles(1);
      cycle++;
    end
  endtask

  // Pull the reset of a tile that the repartition moves, while the sequence drains the network
  // with traffic in flight to and from that tile. No flit may reach a tile of another
  // partition, nothing but the reset tile's own traffic may be lost or duplicated, and
  // traffic must go on in the new partitions afterwards.
  task reset_during_repartition();
    int moved[$];
    int stay[$];
    int hot_spot;
    int victim;
    int delay;
    int length = 12;
    int old_part[64];
    int new_part[64];
    bit running = 1;
    bit aborted;
    int spent;
    longint waited;
    longint command = -1;
    longint reset_fell = -1;
    longint reset_rose = -1;
    longint released;
    int taken_before = 0;
    int taken_after = 0;
    int escapes = 0;
    int commands;
    axi_burst write;
    axi_burst read;
    if (!need_case()) return;
    e.load_case(case_path, 0);
    if (!moving_tiles(moved, stay, hot_spot)) return;
    reseed(41);
    victim = moved[draw(moved.size())];
    delay = 8 + draw(24);
    void'($value$plusargs("reset_delay=%d", delay));
    for (int tile = 0; tile < e.tiles; tile++) begin
      old_part[tile] = e.model.part_of(tile);
      new_part[tile] = shadow_part(tile);
    end
    $display("[%0d] tile %0d moves from partition %0d to %0d, its reset falls %0d cycles after the command",
             ynk_tb_cycle, victim, old_part[victim], new_part[victim], delay);

    // Load every tile, the moving one included, and watch every domain head at the L ports
    e.knobs(10, 10, 0, 8);
    ynk_fault_pkg::eject_cycle.delete();
    ynk_fault_pkg::eject_node.delete();
    ynk_fault_pkg::eject_part.delete();
    ynk_fault_pkg::eject_source.delete();
    ynk_fault_pkg::eject_watch = 1;
    fork
      feed_both(running, 4, 40);
    join_none
    for (int count = 0; count < 6; count++) begin
      int partner = moved[count % moved.size()];
      bit [63:0] members = next_members(victim) & e.model.members_of(victim);
      for (int step = 0; step < e.tiles && (!members[partner] || partner == victim); step++)
        partner = (partner + 1) % e.tiles;
      if (partner != victim) begin
        e.send(e.message(partner, `YNK_CLS_C_REQ, victim, 2));
        e.send(e.message(victim, `YNK_CLS_C_RSP, partner, 2));
      end
    end
    e.cycles(200);

    // Command the repartition, and reset the moving tile while the sequence runs
    commands = seq_command.size();
    fork
      begin
        while (seq_command.size() == commands) e.cycles(1);
        command = seq_command[$];
        e.cycles(delay);
        @(negedge e.ctl.clk);
        e.ctl.tile_rst_n[victim] = 1'b0;
        reset_fell = ynk_tb_cycle;
        cut_tile(victim);
        e.cycles(length);
        @(negedge e.ctl.clk);
        e.ctl.tile_rst_n[victim] = 1'b1;
        reset_rose = ynk_tb_cycle;
        e.sb.lossy[victim] = 0;
        $display("[%0d] tile %0d reset from cycle %0d to %0d", ynk_tb_cycle, victim, reset_fell,
                 reset_rose);
      end
    join_none
    $display("[%0d] %0d messages accepted, commanding the repartition", ynk_tb_cycle,
             e.sb.msgs_sent);
    reconf_run(aborted, spent, waited);
    while (reset_rose < 0) e.cycles(1);
    released = command + spent;
    if (aborted) begin
      e.sb.error("the repartition with a tile reset in it aborted");
      check_abort_logged();
    end
    if (reset_fell > released)
      e.sb.error($sformatf("the reset fell at cycle %0d, after the commit released at %0d",
                           reset_fell, released));

    // Go on in the new partitions, then let everything complete
    e.cycles(300);
    running = 0;
    e.drain(40000);
    ynk_fault_pkg::eject_watch = 0;

    // Judge every domain head by the partition map of its side of the commit
    foreach (ynk_fault_pkg::eject_cycle[index]) begin
      int node = ynk_fault_pkg::eject_node[index];
      int tile = tile_at(node % 8, node / 8);
      int source = tile_at(ynk_fault_pkg::eject_source[index] % 8,
                           ynk_fault_pkg::eject_source[index] / 8);
      int part = ynk_fault_pkg::eject_part[index];
      bit late = ynk_fault_pkg::eject_cycle[index] >= released;
      int tile_part = late ? new_part[tile] : old_part[tile];
      int source_part = late ? new_part[source] : old_part[source];
      if (late) taken_after++;
      else taken_before++;
      if (part == tile_part && part == source_part) continue;
      escapes++;
      if (escapes <= 5)
        e.sb.error($sformatf("tile %0d (partition %0d) took a head of partition %0d from tile %0d (partition %0d) at cycle %0d, %s the commit",
                             tile, tile_part, part, source, source_part,
                             ynk_fault_pkg::eject_cycle[index], late ? "after" : "before"));
    end
    $display("[%0d] %0d domain heads taken before the commit and %0d after it, %0d outside their partition",
             ynk_tb_cycle, taken_before, taken_after, escapes);
    if (taken_before == 0 || taken_after == 0)
      e.sb.error("no domain head was taken on one side of the commit, so the partition check did not run");

    // Traffic goes on: messages between all members, a line written and read by the reset tile
    // and a snoop from every member, each counted against the new partitions
    $display("[%0d] traffic in the new partitions, tile %0d included", ynk_tb_cycle, victim);
    for (int tile = 0; tile < e.tiles; tile++) begin
      bit [63:0] members = e.model.members_of(tile);
      if (!members[tile]) continue;
      for (int partner = 0; partner < e.tiles; partner++) begin
        if (partner != tile && members[partner])
          e.send(e.message(tile, `YNK_CLS_C_REQ, partner, 1 + draw(2)));
      end
      e.send(e.message(tile, `YNK_CLS_C_SNP, 0, 1));
    end
    write = e.burst(victim, 1, e.region(victim) + 16'h8000, 1, 5, `YNK_BURST_INCR, 3);
    read = e.burst(victim, 0, e.region(victim) + 16'h8000, 1, 5, `YNK_BURST_INCR, 3);
    e.submit(write);
    e.submit(read);
    e.drain(20000);
    if (!write.done || !read.done)
      e.sb.error($sformatf("tile %0d did not complete a line write and read after its reset", victim));
  endtask
