// Reset opening and drain tests

  // Check that a waiting read and message were taken exactly in the cycle given
  task check_taken_at(string which, axi_burst read, axis_msg msg, longint expected);
    $display("[%0d] %s: AR taken in cycle %0d, C_REQ beat in cycle %0d, expected %0d",
             ynk_tb_cycle, which, read.addr_cycle, msg.send_cycle, expected);
    if (read.addr_cycle != expected)
      e.sb.error($sformatf("%s: AR taken in cycle %0d, not %0d", which, read.addr_cycle, expected));
    if (msg.send_cycle != expected)
      e.sb.error($sformatf("%s: C_REQ beat taken in cycle %0d, not %0d", which, msg.send_cycle,
                           expected));
  endtask

  // An AXI read and a C_REQ message wait at the ports of one tile through rst_n and then
  // through its tile_rst_n, and each must be taken in the first cycle the reset table allows
  task first_access();
    int tile = e.tiles - 1;
    int partner = 0;
    axi_burst read;
    axis_msg msg;
    longint released_at;
    e.knobs(0, 0, 0, 0);

    // Whole block, taken YNK_INIT_CYCLES after the first edge with rst_n high
    $display("[%0d] rst_n with a read and a message waiting at tile %0d", ynk_tb_cycle, tile);
    @(negedge e.ctl.clk);
    e.ctl.rst_n = 1'b0;
    e.model.reset_regs();
    e.cycles(8);
    read = e.burst(tile, 0, line_at(tile, 0, 120), 1, 5, `YNK_BURST_INCR, 2);
    msg  = e.message(tile, `YNK_CLS_C_REQ, partner, 1);
    e.submit(read);
    e.send(msg);
    e.cycles(4);
    @(negedge e.ctl.clk);
    e.ctl.rst_n = 1'b1;
    released_at = ynk_tb_cycle + 1;
    e.drain(20000);
    check_taken_at("rst_n", read, msg, released_at + `YNK_INIT_CYCLES);

    // One tile, taken at the first edge after the one with tile_rst_n high
    $display("[%0d] tile_rst_n of tile %0d with a read and a message waiting", ynk_tb_cycle, tile);
    @(negedge e.ctl.clk);
    e.ctl.tile_rst_n[tile] = 1'b0;
    cut_tile(tile);
    e.cycles(8);
    read = e.burst(tile, 0, line_at(tile, 0, 121), 1, 5, `YNK_BURST_INCR, 2);
    msg  = e.message(tile, `YNK_CLS_C_REQ, partner, 1);
    e.submit(read);
    e.send(msg);
    e.cycles(4);
    @(negedge e.ctl.clk);
    e.ctl.tile_rst_n[tile] = 1'b1;
    released_at = ynk_tb_cycle + 1;
    e.sb.lossy[tile] = 0;
    e.drain(20000);

    // The NI reset register clears at edge R, so edge R + 1 is the first that can complete
    check_taken_at("tile_rst_n", read, msg, released_at + 1);
  endtask

  // Snoops and unicasts to partners that both configurations allow, from every tile
  task snoop_feed(ref bit running, input int period);
    int cycle = 0;
    while (running) begin
      for (int tile = 0; tile < e.tiles; tile++) begin
        bit [63:0] members = next_members(tile) & e.model.members_of(tile);
        if ((cycle + 5 * tile) % period == 0 && e.stream_tx[tile][`YNK_CLS_C_SNP].queue.size() < 4)
          e.send(e.message(tile, `YNK_CLS_C_SNP, 0, 1 + draw(2)));
        if ((cycle + 3 * tile) % 4 == 0 && e.stream_tx[tile][`YNK_CLS_C_REQ].queue.size() < 4) begin
          int partner = draw(e.tiles);
          for (int step = 0; step < e.tiles && (!members[partner] || partner == tile); step++)
            partner = (partner + 1) % e.tiles;
          if (partner != tile && members[partner])
            e.send(e.message(tile, `YNK_CLS_C_REQ, partner, 1 + draw(2)));
        end
      end
      e.cycles(1);
      cycle++;
    end
  endtask

  // A repartition that moves tiles out of the snooping partition while snoops wait in every
  // NI and are in flight, and while more are offered through the sequence. Every snoop must
  // complete without the timeout flag, counted against the membership it was sent with.
  task reconf_snoop();
    int moved[$];
    int stay[$];
    int hot_spot;
    bit aborted;
    int spent;
    longint waited;
    bit running = 1;
    int sent_before;
    if (!need_case()) return;
    e.load_case(case_path, 0);
    if (!moving_tiles(moved, stay, hot_spot)) return;
    reseed(7);
    allow_either();
    e.knobs(0, 0, 0, 4);
    start_ack_trace();

    // Fill the snoop slots and both ingress slots of every tile, with more queued behind
    for (int tile = 0; tile < e.tiles; tile++) begin
      for (int count = 0; count < 12; count++)
        e.send(e.message(tile, `YNK_CLS_C_SNP, 0, 1 + count % 2));
    end
    fork
      snoop_feed(running, 24);
    join_none
    e.cycles(30);
    sent_before = e.sb.msgs_sent;
    $display("[%0d] %0d messages accepted, commanding the repartition with snoops out", ynk_tb_cycle,
             sent_before);
    reconf_run(aborted, spent, waited);
    if (aborted) e.sb.error("reconfiguration with snoops out aborted");

    // Keep offering in the new partitions, then let everything complete
    e.cycles(300);
    running = 0;
    e.drain(40000);
    trace_open_snoops("open");
    e.sb.use_other = 0;
    $display("[%0d] drained, %0d messages checked", ynk_tb_cycle, e.sb.msgs_checked);

    // Snoops after the commit reach exactly the new members
    for (int tile = 0; tile < e.tiles; tile++) e.send(e.message(tile, `YNK_CLS_C_SNP, 0, 1));
    e.drain(20000);
    trace_open_snoops("open");
  endtask

  // Line reads and writes from every tile to the first east controller at saturation, with the
  // reset timeouts, then reads alone, whose one-flit requests reach the target NI back to back.
  // A network without faults must answer every one of them with OKAY, however long a request
  // waits for its GRANT.
  task mem_hot();
    int ctrl = e.ctrls / 2;
    int window = (e.tiles > 16) ? 20000 : 40000;
    int line_index[64];
    longint start = ynk_tb_cycle;
    int done_before = e.sb.bursts_checked;
    void'($value$plusargs("hot_window=%d", window));
    reseed(11);
    e.knobs(0, 0, 0, 4);
    start_log_reader();
    $display("[%0d] every tile sends line requests to controller %0d for %0d cycles", ynk_tb_cycle, ctrl,
             window);
    for (int cycle = 0; cycle < window; cycle++) begin
      for (int tile = 0; tile < e.tiles; tile++) begin
        if (e.master[tile].pending.size() < 2 && e.master[tile].live.size() < 16) begin
          e.submit(e.burst(tile, (cycle < window / 2) && draw(2), line_at(tile, ctrl,
                           line_index[tile] % 512), 1, 5, `YNK_BURST_INCR, draw(4)));
          line_index[tile]++;
        end
      end
      if (cycle % 4096 == 4095)
        $display("[%0d] %0d of %0d cycles offered, %0d bursts checked", ynk_tb_cycle, cycle + 1,
                 window, e.sb.bursts_checked - done_before);
      e.cycles(1);
    end
    e.drain(80000);
    $display("[%0d] %0d bursts checked in %0d cycles", ynk_tb_cycle, e.sb.bursts_checked - done_before,
             ynk_tb_cycle - start);
    report_waits();
    check_clean_log();
  endtask

  // Records taken from the log by the background reader
  log_entry_t log_seen[$];
  bit log_reading;
  bit log_reader_running;
  bit [31:0] log_overflow_base;

  // Read the log every 16 cycles while a load runs. The log keeps 32 records and only counts
  // what arrives while it is full, so a record left there until the end could be lost unseen.
  task start_log_reader();
    bit [31:0] lost;
    bit [31:0] lost_tiles;
    bit slverr;
    pop_log(log_seen);
    e.reg_read(`YNK_G_LOG_OVERFLOW, log_overflow_base, slverr);
    events_lost(lost, lost_tiles);
    log_reading = 1;
    fork
      read_log_loop();
    join_none
  endtask

  task read_log_loop();
    log_entry_t entries[$];
    log_reader_running = 1;
    while (log_reading) begin
      pop_log(entries, 8);
      foreach (entries[index]) log_seen.push_back(entries[index]);
      if (entries.size() == 0) e.cycles(16);
    end
    log_reader_running = 0;
  endtask

  // Stop the reader and take what is left in the log and in the nodes' records. A record that
  // overflowed the log cannot be read back, so any overflow fails. Events that meet a full node
  // record are only counted in EVENT_LOST and never become records, so they are reported. An
  // entry timeout among them still fails the test, because its burst ends with SLVERR.
  task stop_log_reader(string what, output log_entry_t entries[$]);
    log_entry_t rest[$];
    bit [31:0] overflow;
    bit [31:0] lost;
    bit [31:0] lost_tiles;
    bit slverr;
    log_reading = 0;
    while (log_reader_running) e.cycles(1);
    e.cycles(64);
    pop_log(rest);
    entries = log_seen;
    foreach (rest[index]) entries.push_back(rest[index]);
    log_seen.delete();
    pending_records(entries);
    e.reg_read(`YNK_G_LOG_OVERFLOW, overflow, slverr);
    events_lost(lost, lost_tiles);
    $display("[%0d] %s: %0d log records read, %0d overflowed, %0d events lost at tile nodes and %0d at target NI nodes",
             ynk_tb_cycle, what, entries.size(), overflow - log_overflow_base, lost_tiles,
             lost - lost_tiles);
    if (overflow != log_overflow_base)
      e.sb.error($sformatf("%s: %0d log records overflowed unread, so an entry timeout could go unseen",
                           what, overflow - log_overflow_base));
  endtask

  // Sum and clear EVENT_LOST of every tile node and target NI node
  task events_lost(output bit [31:0] total, output bit [31:0] tiles);
    bit [31:0] value;
    bit slverr;
    total = 0;
    for (int node = 0; node < e.tiles; node++) begin
      e.reg_read(e.node_reg(node, `YNK_R_EVENT_LOST), value, slverr);
      total += value[15:0];
    end
    tiles = total;
    for (int ctrl = 0; ctrl < e.ctrls; ctrl++) begin
      e.reg_read(e.node_reg(`YNK_NODE_XNI_BASE + ctrl, `YNK_X_EVENT_LOST), value, slverr);
      total += value[15:0];
    end
  endtask

  // Records still held in the nodes, read as log entries without a timestamp
  task pending_records(ref log_entry_t entries[$]);
    bit [31:0] value;
    bit slverr;
    for (int node = 0; node < e.tiles + e.ctrls; node++) begin
      int number = node < e.tiles ? node : `YNK_NODE_XNI_BASE + node - e.tiles;
      e.reg_read(e.node_reg(number, node < e.tiles ? `YNK_R_EVENT : `YNK_X_EVENT), value, slverr);
      if (value[0]) entries.push_back('{info: {1'b1, 7'(number), 24'd0}, data: {4'd0, value[4:1], value[28:5]}});
    end
  endtask

  // A network without faults logs no timeout, drop or link event, only grant reclaims
  task check_clean_log();
    log_entry_t entries[$];
    int codes[16];
    stop_log_reader("log", entries);
    foreach (entries[index]) codes[entries[index].data[27:24]]++;
    $display("[%0d] log: %0d grant reclaims, %0d entry timeouts, %0d other records", ynk_tb_cycle,
             codes[`YNK_EVT_GRANT_RECLAIM], codes[`YNK_EVT_TNI_TIMEOUT],
             entries.size() - codes[`YNK_EVT_GRANT_RECLAIM] - codes[`YNK_EVT_TNI_TIMEOUT]);
    foreach (entries[index]) begin
      if (entries[index].data[27:24] != `YNK_EVT_GRANT_RECLAIM)
        e.sb.error($sformatf("fault-free run logged %s", show_entry(entries[index])));
    end
  endtask

  // Longest time from an address handshake to its response, per tile
  function void report_waits();
    longint longest = 0;
    int slowest = 0;
    for (int tile = 0; tile < e.tiles; tile++) begin
      if (e.master[tile].wait_longest > longest) begin
        longest = e.master[tile].wait_longest;
        slowest = tile;
      end
    end
    $display("[%0d] longest wait from address to response %0d cycles, at tile %0d", ynk_tb_cycle,
             longest, slowest);
  endfunction

  // Line requests from every tile, every other one to the first east controller and the rest
  // spread over all controllers, 32 in flight per tile, while every tile keeps its C_REQ stream
  // full. The tiles go on sending to the hot controller while their earlier requests there wait
  // for a GRANT, so refused requests reach it without a break, and its responses share the
  // links with the coherence load. Every request must end with OKAY at the reset timeouts.
  task mem_busy();
    int hot = e.ctrls / 2;
    int window = 20000;
    int live_limit = 32;
    int line_index[64];
    int done_before = e.sb.bursts_checked;
    longint start = ynk_tb_cycle;
    void'($value$plusargs("busy_window=%d", window));
    void'($value$plusargs("busy_live=%d", live_limit));
    reseed(12);
    e.knobs(0, 0, 0, 4);
    start_log_reader();
    $display("[%0d] every tile sends C_REQ at saturation and line requests, half of them to controller %0d, for %0d cycles",
             ynk_tb_cycle, hot, window);
    for (int cycle = 0; cycle < window; cycle++) begin
      for (int tile = 0; tile < e.tiles; tile++) begin
        int partner = draw(e.tiles - 1);
        if (partner >= tile) partner++;
        if (e.stream_tx[tile][`YNK_CLS_C_REQ].queue.size() < 4)
          e.send(e.message(tile, `YNK_CLS_C_REQ, partner, 2));
        if (e.master[tile].pending.size() < 2 && e.master[tile].live.size() < live_limit) begin
          int index = line_index[tile]++;
          int ctrl = (index % 2 == 0) ? hot : (index / 2) % e.ctrls;
          e.submit(e.burst(tile, draw(2), line_at(tile, ctrl, index % 1024), 1, 5,
                           `YNK_BURST_INCR, draw(4)));
        end
      end
      if (cycle % 4096 == 4095)
        $display("[%0d] %0d of %0d cycles offered, %0d bursts checked", ynk_tb_cycle, cycle + 1,
                 window, e.sb.bursts_checked - done_before);
      e.cycles(1);
    end
    e.drain(80000);
    $display("[%0d] %0d bursts checked in %0d cycles", ynk_tb_cycle, e.sb.bursts_checked - done_before,
             ynk_tb_cycle - start);
    report_waits();
    check_clean_log();
  endtask
